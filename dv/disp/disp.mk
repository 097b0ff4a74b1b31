# bv_disp testbench against the reference model, one run per build
DISP_SEED ?= $(or $(SEED),11)
DISP_SRC := -f rtl/disp/bv_disp.f rtl/disp/bv_disp_chk.sv dv/ref/bv_ref_model.sv dv/disp/tb_disp.sv
DISP_VFLAGS := --binary --timing --assert -j 2 $(UNIT_VFLAGS) -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique +incdir+rtl/include -Idv/ref -Idv/disp --top-module tb_disp \
  -MAKEFLAGS OPT_FAST=-O0

# Units present in bv_top, one flag each as in bv_disp_decode.v (BV_DISP_HAS_*)
disp_has_IALU := 1
disp_has_IMUL := 1
disp_has_FMA := 1
disp_has_FDIV := 1
disp_has_DOT := 1
disp_has_PERM := 1
disp_has_PERM_SLIDE := 1
disp_has_PERM_GATHER := 1
disp_has_PERM_COMPRESS := 1
disp_has_PERM_FRED := 1
disp_has_LSU := 1
disp_has_LSU_STRIDE := 1
disp_has_LSU_INDEX := 1
disp_has_LSU_SEGMENT := 1
disp_has_LSU_FF := 1
DISP_UNITS := $(strip $(foreach unit,IALU IMUL FMA FDIV DOT PERM PERM_SLIDE PERM_GATHER PERM_COMPRESS PERM_FRED LSU LSU_STRIDE LSU_INDEX LSU_SEGMENT LSU_FF,\
  $(if $(filter 1,$(disp_has_$(unit))),+define+BV_TB_HAS_$(unit))))

disp_define_default :=
disp_define_nofp64 := +define+BV_NO_FP64
disp_define_nofp16 := +define+BV_NO_FP16
disp_define_nodot := +define+BV_NO_DOT

# test-disp runs the units of this build; test-disp-all enables every unit in decode so
# that the whole instruction set is checked before its units exist
.PHONY: test-disp test-disp-all test-disp-nofp64 test-disp-nofp16 test-disp-nodot

test-disp: test-disp-default

test-disp-default test-disp-nofp64 test-disp-nofp16 test-disp-nodot: test-disp-%:
	@mkdir -p $(BUILD_DIR)/disp/$*
	$(VERILATOR) $(DISP_VFLAGS) $(DISP_UNITS) $(disp_define_$*) $(DISP_SRC) -Mdir $(BUILD_DIR)/disp/$* \
	  -o tb_disp >$(BUILD_DIR)/disp/$*/build.log 2>&1 || \
	  { cat $(BUILD_DIR)/disp/$*/build.log; echo "FAIL disp/build"; echo "disp: 0 passed, 1 failed"; exit 1; }
	$(BUILD_DIR)/disp/$*/tb_disp +verilator+rand+reset+2 +verilator+seed+$(DISP_SEED)

test-disp-all:
	@mkdir -p $(BUILD_DIR)/disp/all
	$(VERILATOR) $(DISP_VFLAGS) +define+BV_DISP_ALL_UNITS $(DISP_SRC) -Mdir $(BUILD_DIR)/disp/all \
	  -o tb_disp >$(BUILD_DIR)/disp/all/build.log 2>&1 || \
	  { cat $(BUILD_DIR)/disp/all/build.log; echo "FAIL disp-all/build"; echo "disp-all: 0 passed, 1 failed"; exit 1; }
	$(BUILD_DIR)/disp/all/tb_disp +verilator+rand+reset+2 +verilator+seed+13 | \
	  sed 's/^disp:/disp-all:/; s/^FAIL disp\//FAIL disp-all\//'
