# bv_perm unit testbench: make -f dv/perm/perm.mk test-perm (or include from the top Makefile)

PERM_BUILD := build/perm
PERM_SEED ?= $(or $(SEED),1)
PERM_RTL := $(filter-out +incdir%,$(shell cat rtl/perm/bv_perm.f)) rtl/perm/bv_perm_chk.sv \
  rtl/lib/bv_uop_queue_chk.sv rtl/lib/bv_wr_buf_chk.sv
PERM_VFLAGS := --binary --timing --assert -j 2 $(UNIT_VFLAGS) -Wno-fatal -Wno-UNUSEDPARAM \
  +incdir+rtl/include +incdir+rtl/fma +incdir+dv/perm +incdir+dv/ref --top-module tb_perm \
  --x-initial unique --x-assign unique -MAKEFLAGS OPT_FAST=-O0

.PHONY: test-perm

$(PERM_BUILD)/obj/Vtb_perm: $(PERM_RTL) dv/common/bv_tb_unit_env.sv dv/perm/tb_perm.sv \
  dv/perm/tb_perm_model.svh dv/perm/tb_perm_fp_pkg.sv dv/ref/bv_ref_fp.svh
	@mkdir -p $(PERM_BUILD)
	verilator $(PERM_VFLAGS) -Mdir $(PERM_BUILD)/obj $(PERM_RTL) dv/perm/tb_perm_fp_pkg.sv \
	  dv/common/bv_tb_unit_env.sv dv/perm/tb_perm.sv \
	  >$(PERM_BUILD)/build.log 2>&1 || \
	  { tail -30 $(PERM_BUILD)/build.log; echo "FAIL perm/build"; echo "perm: 0 passed, 1 failed"; exit 1; }

test-perm: $(PERM_BUILD)/obj/Vtb_perm
	$(PERM_BUILD)/obj/Vtb_perm +verilator+rand+reset+2 +verilator+seed+$(PERM_SEED)
