# Top-level testbench: make test-top, or make test-top TOP_TESTS="smoke dr8"

TB_BUILD := build/tb
TB_DUT_F ?= rtl/bv_top_default.f
TB_MODELS_F ?= rtl/bv_models.f
TB_SRC := dv/ref/bv_ref_model.sv dv/tb/bv_tb_pkg.sv dv/tb/bv_tb_arb_chk.sv dv/tb/bv_tb_ref.sv \
  dv/tb/bv_tb_tlb.sv dv/tb/bv_tb_axi_mem.sv dv/tb/bv_tb_core.sv dv/tb/bv_tb_copy_mon.sv \
  dv/tb/tb_top.sv
TB_CHK ?= $(wildcard rtl/*/bv_*_chk.sv)
TB_DEPS := $(TB_SRC) $(wildcard dv/tb/*.svh) \
  $(wildcard dv/ref/*.svh rtl/include/*.vh rtl/*/*.v rtl/*/*.vh) $(TB_CHK)
TB_VFLAGS := --cc --exe --main --timing --assert -j 2 -Wno-fatal -Wno-WIDTH -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --unroll-count 4 -Idv/ref -Idv/tb -Irtl/include --top-module tb_top

# The models are compiled at TB_OPT, except their largest C++ file. That file holds the
# testbench's initial process as one function of over 200,000 lines, which gcc takes
# many minutes to optimize, and it uses only a few percent of the simulation time. It is
# compiled like Verilator's cold code, unoptimized and with the matching header.
TB_OPT ?= -O1
tb_compile = big=$$(ls -S $(1)/Vtb_top_*.cpp | grep -v Slow | head -n 1); \
  big=$$(basename $$big .cpp); \
  $(MAKE) --no-print-directory -C $(1) -f Vtb_top.mk -j 2 OPT_FAST=$(TB_OPT) \
    "--eval=$$big.o: override OPT_FAST =" \
    "--eval=$$big.o: override VK_PCH_I_FAST = -include Vtb_top__pch.h.slow" \
    "--eval=$$big.o: Vtb_top__pch.h.slow.gch" default
TB_CASES := dv/tests/cases/gen
TB_COVER := dv/tb/bv_tb_cover.sv

# Each entry is test:seed; ISS programs find their stimulus by name
TOP_TESTS ?= smoke:1 vsetvl_edges:1 illegal_vill:1 load_fmacc_store:1 copy:1 whole_reg:1 \
  copy_stream:1 fmacc_chain:1 fp_mix:1 mask_ops:1 scalar_order:1 scalar_results:1 \
  rand_int_1:1 rand_int_2:1 rand_int_3:1 rand_fp_1:1 rand_fp_2:1 rand_fp_3:1 \
  rand_mem_1:1 rand_mem_2:1 rand_mem_3:1 rand_mix_1:1 rand_mix_2:1 rand_mix_3:1 \
  rand_mem_4:1 rand_mem_5:1 rand_mem_6:1 rand_mix_4:1 rand_mix_5:1 \
  perf_vfmacc:1 perf_copy:1 perf_copy_unaligned:1 perf_copy:2 perf_copy_unaligned:2 \
  perf_copy:3 perf_copy_unaligned:3 perf_copy:4 perf_copy_unaligned:4 \
  fault_copy:1 fault_copy:2 fault_load_fmacc_store:3 fault_random:4 fault_random:5 \
  dr1:1 dr2:1 dr6:1 dr7:1 dr8:1 dr10:1 vl0_vstart:1 slverr:1 fence_stores:1 \
  reset_unit:1 reset_unit:2 reset_both:3 reset_bus:1 reset_bus_busy:1 reset_bus_busy:2 \
  reset_bus_ar_waiting:1 reset_bus_ar_waiting:2 reset_bus_drain:1 reset_bus_drain:2 \
  reset_bus_write:1 reset_bus_write:2 reset_bus_fence:1 reset_bus_fence:2 \
  reset_bus_store_held:1 reset_bus_store_held:2 reset_bus_ff:1 reset_bus_ff:2 \
  reset_bus_trap:1 reset_bus_trap:2 reset_bus_kept_beat:1 reset_bus_kept_beat:2 \
  reset_bus_first_cycle:1 reset_bus_first_cycle:2 reset_overlap_bus_first:1 \
  reset_overlap_bus_first:2 reset_overlap_bus_first:4 reset_overlap_unit_first:1 \
  reset_overlap_unit_first:2 reset_overlap_unit_first:4 reset_unit_xlt_owed:1 \
  reset_unit_xlt_owed:2 reset_unit_xlt_owed:3 reset_unit_xlt_owed:4 \
  bus_error_overflow:1 random_mix:1 random_mix:2 random_mix:3 \
  vertex_loop:1 dot4_cancel:1 dot4_frm:1 dot4_frm:2 dot4_vstart:1 dot4_vstart:2 \
  dot_random:1 dot_random:2 dot_random:3 \
  rand_arith_1:1 rand_arith_2:1 rand_arith_3:1 rand_nofp64_1:1 rand_nofp16_1:1 \
  div_special:1 trim_illegal:1 \
  perm_slide:1 perm_gather:1 perm_ired:1 perm_fred:1 perm_mask:1 fred_zero_nan:1 \
  rand_perm_1:1 rand_perm_2:1 rand_perm_3:1 perm_tree:1 perm_tree:2 perm_edges:1 \
  perm_random:1 perm_random:2 perm_random:3 \
  perm_fred_hand:1 perm_fred_e16:1 perm_fred_e16:2 perm_fred_e32:1 perm_fred_e32:2 \
  perm_fred_e64:1 perm_fred_e64:2 fred_edges:1 perm_vlmax:1 perm_vlmax:2 perm_vl0_all:1 \
  rand_perm_4:1 rand_perm_5:1 rand_perm_6:1 \
  perf_perm_ired:1 perf_perm_fred:1 perf_perm_fredosum:1 perf_perm_slide:1 perf_perm_gather:1 \
  perf_perm_compress:1 \
  mem_strided:1 mem_indexed:1 mem_segment:1 mem_ff:1 vl0_forms:1 \
  fault_mem_strided:6 fault_mem_indexed:7 fault_mem_segment:8 \
  fault_forms:1 fault_forms:2 fault_forms:3 ff_trim:1 seg_fault_page:1 seg_fault_page:2 \
  r3_strided_store:1 r5_vloxei_order:1 perf_vlse32:1 perf_vluxei32:1 dr6_forms:1 \
  gatherei16_overlap:1 src_eew_overlap:1 \
  seg_unit:1 seg_unit:2 seg_unit_fault:1 seg_unit_fault:2 perf_vlseg:1 perf_vloxei32:1 \
  r5_vloxei_pairs:1 r5_vloxei_pairs:2 kept_beat_fence:1 kept_beat_fence:2 \
  seg_stream:1 seg_stream:2 \
  perm_chain:1 fault_perm_chain:1 mem_chain:1 mem_chain:2 fault_mem_chain:1 \
  fault_mem_chain:2 fault_mem_chain:3 fault_mem_chain:4 ff_trim_reduce:1 ff_trim_reduce:2 \
  rand_chain_1:1 rand_chain_2:1 rand_chain_3:1 rand_chain_4:1 rand_chain_5:1 rand_chain_6:1 \
  rand_stress_1:1 rand_stress_2:1 rand_stress_3:1 rand_stress_4:1 rand_stress_5:1 \
  rand_stress_6:1 rand_stress_1:2 rand_stress_2:2 rand_stress_3:2 rand_stress_4:2 \
  rand_stress_5:2 rand_stress_6:2 fault_rand_stress_1:2 fault_rand_stress_4:3 \
  fault_rand_stress_6:4 stress_shared_read:1 stress_shared_read:2 stress_shared_read:3 \
  stress_war:1 stress_war:2 stress_war:3 stress_gather:1 stress_gather:2 stress_xlt_fault:1 \
  stress_xlt_fault:2 stress_xlt_fault:3 stress_crowd:1 stress_crowd:2 stress_crowd:3 \
  corner_random:1 corner_random:3 corner_random:4 corner_random:5 corner_random_trap:2 \
  corner_random_trap:68 corner_fp_trap:1 corner_fp_trap:2 corner_widen_subnormal:1 \
  corner_inactive_fault:1 corner_inactive_fault:2 corner_ff_vstart:1 corner_ff_vstart:2 corner_vstart_legal:1 \
  corner_flags_trap:1 corner_flags_trap:2 corner_ack_late:1 corner_ack_late:2 \
  corner_trap_fence:1 corner_trap_fence:2 corner_trap_reset:1 corner_trap_reset:2 \
  corner_reset_fence:1 corner_reset_fence:2 \
  slow_rand_mix_4:1 slow_rand_perm_2:1 slow_rand_mem_5:1 slow_scalar_results:1 \
  slow_rand_arith_2:1 slow_mem_segment:1 slow_mem_indexed:1 slow_rand_chain_1:1 \
  slow_whole_reg:1 slow_perm_mask:1 slow_mem_ff:1 fault_slow_rand_mem_4:1 \
  fault_rand_arith_1:2 fault_rand_int_1:2 fault_rand_fp_2:2 fault_rand_perm_1:2 \
  fault_rand_mix_5:2 fault_rand_chain_2:2 \
  cov_illegal_forms:1 cov_misaligned:1 cov_pageq_hit:1 cov_pageq_hit:2 cov_read_error_beats:1 \
  cov_fp_corners:1 dr13:1 dr13:2 dr14:1 dr14:2 trap_bus_reset:1 trap_unit_reset:1 \
  trap_unit_reset:2 scalar_move_vstart:1 scalar_move_vstart:2 gatherei16_dest:1 \
  edge_random_fault:1 edge_random_chain:1 edge_random_fast:1 edge_random_special:1 \
  edge_ff_every:1 fault_forms_long:1 overlap_legal:1 edge_reset_random:1 edge_reset_random_both:2 \
  axi_b_bunch:1 axi_b_bunch:2 axi_r_bunch:1 reset_bus_edges:1 reset_bus_held_report:1 \
  reset_bus_held_report:2 page_edge_overlap:1 page_edge_overlap:2 seg_store_vstart:1 \
  seg_store_vstart:2 reset_bus_twice:1 reset_bus_twice:2 reset_bus_bunch:1 reset_bus_bunch:2 \
  illegal_result:1 illegal_result:2 reset_bus_kept_drop:1 reset_bus_kept_drop:2 \
  reset_bus_kept_drop:3 arid0_strided:1 arid0_strided:2 arid0_pair:1 arid0_pair:2 \
  reset_unit_ar_sweep:1 reset_unit_ar_sweep:2 reset_unit_aw_sweep:1 reset_unit_aw_sweep:2 \
  reset_unit_w_sweep:1 reset_unit_w_sweep:2 reset_first_access_unit:1 reset_first_access_unit:2 \
  reset_first_access_bus:1 reset_first_access_bus:2 reset_first_access_both:1 \
  reset_first_access_both:2 reset_bus_last_edge:1 reset_bus_last_edge:2 reset_xlt_random:1 \
  reset_xlt_random:2 \
  gate_all:1

tb_stim = $(TB_CASES)/$(patsubst slow_%,%,$(patsubst fault_%,%,$(1))).stim

.PHONY: test-top tb-build
tb-build: $(TB_BUILD)/Vtb_top

# The default build also counts line and branch coverage and the test plan's cover
# points (make coverage reads them)
$(TB_BUILD)/Vtb_top: $(TB_DEPS) $(TB_COVER) $(TB_DUT_F) $(TB_MODELS_F)
	@mkdir -p $(TB_BUILD)
	verilator $(TB_VFLAGS) --coverage-line --coverage-user --Mdir $(TB_BUILD)/obj -o ../Vtb_top -f $(TB_DUT_F) -f $(TB_MODELS_F) $(TB_CHK) $(TB_COVER) $(TB_SRC)
	$(call tb_compile,$(TB_BUILD)/obj)

# Tests run side by side, up to TOP_JOBS at once, on the one model. The wall-clock limit
# only guards against a hung simulator: a test stopped by it fails.
TOP_JOBS ?= $(NPROC)
TOP_WALL_LIMIT ?= 1200

# The dependent-chain programs run longest, so they start first
TOP_TESTS_FIRST := mem_chain fault_mem_chain perm_chain fault_perm_chain
top_order = $(filter $(addsuffix :%,$(TOP_TESTS_FIRST)),$(1)) \
  $(filter-out $(addsuffix :%,$(TOP_TESTS_FIRST)),$(1))

test-top:
	@mkdir -p $(TB_BUILD)/logs
	@$(MAKE) --no-print-directory tb-build >$(TB_BUILD)/logs/build.log 2>&1 || \
	  { tail -n 30 $(TB_BUILD)/logs/build.log; echo "FAIL top/build"; echo "top: 0 passed, 1 failed"; exit 1; }
	@rm -f $(TB_BUILD)/logs/*.rc
	@mkdir -p $(TB_BUILD)/cov
	@rm -f $(TB_BUILD)/cov/*.dat
	@printf '%s\n' $(call top_order,$(TOP_TESTS)) | xargs -P $(TOP_JOBS) -I '{}' bash -c '\
	  entry={}; test=$${entry%%:*}; seed=$${entry##*:}; \
	  log=$(TB_BUILD)/logs/$$test.$$seed.log; \
	  program=$${test#fault_}; program=$${program#slow_}; \
	  timeout $(TOP_WALL_LIMIT) $(TB_BUILD)/Vtb_top +test=$$test +seed=$$seed \
	    +stim=$(TB_CASES)/$$program.stim \
	    +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +verilator+coverage+file+$(TB_BUILD)/cov/$$test.$$seed.dat >$$log 2>&1; \
	  echo $$? >$$log.rc'
	@pass=0; fail=0; \
	for entry in $(TOP_TESTS); do \
	  test=$${entry%%:*}; seed=$${entry##*:}; \
	  log=$(TB_BUILD)/logs/$$test.$$seed.log; \
	  grep -E '^figure:' $$log; \
	  if grep -qE "^PASS top/$$test " $$log; then \
	    pass=$$((pass + 1)); echo "PASS top/$$test seed $$seed"; \
	  else \
	    fail=$$((fail + 1)); \
	    if [ "$$(cat $$log.rc 2>/dev/null)" = 124 ]; then why="wall-clock limit of $(TOP_WALL_LIMIT) s"; \
	    else why=$$(grep -m1 -E '^ERROR|^%Error' $$log || echo "no verdict, see $$log"); fi; \
	    echo "FAIL top/$$test seed $$seed ($$why)"; \
	  fi; \
	done; \
	echo "top: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Trimmed builds: one testbench model each, running the tests whose instructions the
# build keeps, e.g. make test-top-no_fp64. An ISS program that uses FP64 or FP16 is left
# out of the build that lacks it, so those builds run the random FP programs drawn for them
# (rand_nofp64, rand_nofp16).
TRIM_BUILDS := no_fp64 no_fp16 no_dot
TOP_TESTS_TRIM := smoke:1 illegal_vill:1 trim_illegal:1 vsetvl_edges:1 copy:1 whole_reg:1 \
  copy_stream:1 fmacc_chain:1 mask_ops:1 rand_int_1:1 rand_int_2:1 rand_int_3:1 \
  rand_mem_1:1 rand_mem_2:1 rand_mem_3:1 fault_copy:1 random_mix:1 \
  corner_random:1 corner_random:3 corner_inactive_fault:1 corner_flags_trap:1 \
  corner_trap_reset:1
TOP_TESTS_no_fp64 := $(TOP_TESTS_TRIM) rand_nofp64_1:1 dot4_vstart:1 vertex_loop:1 \
  perm_fred_hand:1 perm_fred_e16:1 perm_fred_e32:1 perm_vlmax:1 perm_vl0_all:1
TOP_TESTS_no_fp16 := $(TOP_TESTS_TRIM) rand_nofp16_1:1 load_fmacc_store:1 scalar_order:1 \
  vertex_loop:1 perm_fred_hand:1 perm_fred_e32:1 perm_fred_e64:1 perm_vlmax:1 perm_vl0_all:1
TOP_TESTS_no_dot := $(TOP_TESTS_TRIM) load_fmacc_store:1 scalar_order:1 \
  rand_fp_1:1 rand_fp_2:1 rand_fp_3:1 rand_mix_1:1 rand_mix_2:1 \
  rand_mix_3:1 rand_arith_1:1 rand_arith_2:1 rand_arith_3:1 rand_nofp64_1:1 \
  rand_nofp16_1:1 div_special:1

.PHONY: $(addprefix test-top-,$(TRIM_BUILDS))

build/tb_%/Vtb_top: $(TB_DEPS) rtl/bv_top_%.f $(TB_MODELS_F)
	@mkdir -p build/tb_$*
	verilator $(TB_VFLAGS) --Mdir build/tb_$*/obj -o ../Vtb_top -f rtl/bv_top_$*.f -f $(TB_MODELS_F) $(TB_CHK) $(TB_SRC)
	$(call tb_compile,build/tb_$*/obj)

$(addprefix test-top-,$(TRIM_BUILDS)): test-top-%:
	@mkdir -p build/tb_$*/logs
	@$(MAKE) --no-print-directory build/tb_$*/Vtb_top >build/tb_$*/logs/build.log 2>&1 || \
	  { tail -n 30 build/tb_$*/logs/build.log; echo "FAIL top-$*/build"; echo "top-$*: 0 passed, 1 failed"; exit 1; }
	@pass=0; fail=0; \
	for entry in $(TOP_TESTS_$*); do \
	  test=$${entry%%:*}; seed=$${entry##*:}; \
	  log=build/tb_$*/logs/$$test.$$seed.log; \
	  program=$${test#fault_}; program=$${program#slow_}; \
	  stim=$(TB_CASES)/$$program.stim; \
	  timeout 600 build/tb_$*/Vtb_top +test=$$test +seed=$$seed +stim=$$stim \
	    +verilator+seed+$$seed +verilator+rand+reset+2 >$$log 2>&1; \
	  if grep -qE "^PASS top/$$test " $$log; then \
	    pass=$$((pass + 1)); echo "PASS top-$*/$$test seed $$seed"; \
	  else \
	    fail=$$((fail + 1)); \
	    echo "FAIL top-$*/$$test seed $$seed ($$(grep -m1 -E '^ERROR|^%Error' $$log || echo 'no verdict, see '$$log))"; \
	  fi; \
	done; \
	echo "top-$*: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
