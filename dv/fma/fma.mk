# bv_fma unit testbench: make -f dv/fma/fma.mk test-fma (or include from the top Makefile).
# Runs the default build and the builds without FP64 and without FP16.

FMA_BUILD := build/fma
FMA_SEED ?= $(or $(SEED),1)
FMA_RTL := $(shell cat rtl/fma/bv_fma.f) rtl/fma/bv_fma_chk.sv \
  rtl/lib/bv_uop_queue_chk.sv rtl/lib/bv_wr_buf_chk.sv
FMA_VFLAGS := --binary --timing --assert -j 2 $(UNIT_VFLAGS) -Wno-fatal -Wno-UNUSEDPARAM \
  +incdir+rtl/include +incdir+rtl/fma --top-module tb_fma \
  --x-initial unique --x-assign unique -MAKEFLAGS OPT_FAST=-O0
FMA_VARIANTS := default no_fp64 no_fp16
FMA_DEF_default :=
FMA_DEF_no_fp64 := -DBV_NO_FP64
FMA_DEF_no_fp16 := -DBV_NO_FP16
FMA_GEN_default :=
FMA_GEN_no_fp64 := --no-fp64
FMA_GEN_no_fp16 := --no-fp16

.PHONY: test-fma

test-fma: $(addprefix test-fma-,$(FMA_VARIANTS))

$(FMA_BUILD)/%/vectors.txt: dv/fma/gen_fma_vectors.py
	@mkdir -p $(dir $@)
	python3 dv/fma/gen_fma_vectors.py $@ $(FMA_SEED) $(FMA_GEN_$*)

$(FMA_BUILD)/%/obj/Vtb_fma: $(FMA_RTL) dv/common/bv_tb_unit_env.sv dv/fma/tb_fma.sv
	@mkdir -p $(FMA_BUILD)/$*
	verilator $(FMA_VFLAGS) $(FMA_DEF_$*) -Mdir $(FMA_BUILD)/$*/obj $(FMA_RTL) \
	  dv/common/bv_tb_unit_env.sv dv/fma/tb_fma.sv \
	  >$(FMA_BUILD)/$*/build.log 2>&1 || \
	  { tail -30 $(FMA_BUILD)/$*/build.log; echo "FAIL fma/build"; echo "fma: 0 passed, 1 failed"; exit 1; }

test-fma-%: $(FMA_BUILD)/%/obj/Vtb_fma $(FMA_BUILD)/%/vectors.txt
	$(FMA_BUILD)/$*/obj/Vtb_fma +verilator+rand+reset+2 +verilator+seed+$(FMA_SEED) \
	  +vectors=$(FMA_BUILD)/$*/vectors.txt
