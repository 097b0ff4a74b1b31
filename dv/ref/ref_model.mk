# Reference model self-test, default and trimmed builds

REFMODEL_BUILD := build/refmodel
REFMODEL_SRC := dv/ref/bv_ref_model.sv dv/ref/tb_ref_model.sv
REFMODEL_DEPS := $(REFMODEL_SRC) dv/ref/bv_ref_fp.svh rtl/include/bv_defs.vh rtl/include/bv_uop.vh
REFMODEL_VFLAGS := --binary -j 2 -Wno-WIDTH -Idv/ref -Irtl/include --top-module tb_ref_model
REFMODEL_VARIANTS := default nofp64 nofp16 nodot

refmodel_define_default :=
refmodel_define_nofp64 := +define+BV_NO_FP64
refmodel_define_nofp16 := +define+BV_NO_FP16
refmodel_define_nodot := +define+BV_NO_DOT

.PHONY: test-ref-model test-ref-model-stim $(addprefix test-ref-model-,$(REFMODEL_VARIANTS))
test-ref-model: $(addprefix test-ref-model-,$(REFMODEL_VARIANTS)) test-ref-model-stim

# Whole programs against the final state of their reference ISS run
REFMODEL_STIM := $(wildcard dv/tests/cases/gen/*.stim)

test-ref-model-stim: $(REFMODEL_BUILD)/default/Vtb_ref_model
	@test -n "$(REFMODEL_STIM)" || { echo "test-ref-model-stim: no stimulus files" >&2; exit 1; }
	@for f in $(REFMODEL_STIM); do echo "$$f"; $< +stim=$$f || exit 1; done

$(addprefix test-ref-model-,$(REFMODEL_VARIANTS)): test-ref-model-%: $(REFMODEL_BUILD)/%/Vtb_ref_model
	$<

$(REFMODEL_BUILD)/%/Vtb_ref_model: $(REFMODEL_DEPS)
	@mkdir -p $(@D)
	verilator $(REFMODEL_VFLAGS) $(refmodel_define_$*) --Mdir $(@D) -o Vtb_ref_model $(REFMODEL_SRC)
