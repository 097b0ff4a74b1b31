# bv_lsu unit testbench
LSU_DIR := $(BUILD_DIR)/lsu/tb
LSU_SRC := -f rtl/lsu/bv_lsu.f $(wildcard rtl/lsu/*_chk.sv) dv/lsu/tb_lsu_axi_mem.sv dv/lsu/tb_lsu.sv
LSU_SEED ?= 1

.PHONY: test-lsu

test-lsu:
	@mkdir -p $(LSU_DIR)
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O1 \
	  --x-assign unique --x-initial unique +incdir+rtl/include +incdir+dv/lsu $(LSU_SRC) \
	  --top-module tb_lsu -Mdir $(LSU_DIR) -o tb_lsu >$(LSU_DIR)/build.log 2>&1 || \
	  { cat $(LSU_DIR)/build.log; echo "FAIL lsu/build"; echo "lsu: 0 passed, 1 failed"; exit 1; }
	@$(LSU_DIR)/tb_lsu +verilator+rand+reset+2 +verilator+seed+$(LSU_SEED) | tee $(LSU_DIR)/run.log
	@grep -qE '^lsu: [0-9]+ passed, 0 failed' $(LSU_DIR)/run.log
