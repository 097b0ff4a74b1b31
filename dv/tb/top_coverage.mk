# RTL line and branch coverage of the top-level tests: make coverage, after make test-top
# The default build's top-level model carries Verilator's line and branch points, and
# each test of make test-top writes its counts to $(TB_BUILD)/cov. Coverage merges them
# with verilator_coverage and reports them with lcov. Testbench files and the bound
# checkers are left out, because they are verification code. A line that is excluded
# carries lcov's LCOV_EXCL_LINE marker in the RTL with its reason next to it.
# The test plan's cover points (cover properties of the testbench, type user in the
# counts) are summed by name over the merged counts, and each one that no test reached
# fails as coverage/<name>.

COV_GOAL ?= 90
COV_DIR := $(TB_BUILD)/cov
LCOV := lcov --rc branch_coverage=1 --ignore-errors unused,inconsistent,format -q

.PHONY: coverage

coverage:
	@missing=0; \
	for entry in $(TOP_TESTS); do \
	  test=$${entry%%:*}; seed=$${entry##*:}; \
	  [ -s $(COV_DIR)/$$test.$$seed.dat ] || { echo "FAIL coverage/$$test seed $$seed (no coverage file: run make test-top first)"; missing=$$((missing + 1)); }; \
	done; \
	[ $$missing -eq 0 ] || { echo "coverage: 0 passed, $$missing failed"; exit 1; }
	@verilator_coverage --write-info $(COV_DIR)/all.info $(COV_DIR)/*.dat
	@$(LCOV) --extract $(COV_DIR)/all.info 'rtl/*' -o $(COV_DIR)/rtl_all.info
	@$(LCOV) --remove $(COV_DIR)/rtl_all.info '*_chk.sv' -o $(COV_DIR)/rtl.info
	@$(LCOV) --list $(COV_DIR)/rtl.info > $(COV_DIR)/files.txt
	@lcov --rc branch_coverage=1 --summary $(COV_DIR)/rtl.info 2>&1 | tee $(COV_DIR)/summary.txt | grep -E 'lines|branches'
	@verilator_coverage --write $(TB_BUILD)/cov_merged.dat $(COV_DIR)/*.dat
	@awk '/\001t\002user/ { n = $$0; sub(/.*\001o\002/, "", n); sub(/\001.*/, "", n); \
	  hits[n] += $$NF } END { for (n in hits) print n, hits[n] }' \
	  $(TB_BUILD)/cov_merged.dat | sort > $(COV_DIR)/cover_points.txt
	@pass=0; fail=0; \
	total=$$(wc -l < $(COV_DIR)/cover_points.txt); \
	if [ $$total -eq 0 ]; then fail=$$((fail + 1)); echo "FAIL coverage/cover_points (no cover point in the counts)"; fi; \
	while read -r name hits; do \
	  if [ $$hits -gt 0 ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "FAIL coverage/$$name (no test reached it)"; fi; \
	done < $(COV_DIR)/cover_points.txt; \
	echo "figure: cover_points_reached = $$pass of $$total"; \
	for kind in lines branches; do \
	  rate=$$(sed -n -E "s/^ *$$kind\.*: ([0-9.]+)%.*/\1/p" $(COV_DIR)/summary.txt); \
	  if [ -z "$$rate" ]; then \
	    fail=$$((fail + 1)); echo "FAIL coverage/$$kind (no $$kind figure in the lcov summary)"; \
	  else \
	    echo "figure: rtl_$${kind}_covered_percent = $$rate (target $(COV_GOAL))"; \
	    if awk -v r=$$rate -v g=$(COV_GOAL) 'BEGIN { exit !(r >= g) }'; then \
	      pass=$$((pass + 1)); echo "PASS coverage/$$kind"; \
	    else fail=$$((fail + 1)); echo "FAIL coverage/$$kind ($$rate% against $(COV_GOAL)%)"; fi; \
	  fi; \
	done; \
	echo "coverage: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
