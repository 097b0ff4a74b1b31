# bv_vrf unit test
VRF_DIR := $(BUILD_DIR)/seqvrf/vrf
VRF_SEED ?= $(or $(SEED),7)
VRF_SRC := -f rtl/vrf/bv_vrf.f rtl/vrf/bv_vrf_chk.sv dv/vrf/tb_vrf.sv

.PHONY: test-vrf

test-vrf:
	@mkdir -p $(VRF_DIR)
	$(VERILATOR) --binary --timing --assert -j 2 $(UNIT_VFLAGS) --unroll-count 4 -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS OPT_FAST=-O0 \
	  --x-assign unique --x-initial unique +incdir+rtl/include $(VRF_SRC) \
	  --top-module tb_vrf -Mdir $(VRF_DIR) -o tb_vrf >$(VRF_DIR)/build.log 2>&1 || \
	  { cat $(VRF_DIR)/build.log; echo "FAIL vrf/build"; echo "vrf: 0 passed, 1 failed"; exit 1; }
	$(VRF_DIR)/tb_vrf +verilator+rand+reset+2 +verilator+seed+$(VRF_SEED)
