# bv_dot unit testbench: make test-dot from the repository root.
# Runs the default build and the build without FP16/BF16 sources.

DOT_BUILD := build/dot
DOT_SEED ?= 1
DOT_TABLE := dv/tests/cases/fp/dot4.txt
DOT_RTL := $(filter-out +%,$(shell cat rtl/dot/bv_dot.f)) rtl/dot/bv_dot_chk.sv \
  rtl/lib/bv_uop_queue_chk.sv rtl/lib/bv_wr_buf_chk.sv
DOT_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-UNUSEDPARAM \
  +incdir+rtl/include +incdir+rtl/dot --top-module tb_dot \
  --x-initial unique --x-assign unique
DOT_VARIANTS := default no_fp16
DOT_DEF_default :=
DOT_DEF_no_fp16 := -DBV_NO_FP16
DOT_GEN_default :=
DOT_GEN_no_fp16 := --no-fp16

.PHONY: test-dot

test-dot: $(addprefix test-dot-,$(DOT_VARIANTS))

$(DOT_BUILD)/%/vectors.txt: dv/dot/gen_dot_vectors.py $(DOT_TABLE)
	@mkdir -p $(dir $@)
	python3 dv/dot/gen_dot_vectors.py $@ $(DOT_TABLE) $(DOT_SEED) $(DOT_GEN_$*)

$(DOT_BUILD)/%/obj/Vtb_dot: $(DOT_RTL) dv/common/bv_tb_unit_env.sv dv/dot/tb_dot.sv
	@mkdir -p $(DOT_BUILD)/$*
	verilator $(DOT_VFLAGS) $(DOT_DEF_$*) -Mdir $(DOT_BUILD)/$*/obj $(DOT_RTL) \
	  dv/common/bv_tb_unit_env.sv dv/dot/tb_dot.sv \
	  >$(DOT_BUILD)/$*/build.log 2>&1 || \
	  { tail -30 $(DOT_BUILD)/$*/build.log; echo "dot: 0 passed, 1 failed"; exit 1; }

test-dot-%: $(DOT_BUILD)/%/obj/Vtb_dot $(DOT_BUILD)/%/vectors.txt
	$(DOT_BUILD)/$*/obj/Vtb_dot +verilator+rand+reset+2 +verilator+seed+$(DOT_SEED) \
	  +vectors=$(DOT_BUILD)/$*/vectors.txt
