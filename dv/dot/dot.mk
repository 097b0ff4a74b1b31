# bv_dot unit testbench: make test-dot from the repository root.
# Runs the default build and the build without FP16/BF16 sources.

DOT_BUILD := build/dot
DOT_SEED ?= $(or $(SEED),1)
DOT_TABLE := dv/tests/cases/fp/dot4.txt
DOT_RTL := $(filter-out +%,$(shell cat rtl/dot/bv_dot.f)) rtl/dot/bv_dot_chk.sv \
  rtl/lib/bv_uop_queue_chk.sv rtl/lib/bv_wr_buf_chk.sv
DOT_TB := dv/common/bv_tb_unit_env.sv dv/ref/bv_ref_model.sv dv/dot/tb_dot.sv
DOT_TB_DEPS := $(DOT_TB) dv/dot/tb_dot_accuracy.svh dv/ref/bv_ref_fp.svh
DOT_VFLAGS := --binary --timing --assert -j 2 $(UNIT_VFLAGS) -Wno-fatal -Wno-UNUSEDPARAM \
  +incdir+rtl/include +incdir+rtl/dot +incdir+dv/ref +incdir+dv/dot --top-module tb_dot \
  --x-initial unique --x-assign unique -MAKEFLAGS OPT_FAST=-O0
DOT_VARIANTS := default no_fp16
DOT_DEF_default :=
DOT_DEF_no_fp16 := -DBV_NO_FP16
DOT_GEN_default :=
DOT_GEN_no_fp16 := --no-fp16

.PHONY: test-dot test-dot-accuracy

test-dot: $(addprefix test-dot-,$(DOT_VARIANTS))

$(DOT_BUILD)/%/vectors.txt: dv/dot/gen_dot_vectors.py $(DOT_TABLE)
	@mkdir -p $(dir $@)
	python3 dv/dot/gen_dot_vectors.py $@ $(DOT_TABLE) $(DOT_SEED) $(DOT_GEN_$*)

$(DOT_BUILD)/%/obj/Vtb_dot: $(DOT_RTL) $(DOT_TB_DEPS)
	@mkdir -p $(DOT_BUILD)/$*
	verilator $(DOT_VFLAGS) $(DOT_DEF_$*) -Mdir $(DOT_BUILD)/$*/obj $(DOT_RTL) $(DOT_TB) \
	  >$(DOT_BUILD)/$*/build.log 2>&1 || \
	  { tail -30 $(DOT_BUILD)/$*/build.log; echo "FAIL dot/build"; echo "dot: 0 passed, 1 failed"; exit 1; }

test-dot-%: $(DOT_BUILD)/%/obj/Vtb_dot $(DOT_BUILD)/%/vectors.txt
	$(DOT_BUILD)/$*/obj/Vtb_dot +verilator+rand+reset+2 +verilator+seed+$(DOT_SEED) \
	  +vectors=$(DOT_BUILD)/$*/vectors.txt

# vfdot4 accuracy on the RTL: 100,000 finite groups against the exact sum and every
# group against the reference model, on the default build's testbench
DOT_ACC := $(DOT_BUILD)/accuracy
TEST_MODELS += $(DOT_BUILD)/default/obj/Vtb_dot

$(DOT_ACC)/groups.txt: dv/dot/dot_accuracy.py dv/dot/gen_dot_vectors.py
	@mkdir -p $(DOT_ACC)
	python3 dv/dot/dot_accuracy.py gen $@ $(DOT_SEED)

test-dot-accuracy: $(DOT_BUILD)/default/obj/Vtb_dot $(DOT_ACC)/groups.txt
	@rm -f $(DOT_ACC)/results.txt
	$(DOT_BUILD)/default/obj/Vtb_dot +verilator+rand+reset+2 +verilator+seed+$(DOT_SEED) \
	  +accuracy=$(DOT_ACC)/groups.txt +results=$(DOT_ACC)/results.txt >$(DOT_ACC)/run.log 2>&1; \
	  python3 dv/dot/dot_accuracy.py check $(DOT_ACC)/groups.txt $(DOT_ACC)/results.txt \
	  $(DOT_ACC)/run.log
