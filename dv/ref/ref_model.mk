# Reference model self-test: the directed test in the default and trimmed builds, and
# every committed program replayed against its reference ISS final state

REFMODEL_BUILD := build/refmodel
REFMODEL_SRC := dv/ref/bv_ref_model.sv dv/ref/tb_ref_model.sv
REFMODEL_DEPS := $(REFMODEL_SRC) dv/ref/bv_ref_fp.svh rtl/include/bv_defs.vh rtl/include/bv_uop.vh
REFMODEL_VFLAGS := --binary -j 2 -MAKEFLAGS OPT_FAST=-O0 -Wno-WIDTH -Idv/ref -Irtl/include --top-module tb_ref_model
REFMODEL_VARIANTS := default nofp64 nofp16 nodot
REFMODEL_BINS := $(foreach v,$(REFMODEL_VARIANTS),$(REFMODEL_BUILD)/$(v)/Vtb_ref_model)
REFMODEL_STIM := $(wildcard dv/tests/cases/gen/*.stim)

refmodel_define_default :=
refmodel_define_nofp64 := +define+BV_NO_FP64
refmodel_define_nofp16 := +define+BV_NO_FP16
refmodel_define_nodot := +define+BV_NO_DOT

# One closing line for the suite. A run that ends without its own count is one failure.
.PHONY: test-ref-model
test-ref-model: $(REFMODEL_BINS)
	@test -n "$(REFMODEL_STIM)" || { echo "FAIL refmodel/stimulus: no .stim files"; exit 1; }
	@passed=0; failed=0; \
	runs="$(foreach b,$(REFMODEL_BINS),$(b)) $(foreach s,$(REFMODEL_STIM),$(firstword $(REFMODEL_BINS))+stim=$(s))"; \
	for run in $$runs; do \
	  out=$$($${run%%+*} $${run#*$${run%%+*}} 2>&1); \
	  echo "$$out" | grep '^FAIL '; \
	  line=$$(echo "$$out" | grep -E '^refmodel: [0-9]+ passed, [0-9]+ failed' | tail -n 1); \
	  if [ -z "$$line" ]; then echo "FAIL refmodel/run: $$run ended without a count"; failed=$$((failed + 1)); continue; fi; \
	  echo "$$run -> $${line#refmodel: }"; \
	  passed=$$((passed + $$(echo "$$line" | sed -E 's/.*: ([0-9]+) passed.*/\1/'))); \
	  failed=$$((failed + $$(echo "$$line" | sed -E 's/.* ([0-9]+) failed.*/\1/'))); \
	done; \
	echo "refmodel: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

$(REFMODEL_BUILD)/%/Vtb_ref_model: $(REFMODEL_DEPS)
	@mkdir -p $(@D)
	verilator $(REFMODEL_VFLAGS) $(refmodel_define_$*) --Mdir $(@D) -o Vtb_ref_model $(REFMODEL_SRC)
