# bv_ialu unit testbench: make -f dv/ialu/ialu.mk test-ialu (or include from the top Makefile)

IALU_BUILD := build/ialu
IALU_SEED ?= $(or $(SEED),1)
IALU_RTL := $(filter-out +incdir%,$(shell cat rtl/ialu/bv_ialu.f)) rtl/ialu/bv_ialu_chk.sv \
  rtl/lib/bv_uop_queue_chk.sv rtl/lib/bv_wr_buf_chk.sv
IALU_VFLAGS := --binary --timing --assert -j 2 $(UNIT_VFLAGS) -Wno-fatal -Wno-UNUSEDPARAM \
  +incdir+rtl/include +incdir+rtl/ialu +incdir+dv/ialu --top-module tb_ialu \
  --x-initial unique --x-assign unique -MAKEFLAGS OPT_FAST=-O0

.PHONY: test-ialu

$(IALU_BUILD)/obj/Vtb_ialu: $(IALU_RTL) dv/common/bv_tb_unit_env.sv dv/ialu/tb_ialu.sv dv/ialu/tb_ialu_model.svh
	@mkdir -p $(IALU_BUILD)
	verilator $(IALU_VFLAGS) -Mdir $(IALU_BUILD)/obj $(IALU_RTL) \
	  dv/common/bv_tb_unit_env.sv dv/ialu/tb_ialu.sv \
	  >$(IALU_BUILD)/build.log 2>&1 || \
	  { tail -30 $(IALU_BUILD)/build.log; echo "FAIL ialu/build"; echo "ialu: 0 passed, 1 failed"; exit 1; }

test-ialu: $(IALU_BUILD)/obj/Vtb_ialu
	$(IALU_BUILD)/obj/Vtb_ialu +verilator+rand+reset+2 +verilator+seed+$(IALU_SEED)
