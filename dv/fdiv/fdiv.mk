# bv_fdiv unit testbench: make -f dv/fdiv/fdiv.mk test-fdiv (or include from the top Makefile).
# Runs the default build and the builds without FP64 and without FP16.

FDIV_BUILD := build/fdiv
FDIV_SEED ?= $(or $(SEED),1)
FDIV_RTL := $(filter-out +incdir%,$(shell cat rtl/fdiv/bv_fdiv.f)) rtl/fdiv/bv_fdiv_chk.sv \
  rtl/lib/bv_uop_queue_chk.sv rtl/lib/bv_wr_buf_chk.sv
# Compiled at -O1: the runs are eight times faster than at -O0, which saves far more
# than the longer compile costs
FDIV_VFLAGS := --binary --timing --assert -j 2 $(UNIT_VFLAGS) -Wno-fatal -Wno-UNUSEDPARAM \
  +incdir+rtl/include +incdir+rtl/fdiv --top-module tb_fdiv --x-initial unique --x-assign unique \
  -MAKEFLAGS OPT_FAST=-O1
FDIV_VARIANTS := default no_fp64 no_fp16
FDIV_DEF_default :=
FDIV_DEF_no_fp64 := -DBV_NO_FP64
FDIV_DEF_no_fp16 := -DBV_NO_FP16
FDIV_GEN_default :=
FDIV_GEN_no_fp64 := --no-fp64
FDIV_GEN_no_fp16 := --no-fp16

.PHONY: test-fdiv

test-fdiv: $(addprefix test-fdiv-,$(FDIV_VARIANTS))

$(FDIV_BUILD)/%/vectors.txt: dv/fdiv/gen_fdiv_vectors.py
	@mkdir -p $(dir $@)
	python3 dv/fdiv/gen_fdiv_vectors.py $@ $(FDIV_SEED) $(FDIV_GEN_$*)

$(FDIV_BUILD)/%/obj/Vtb_fdiv: $(FDIV_RTL) dv/common/bv_tb_unit_env.sv dv/fdiv/tb_fdiv.sv
	@mkdir -p $(FDIV_BUILD)/$*
	verilator $(FDIV_VFLAGS) $(FDIV_DEF_$*) -Mdir $(FDIV_BUILD)/$*/obj $(FDIV_RTL) \
	  dv/common/bv_tb_unit_env.sv dv/fdiv/tb_fdiv.sv \
	  >$(FDIV_BUILD)/$*/build.log 2>&1 || \
	  { tail -30 $(FDIV_BUILD)/$*/build.log; echo "FAIL fdiv/build"; echo "fdiv: 0 passed, 1 failed"; exit 1; }

test-fdiv-%: $(FDIV_BUILD)/%/obj/Vtb_fdiv $(FDIV_BUILD)/%/vectors.txt
	$(FDIV_BUILD)/$*/obj/Vtb_fdiv +verilator+rand+reset+2 +verilator+seed+$(FDIV_SEED) \
	  +vectors=$(FDIV_BUILD)/$*/vectors.txt
