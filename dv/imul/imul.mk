# bv_imul unit testbench: make -f dv/imul/imul.mk test-imul (or include from the top Makefile)

IMUL_BUILD := build/imul
IMUL_SEED ?= $(or $(SEED),1)
IMUL_RTL := $(filter-out +incdir%,$(shell cat rtl/imul/bv_imul.f)) rtl/imul/bv_imul_chk.sv \
  rtl/lib/bv_uop_queue_chk.sv rtl/lib/bv_wr_buf_chk.sv
IMUL_VFLAGS := --binary --timing --assert -j 2 $(UNIT_VFLAGS) -Wno-fatal -Wno-UNUSEDPARAM \
  +incdir+rtl/include +incdir+rtl/imul +incdir+dv/imul --top-module tb_imul \
  --x-initial unique --x-assign unique -MAKEFLAGS OPT_FAST=-O0

.PHONY: test-imul

$(IMUL_BUILD)/obj/Vtb_imul: $(IMUL_RTL) dv/common/bv_tb_unit_env.sv dv/imul/tb_imul.sv dv/imul/tb_imul_model.svh
	@mkdir -p $(IMUL_BUILD)
	verilator $(IMUL_VFLAGS) -Mdir $(IMUL_BUILD)/obj $(IMUL_RTL) \
	  dv/common/bv_tb_unit_env.sv dv/imul/tb_imul.sv \
	  >$(IMUL_BUILD)/build.log 2>&1 || \
	  { tail -30 $(IMUL_BUILD)/build.log; echo "FAIL imul/build"; echo "imul: 0 passed, 1 failed"; exit 1; }

test-imul: $(IMUL_BUILD)/obj/Vtb_imul
	$(IMUL_BUILD)/obj/Vtb_imul +verilator+rand+reset+2 +verilator+seed+$(IMUL_SEED) +seed=$(IMUL_SEED)
