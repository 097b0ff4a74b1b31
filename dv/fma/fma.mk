# bv_fma unit testbench: make -f dv/fma/fma.mk test-fma (or include from the top Makefile)

FMA_BUILD := build/fma
FMA_SEED ?= 1
FMA_RTL := $(wildcard rtl/fma/*.v) rtl/fma/bv_fma_chk.sv
FMA_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-UNUSEDPARAM \
  +incdir+rtl/include +incdir+rtl/fma --top-module tb_fma -Mdir $(FMA_BUILD)/obj \
  --x-initial unique --x-assign unique

.PHONY: test-fma

$(FMA_BUILD)/vectors.txt: dv/fma/gen_fma_vectors.py
	@mkdir -p $(FMA_BUILD)
	python3 dv/fma/gen_fma_vectors.py $@ $(FMA_SEED)

$(FMA_BUILD)/obj/Vtb_fma: $(FMA_RTL) dv/fma/tb_fma.sv
	@mkdir -p $(FMA_BUILD)
	verilator $(FMA_VFLAGS) $(FMA_RTL) dv/fma/tb_fma.sv >$(FMA_BUILD)/build.log 2>&1 || \
	  { tail -30 $(FMA_BUILD)/build.log; echo "fma: 0 passed, 1 failed"; exit 1; }

test-fma: $(FMA_BUILD)/obj/Vtb_fma $(FMA_BUILD)/vectors.txt
	$(FMA_BUILD)/obj/Vtb_fma +verilator+rand+reset+2 +verilator+seed+$(FMA_SEED) \
	  +vectors=$(FMA_BUILD)/vectors.txt
