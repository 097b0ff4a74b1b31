# Floating-point reference model checks

FPREF_BUILD := build/fpref
FPREF_CASES := dv/tests/cases/fp

.PHONY: test-ref-fp test-ref-fp-deep fp-tables

$(FPREF_BUILD)/Vtb_ref_fp: dv/ref/tb_ref_fp.sv dv/ref/bv_ref_fp.svh
	@mkdir -p $(FPREF_BUILD)
	verilator --binary -j 2 -Wall -Wno-fatal --top-module tb_ref_fp -Idv/ref \
	  -Mdir $(FPREF_BUILD) -o Vtb_ref_fp dv/ref/tb_ref_fp.sv

test-ref-fp: $(FPREF_BUILD)/Vtb_ref_fp
	$(FPREF_BUILD)/Vtb_ref_fp +cases=$(FPREF_CASES)

# Twenty times the random vectors on other seeds, kept out of the repository
test-ref-fp-deep: $(FPREF_BUILD)/Vtb_ref_fp
	python3 scripts/gen_fp_tables.py --scale 20 --seed 1000 --out $(FPREF_BUILD)/deep
	$(FPREF_BUILD)/Vtb_ref_fp +cases=$(FPREF_BUILD)/deep

fp-tables:
	python3 scripts/gen_fp_tables.py --out $(FPREF_CASES)
