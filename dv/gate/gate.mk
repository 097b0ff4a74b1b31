# Synthesized netlist of the default build: make gate (outside CI, after make synth)
#
# GATE_UNITS names the units taken from their netlists. With all ten the whole linked
# netlist runs, bv_top included. With fewer, the others and bv_top stay RTL, which
# builds in a fraction of the time and memory (for example GATE_UNITS=bv_disp).

GATE_BUILD ?= build/gate
GATE_WORK ?= $(CURDIR)/build/orfs
GATE_TOP_WORK ?= $(GATE_WORK)
GATE_ALL_UNITS := bv_disp bv_seq bv_vrf bv_fma bv_ialu bv_imul bv_fdiv bv_perm bv_dot bv_lsu
GATE_UNITS ?= $(GATE_ALL_UNITS)
GATE_TESTS ?= gate_all:1
GATE_LIBERTY_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBERTY = $(addprefix $(GATE_LIBERTY_DIR)/asap7sc7p5t_,AO_RVT_TT_nldm_211120.lib.gz \
  INVBUF_RVT_TT_nldm_220122.lib.gz OA_RVT_TT_nldm_211120.lib.gz \
  SIMPLE_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib)
GATE_FLAT ?= $(GATE_BUILD)/flat

gate_unit_netlist = $(GATE_WORK)/results/asap7/$(1)/base/1_2_yosys.v
GATE_TOP_NETLIST = $(GATE_TOP_WORK)/results/asap7/bv_top/blocks/1_2_yosys.v
GATE_UNIT_NETLISTS = $(foreach unit,$(GATE_UNITS),$(call gate_unit_netlist,$(unit)))
GATE_WHOLE = $(if $(filter-out $(GATE_UNITS),$(GATE_ALL_UNITS)),,1)
GATE_RTL_DIRS = $(foreach unit,$(GATE_UNITS),rtl/$(patsubst bv_%,%,$(unit))/)
GATE_LINKED = $(GATE_BUILD)/bv_top_linked.v
gate_space := $(subst ,, )

# Two flat forms of each netlist (see the rules below): gates for Verilator (.v) and
# one primitive per cell for Icarus (.udp.v). A partial build keeps the RTL bv_top and
# takes a copy of each unit with the parameters that bv_top sets on it.
gate_form_design = $(if $(GATE_WHOLE),$(GATE_FLAT)/bv_top$(1) \
  $(foreach unit,$(GATE_UNITS),$(GATE_FLAT)/$(unit)$(1)),$(foreach unit,$(GATE_UNITS),$(GATE_BUILD)/$(unit)$(1)))
GATE_DESIGN = $(call gate_form_design,.v)
GATE_DESIGN_UDP = $(call gate_form_design,.udp.v)
GATE_CELL_UDP = $(GATE_FLAT)/cells_udp.v

# The checkers bound into RTL modules stay with the units that are still RTL. The
# coverage module and the register-file arbitration checker read names inside the
# units, which the netlist does not keep, and the testbench ties its other internal
# signals to zero (BV_TB_GATE).
GATE_CHK = $(if $(GATE_WHOLE),,$(filter-out $(addsuffix %,$(GATE_RTL_DIRS)),$(TB_CHK)))
GATE_TB_SRC = $(if $(filter bv_vrf,$(GATE_UNITS)),$(filter-out dv/tb/bv_tb_arb_chk.sv,$(TB_SRC)),$(TB_SRC))

# One object per C++ file, because Verilator otherwise groups the files of a large model
# and the testbench's largest file is then compiled optimized inside a group
GATE_VFLAGS = $(filter-out --top-module tb_top,$(TB_VFLAGS)) --top-module tb_top \
  +define+BV_TB_GATE $(if $(GATE_WHOLE),+define+BV_TB_GATE_WHOLE) --output-groups 0

.PHONY: gate gate-netlists gate-ports gate-reset gate-test

gate:
	@mkdir -p $(GATE_BUILD)/logs
	@status=0; \
	$(MAKE) --no-print-directory gate-netlists || status=1; \
	if [ $$status -eq 0 ]; then \
	  $(MAKE) --no-print-directory gate-ports || status=1; \
	  $(MAKE) --no-print-directory gate-reset || status=1; \
	  $(MAKE) --no-print-directory gate-test || status=1; \
	fi; \
	echo "gate: netlist of $(if $(GATE_WHOLE),bv_top and every unit,$(GATE_UNITS) with the rest RTL)"; \
	if [ $$status -eq 0 ]; then echo "gate: passed"; else echo "gate: FAILED"; fi; \
	exit $$status

# In the project's own build folder the netlists come from the rules of make synth,
# which synthesize any that is missing or older than its RTL. A folder given in
# GATE_WORK is only read, and a missing netlist there is an error.
gate-netlists:
	@test -n "$(strip $(GATE_UNITS))" || { echo "FAIL gate/netlists: GATE_UNITS is empty"; exit 1; }
	@test -z "$(filter-out $(GATE_ALL_UNITS),$(GATE_UNITS))" || \
	  { echo "FAIL gate/netlists: not a unit: $(filter-out $(GATE_ALL_UNITS),$(GATE_UNITS))"; exit 1; }
ifeq ($(GATE_WORK),$(CURDIR)/build/orfs)
	$(MAKE) -C syn WORK=$(GATE_WORK) $(GATE_TOP_NETLIST) $(GATE_UNIT_NETLISTS)
else
	@missing=0; \
	for netlist in $(GATE_TOP_NETLIST) $(GATE_UNIT_NETLISTS); do \
	  if [ ! -s $$netlist ]; then echo "FAIL gate/netlists: $$netlist is missing"; missing=1; fi; \
	done; \
	exit $$missing
endif
	@for lib in $(GATE_LIBERTY); do \
	  test -s $$lib || { echo "FAIL gate/netlists: no ASAP7 Liberty file $$lib"; exit 1; }; \
	done

# The netlist's bv_top must have exactly the RTL's ports. The reset testbench takes its
# instance and its list of checked outputs from them.
gate-ports:
	@mkdir -p $(GATE_BUILD)
	$(YOSYS) -p "read_verilog -Irtl/include rtl/top/bv_top.v; hierarchy -top bv_top; portlist bv_top" \
	  | grep -E '^(input|output) ' > $(GATE_BUILD)/ports_rtl.txt
	$(YOSYS) -p "read_verilog $(GATE_TOP_NETLIST); hierarchy -top bv_top; portlist bv_top" \
	  | grep -E '^(input|output) ' > $(GATE_BUILD)/ports_netlist.txt
	@test -s $(GATE_BUILD)/ports_rtl.txt || { echo "FAIL gate/ports: no ports read from the RTL"; exit 1; }
	@diff $(GATE_BUILD)/ports_rtl.txt $(GATE_BUILD)/ports_netlist.txt || \
	  { echo "FAIL gate/ports: bv_top's ports differ between the RTL and the netlist"; exit 1; }
	awk -v DATA=dv/gate/data_ports.txt -f dv/gate/ports.awk $(GATE_BUILD)/ports_netlist.txt \
	  > $(GATE_BUILD)/gate_ports.vh
	@echo "PASS gate/ports: $$(wc -l < $(GATE_BUILD)/ports_netlist.txt) ports match"

# Design files: the whole linked netlist, or the RTL less the units taken from netlists.
# The load reorder buffer's macro has its model in rtl/bv_models.f.
gate_dut_f = @mkdir -p $(GATE_BUILD); \
  { $(if $(GATE_WHOLE),, \
      grep -v -E '^($(subst $(gate_space),|,$(strip $(GATE_RTL_DIRS))))' $(TB_DUT_F);) \
    for netlist in $(1); do echo $$netlist; done; \
    cat $(TB_MODELS_F); } > $@.new; \
  if cmp -s $@.new $@; then rm $@.new; else mv $@.new $@; fi

$(GATE_BUILD)/dut.f: FORCE
	$(call gate_dut_f,$(GATE_DESIGN))

$(GATE_BUILD)/dut_udp.f: FORCE
	$(call gate_dut_f,$(GATE_CELL_UDP) $(GATE_DESIGN_UDP))

# Every netlist is flattened into one module per unit, with each cell replaced by the
# function of its Liberty description (primitive gates and flops written as plain
# Verilog). Both simulators then hold nets and gates instead of a module instance per
# cell. Verilator 5.052 also runs the platform's own cell models wrongly: it evaluates
# their UDP flops out of order, so data can skip a stage. opt_clean removes only logic
# that drives nothing, such as the second state bit of the cells' flop models. No flop
# gets an initial value, so Icarus starts every one at X.
gate_flatten = $(YOSYS) -q -l $(2).log -p "read_liberty -ignore_miss_func $(GATE_LIBERTY); \
  read_verilog $(1); hierarchy -top $(3); setattr -mod -unset keep_hierarchy; \
  flatten -noscopeinfo; opt_clean -purge; stat; write_verilog -noattr $(2).new" && mv $(2).new $(2)

$(GATE_FLAT)/%.v: $(GATE_WORK)/results/asap7/%/base/1_2_yosys.v $(GATE_LIBERTY)
	@mkdir -p $(GATE_FLAT)
	$(call gate_flatten,$<,$@,$*)

# The units' netlists are linked into bv_top's as make synth links them, and stay
# instances in its flattened copy
$(GATE_LINKED): $(GATE_TOP_NETLIST) syn/drop_params.awk
	@mkdir -p $(GATE_BUILD)
	awk -f syn/drop_params.awk $(GATE_TOP_NETLIST) > $@

$(GATE_FLAT)/bv_top.v: $(GATE_LINKED) $(GATE_LIBERTY)
	@mkdir -p $(GATE_FLAT)
	$(call gate_flatten,$<,$@,bv_top)

# For Icarus the netlist hierarchy is flattened with the cells kept, and each cell
# instance becomes an instance of a primitive with the cell's Liberty function
# (dv/gate/cell_udp.py). Icarus then needs about a third of the memory that it needs for
# the gates, and a sequential primitive compiles much faster than an always block.
gate_cells = $(YOSYS) -q -l $(2).log -p "read_liberty -lib $(GATE_LIBERTY); \
  read_verilog $(1); hierarchy -top $(3); setattr -mod -unset keep_hierarchy; \
  flatten -noscopeinfo; write_verilog -noattr $(2).cells" && \
  python3 dv/gate/cell_udp.py netlist $(2).cells $(2).new $(GATE_LIBERTY) && \
  rm $(2).cells && mv $(2).new $(2)

$(GATE_CELL_UDP): dv/gate/cell_udp.py $(GATE_LIBERTY)
	@mkdir -p $(GATE_FLAT)
	python3 dv/gate/cell_udp.py library $@.new $(GATE_LIBERTY) && mv $@.new $@

$(GATE_FLAT)/%.udp.v: $(GATE_WORK)/results/asap7/%/base/1_2_yosys.v dv/gate/cell_udp.py $(GATE_LIBERTY)
	@mkdir -p $(GATE_FLAT)
	$(call gate_cells,$<,$@,$*)

$(GATE_FLAT)/bv_top.udp.v: $(GATE_LINKED) dv/gate/cell_udp.py $(GATE_LIBERTY)
	@mkdir -p $(GATE_FLAT)
	$(call gate_cells,$<,$@,bv_top)

# A partial build keeps the RTL bv_top, so each unit netlist gets the parameters that
# bv_top sets on it
$(addprefix $(GATE_BUILD)/,$(GATE_ALL_UNITS:=.v) $(GATE_ALL_UNITS:=.udp.v)): \
  $(GATE_BUILD)/%: $(GATE_FLAT)/% rtl/top/bv_top.v dv/gate/unit_params.awk
	@mkdir -p $(GATE_BUILD)
	awk -v TOP=rtl/top/bv_top.v -v UNIT=$(firstword $(subst ., ,$*)) -f dv/gate/unit_params.awk $< > $@

.PHONY: FORCE
FORCE:

# Reset from unknown state in Icarus, which starts every flop and RAM bit at X
gate-reset: $(GATE_BUILD)/dut_udp.f $(GATE_CELL_UDP) $(GATE_DESIGN_UDP)
	@mkdir -p $(GATE_BUILD)/logs
	iverilog -g2005 -I$(GATE_BUILD) -s tb_gate_reset -o $(GATE_BUILD)/reset.vvp \
	  dv/gate/tb_gate_reset.v -f $(GATE_BUILD)/dut_udp.f > $(GATE_BUILD)/logs/reset_build.log 2>&1 || \
	  { tail -n 20 $(GATE_BUILD)/logs/reset_build.log; echo "FAIL gate/reset_x (build)"; exit 1; }
	@vvp -n $(GATE_BUILD)/reset.vvp > $(GATE_BUILD)/logs/reset.log 2>&1; rc=$$?; \
	grep -m 20 -E '^ERROR' $(GATE_BUILD)/logs/reset.log; \
	grep -E '^(PASS|FAIL) gate/' $(GATE_BUILD)/logs/reset.log || echo "FAIL gate/reset_x (no verdict)"; \
	[ $$rc -eq 0 ] && grep -qE '^PASS gate/reset_x' $(GATE_BUILD)/logs/reset.log

# The top-level testbench on the netlist, without coverage. Its C++ is compiled
# unoptimized, because gate_all runs for about a thousand cycles and gcc takes far
# longer to optimize the netlist's code than the run takes without it.
GATE_OPT ?= -O0
$(GATE_BUILD)/Vtb_top: TB_OPT = $(GATE_OPT)
$(GATE_BUILD)/Vtb_top: $(GATE_BUILD)/dut.f $(GATE_DESIGN) $(TB_DEPS)
	verilator $(GATE_VFLAGS) --Mdir $(GATE_BUILD)/obj -o ../Vtb_top \
	  -f $(GATE_BUILD)/dut.f $(GATE_CHK) $(GATE_TB_SRC)
	$(call tb_compile,$(GATE_BUILD)/obj)

gate-test:
	@mkdir -p $(GATE_BUILD)/logs
	@$(MAKE) --no-print-directory $(GATE_BUILD)/Vtb_top > $(GATE_BUILD)/logs/build.log 2>&1 || \
	  { tail -n 30 $(GATE_BUILD)/logs/build.log; echo "FAIL gate/build"; exit 1; }
	@fail=0; \
	for entry in $(GATE_TESTS); do \
	  test=$${entry%%:*}; seed=$${entry##*:}; \
	  log=$(GATE_BUILD)/logs/$$test.$$seed.log; \
	  program=$${test#fault_}; program=$${program#slow_}; \
	  $(GATE_BUILD)/Vtb_top +test=$$test +seed=$$seed +stim=$(TB_CASES)/$$program.stim \
	    +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1; \
	  grep -E '^figure:' $$log; \
	  if grep -qE "^PASS top/$$test " $$log; then \
	    echo "PASS gate/$$test seed $$seed ($$(grep -E '^PASS top/' $$log | sed 's/.*cycles/cycles/'))"; \
	  else \
	    fail=1; \
	    echo "FAIL gate/$$test seed $$seed ($$(grep -m1 -E '^ERROR|^%Error' $$log || echo "no verdict, see $$log"))"; \
	  fi; \
	done; \
	exit $$fail
