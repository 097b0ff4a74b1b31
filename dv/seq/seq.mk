# bv_seq unit testbench
SEQ_DIR := $(BUILD_DIR)/seqvrf/seq
SEQ_SEED ?= $(or $(SEED),7)
SEQ_SRC := -f rtl/seq/bv_seq.f rtl/seq/bv_seq_chk.sv rtl/seq/bv_seq_sb_chk.sv dv/seq/tb_seq.sv

.PHONY: test-seq

# Random initial state in every flop that reset does not cover
test-seq:
	@mkdir -p $(SEQ_DIR)
	$(VERILATOR) --binary --timing --assert -j 2 $(UNIT_VFLAGS) --unroll-count 4 -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS OPT_FAST=-O0 \
	  --x-assign unique --x-initial unique +incdir+rtl/include $(SEQ_SRC) \
	  --top-module tb_seq -Mdir $(SEQ_DIR) -o tb_seq >$(SEQ_DIR)/build.log 2>&1 || \
	  { cat $(SEQ_DIR)/build.log; echo "FAIL seq/build"; echo "seq: 0 passed, 1 failed"; exit 1; }
	$(SEQ_DIR)/tb_seq +verilator+rand+reset+2 +verilator+seed+$(SEQ_SEED)
