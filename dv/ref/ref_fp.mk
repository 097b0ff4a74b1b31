# Floating-point reference model checks

FPREF_BUILD := build/fpref
FPREF_CASES := dv/tests/cases/fp

.PHONY: test-ref-fp fp-tables

$(FPREF_BUILD)/Vtb_ref_fp: dv/ref/tb_ref_fp.sv dv/ref/bv_ref_fp.svh
	verilator --binary -j 2 -Wall -Wno-fatal --top-module tb_ref_fp -Idv/ref \
	  -Mdir $(FPREF_BUILD) -o Vtb_ref_fp dv/ref/tb_ref_fp.sv

test-ref-fp: $(FPREF_BUILD)/Vtb_ref_fp
	$(FPREF_BUILD)/Vtb_ref_fp +cases=$(FPREF_CASES)

fp-tables:
	python3 scripts/gen_fp_tables.py --out $(FPREF_CASES)
