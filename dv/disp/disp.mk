# bv_disp testbench against the reference model
DISP_DIR := $(BUILD_DIR)/disp
DISP_SRC := -f rtl/disp/bv_disp.f rtl/disp/bv_disp_chk.sv dv/ref/bv_ref_model.sv dv/disp/tb_disp.sv

.PHONY: test-disp

test-disp:
	@mkdir -p $(DISP_DIR)
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique +incdir+rtl/include -Idv/ref $(DISP_SRC) \
	  --top-module tb_disp -Mdir $(DISP_DIR) -o tb_disp >$(DISP_DIR)/build.log 2>&1 || \
	  { cat $(DISP_DIR)/build.log; echo "FAIL disp/build"; echo "disp: 0 passed, 1 failed"; exit 1; }
	$(DISP_DIR)/tb_disp +verilator+rand+reset+2 +verilator+seed+11

# Every unit enabled in decode, so the whole instruction set is checked today
DISP_ALL_DIR := $(BUILD_DIR)/disp_all

.PHONY: test-disp-all

test-disp-all:
	@mkdir -p $(DISP_ALL_DIR)
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique +incdir+rtl/include -Idv/ref +define+BV_DISP_ALL_UNITS \
	  $(DISP_SRC) --top-module tb_disp -Mdir $(DISP_ALL_DIR) -o tb_disp >$(DISP_ALL_DIR)/build.log 2>&1 || \
	  { cat $(DISP_ALL_DIR)/build.log; echo "FAIL disp-all/build"; echo "disp-all: 0 passed, 1 failed"; exit 1; }
	$(DISP_ALL_DIR)/tb_disp +verilator+rand+reset+2 +verilator+seed+13 | sed 's/^disp:/disp-all:/; s/FAIL disp\//FAIL disp-all\//'
