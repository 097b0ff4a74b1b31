# Formal proofs (SymbiYosys) and the Verilator run of the same properties
FORMAL_SIM_DIR := $(BUILD_DIR)/formal/sim

.PHONY: formal formal-faults formal-sim

formal:
	FORMAL_OUT=$(BUILD_DIR)/formal bash formal/prove.sh proofs

formal-faults:
	FORMAL_OUT=$(BUILD_DIR)/formal bash formal/prove.sh faults

formal-sim:
	@mkdir -p $(FORMAL_SIM_DIR)
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  +incdir+rtl/include rtl/seq/bv_seq_older.v rtl/seq/bv_seq_sb.v formal/bv_seq_sb_slice_formal.sv \
	  formal/bv_seq_sb_formal.sv formal/tb_bv_seq_sb_formal.sv --top-module tb_bv_seq_sb_formal \
	  -Mdir $(FORMAL_SIM_DIR)/seq_sb -o tb >$(FORMAL_SIM_DIR)/seq_sb.log 2>&1 || \
	  { echo "FAIL formal/sim_seq_sb (build)"; echo "formal-sim: 0 passed, 1 failed"; exit 1; }
	@if $(FORMAL_SIM_DIR)/seq_sb/tb | tee -a $(FORMAL_SIM_DIR)/seq_sb.log | grep -q "^PASS formal/sim_seq_sb"; then \
	  echo "PASS formal/sim_seq_sb"; echo "formal-sim: 1 passed, 0 failed"; \
	else echo "FAIL formal/sim_seq_sb"; echo "formal-sim: 0 passed, 1 failed"; exit 1; fi
