# bayadere-VPU build, lint, test and implementation targets.
# Run every target from the repository root.

SHELL := /bin/bash
export TMPDIR ?= /tmp

BUILD_DIR ?= build
NPROC := $(shell nproc)
JOBS ?= 2

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

BUILDS := default no_fp64 no_fp16 no_dot
TOP := bv_top

# Unit and top-level test suites. Each prints one closing line
# "<suite>: N passed, M failed" and a "FAIL <suite>/<test>" line per failing test.
TEST_SUITES := $(strip $(file < dv/suites.txt))

.PHONY: help ci lint elab test mutants mutants-draw model synth pnr clean

help:
	@echo "targets: ci lint elab test mutants model synth pnr clean"

ci: lint elab test mutants

lint: $(addprefix lint-,$(BUILDS))

# UNUSEDPARAM is waived because every module includes the shared localparam files
# and uses only a few of their constants. DECLFILENAME is waived for the macro
# simulation models, which carry the macro's own module name.
lint-%:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM -Wno-DECLFILENAME --top-module $(TOP) \
	  -f rtl/$(TOP)_$*.f -f rtl/bv_models.f
	$(SLANG) --quiet --top $(TOP) -f rtl/$(TOP)_$*.f -f rtl/bv_models.f

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	ELAB_TOP=$(TOP) ELAB_F=rtl/$(TOP)_$*.f $(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -c syn/elab.tcl

test:
	bash scripts/run_tests.sh $(TEST_SUITES)

mutants:
	python3 scripts/mutants.py run

mutants-draw:
	python3 scripts/mutants.py draw $(UNIT) $(COUNT) $(TEST)

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

clean:
	rm -rf $(BUILD_DIR)

-include $(sort $(wildcard dv/*/*.mk dv/tests/cases/*.mk model/*.mk))
