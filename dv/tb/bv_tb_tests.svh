// Top-level tests, included in tb_top

// Virtual buffers for directed tests
localparam longint unsigned BUF_A = 64'h0010_0000;
localparam longint unsigned BUF_B = 64'h0020_0000;
localparam longint unsigned BUF_C = 64'h0030_0000;
localparam longint unsigned BUF_D = 64'h0040_0000;
localparam longint unsigned FAR_BASE = 64'h0100_0000;

// Registers named by the encoders (values travel in op1 and op2)
localparam int XA = 10;
localparam int XB = 11;
localparam int XN = 12;
localparam int XT = 5;

function automatic logic [31:0] random_fp32(int exponent_low, int exponent_high);
  return {1'($urandom_range(0, 1)), 8'($urandom_range(exponent_low, exponent_high)), 23'($urandom)};
endfunction

function automatic void fill_random(longint unsigned va, int unsigned bytes);
  for (int unsigned b = 0; b < bytes; b += 8) u_core.preload(va + b, {$urandom, $urandom});
endfunction

function automatic void fill_fp32(longint unsigned va, int unsigned count, int exponent_low,
                                  int exponent_high);
  for (int unsigned i = 0; i < count; i += 2)
  u_core.preload(va + 4 * i, {
                 random_fp32(exponent_low, exponent_high), random_fp32(exponent_low, exponent_high)
                 });
endfunction

function automatic void add_vsetvli(int sew, int lmul, longint unsigned avl, bit tail_agnostic = 1,
                                    bit mask_agnostic = 1);
  u_core.add(item_vec(enc_vsetvli(XT, XN, vtype_imm(sew, lmul, tail_agnostic, mask_agnostic)), avl
             ));
endfunction

function automatic void add_fence();
  u_core.add(item_fence());
endfunction

// Program runs and final checks take place in one process of their own. The simulator
// compiles a copy of a task for every place that calls it, and this keeps one copy.
int unsigned core_job = 0;
longint unsigned core_job_limit;
bit core_job_iss;

initial begin
  forever begin
    wait (core_job != 0);
    if (core_job == 1) u_core.run_program(core_job_limit);
    else u_core.final_check(core_job_iss);
    core_job = 0;
  end
end

// Run what is queued and start the next part from an empty program
task automatic run_part(longint unsigned limit = 2000000);
  core_job_limit = limit;
  core_job = 1;
  wait (core_job == 0);
  u_core.program_items.delete();
endtask

task automatic final_check(bit use_iss);
  core_job_iss = use_iss;
  core_job = 2;
  wait (core_job == 0);
endtask

task automatic finish_with_dump(bit use_iss = 0);
  u_core.add_dump_epilogue();
  run_part();
  wait_quiet();
  final_check(use_iss);
endtask

task automatic wait_quiet();
  int unsigned count = 0;
  while (!(u_mem.quiet() && bv_idle) && count < 5000) begin
    @(posedge clk);
    count++;
  end
  if (count >= 5000) tb_error("unit or memory not idle 5000 cycles after the program");
endtask

// Pages given a fault by inject_region_faults: page number shifted left by one, with the
// store kind in bit 0
longint unsigned injected_faults[$];

// Every injected fault was met: the handler repaired its page, or the page was last
// answered with a fault (a trimmed fault-only-first load). A trimmed load changes vl, so the
// program may leave a page alone that the fault-free run touched, and then a fault that
// was not met is only noted.
function automatic void check_faults_met();
  foreach (injected_faults[i]) begin
    longint unsigned vpn = injected_faults[i] >> 1;
    bit store = injected_faults[i][0];
    bit pending = store ? fault_store.exists(vpn) : fault_load.exists(vpn);
    bit answered = store ? last_answer_store.exists(vpn) && last_answer_store[vpn] != 0 :
        last_answer_load.exists(vpn) && last_answer_load[vpn] != 0;
    if (pending && !answered) begin
      if (u_core.trims == 0)
        tb_error($sformatf("the %s fault injected on page %h was never met",
                           store ? "store" : "load", vpn << 12));
      else
        tb_note($sformatf("the %s fault injected on page %h was not met after a trim",
                          store ? "store" : "load", vpn << 12));
    end
  end
endfunction

// Faults on pages of the ISS program region that the program touches, each for the
// access kind that touches it, so that every injected fault is met. The pages come from a
// run of the whole program on a copy of the reference model.
function automatic void inject_region_faults(int unsigned count);
  bv_tb_ref_pkg::bv_tb_page_probe probe = new();
  longint unsigned first_page = region_base >> 12;
  longint unsigned last_page = (region_base + region_bytes - 1) >> 12;
  longint unsigned candidates[$];
  probe.mem = u_core.model.mem;
  probe.vrf = u_core.model.vrf;
  probe.set_vl_vtype(u_core.model.get_vl(), u_core.model.get_vtype());
  foreach (u_core.program_items[i]) begin
    item_t item = u_core.program_items[i];
    bv_ref_rsp rsp;
    if (item.kind == ITEM_S) begin
      for (int b = 0; b < item.size; b++) probe.write_byte(item.addr + b, item.data[8*b+:8]);
    end else if (item.kind == ITEM_V) begin
      probe.execute(item.insn, item.op1, item.op2, item.frm, item.vxrm, item.vstart, rsp);
    end
  end

  // Candidates are page numbers shifted left by one, with the store kind in bit 0
  foreach (probe.load_pages[vpn])
  if (vpn >= first_page && vpn <= last_page) candidates.push_back(vpn << 1);
  foreach (probe.store_pages[vpn])
  if (vpn >= first_page && vpn <= last_page) candidates.push_back((vpn << 1) | 1);
  if (candidates.size() == 0) begin
    tb_error("the program touches no page of its region, so no fault can be injected");
    return;
  end
  for (int i = 0; i < count && candidates.size() != 0; i++) begin
    int unsigned pick = $urandom_range(0, candidates.size() - 1);
    longint unsigned vpn = candidates[pick] >> 1;
    bit store = candidates[pick][0];
    int unsigned kind = $urandom_range(1, 2);
    candidates.delete(pick);
    injected_faults.push_back((vpn << 1) | store);
    if (store) fault_store[vpn] = kind;
    else fault_load[vpn] = kind;
    tb_note($sformatf("fault injected: page %h %s %s", vpn << 12, store ? "store" : "load",
                      kind == 1 ? "page" : "access"));
  end
endfunction

// From a random one on, every masked vle<eew>ff.v of the program becomes a candidate for
// a fault that trims it, behind a fence that flushes the micro-TLB
function automatic void add_trim_candidates();
  int unsigned found[$];
  bit masked_ff[int unsigned];
  int unsigned first;
  item_t items[$];
  foreach (u_core.program_items[i]) begin
    logic [31:0] insn = u_core.program_items[i].insn;
    if (u_core.program_items[i].kind == ITEM_V && insn[6:0] == OPC_LOAD_FP &&
        insn[31:29] == 3'd0 && insn[27:26] == 2'b00 && insn[24:20] == 5'b10000 && !insn[25]) begin
      found.push_back(i);
      masked_ff[i] = 1;
    end
  end
  if (found.size() == 0) return;
  first = found[$urandom_range(0, found.size()-1)];
  foreach (u_core.program_items[i]) begin
    if (i >= first && masked_ff.exists(i)) begin
      items.push_back(item_fence_flush());
      u_core.trim_candidate[items.size()] = 1;
    end
    items.push_back(u_core.program_items[i]);
  end
  u_core.program_items = items;
endfunction

// ISS program, optionally with faults and scrambled pages
task automatic test_iss(string path, int unsigned faults);
  scramble_pages = faults != 0;
  u_core.add_zero_prologue();
  if (u_core.load_stim(path) == 0) return;
  if (faults != 0) begin
    inject_region_faults(faults);
    add_trim_candidates();
  end
  u_core.add_dump_epilogue();
  run_part();
  wait_quiet();
  final_check(u_core.follow_iss);
  if (faults != 0 && u_core.traps_fault == 0 && u_core.trims == 0)
    tb_error("no fault was taken, the injection missed the program");
  check_faults_met();
  tb_note($sformatf(
          "%0d responses, %0d faults, %0d trims, %0d illegal, %0d completions%s",
          u_core.responses,
          u_core.traps_fault,
          u_core.trims,
          u_core.traps_illegal,
          u_core.cmpl_count,
          u_core.follow_iss ? "" : ", final state checked against the model only"
          ));
endtask

task automatic test_smoke();
  u_core.add_zero_prologue();
  fill_random(BUF_A, 1024);
  fill_random(BUF_B, 1024);
  add_vsetvli(32, 1, 37, 0, 0);
  u_core.add(item_vec(enc_vle(32, 1, XA), BUF_A));
  u_core.add(item_vec(enc_vse(32, 1, XB), BUF_B));
  add_vsetvli(32, 2, 9);
  fill_fp32(BUF_C, 32, 120, 134);
  u_core.add(item_vec(enc_vle(32, 2, XA), BUF_C));
  u_core.add(item_vec(enc_opfvv(F6_VFADD, 4, 2, 2)));
  u_core.add(item_vec(enc_vse(32, 4, XB), BUF_B + 256));
  finish_with_dump();
endtask

// vill, reserved encodings and features this build rejects
task automatic test_illegal();
  u_core.add_zero_prologue();
  fill_fp32(BUF_A, 512, 120, 134);

  // vtype still has vill after reset
  u_core.add(item_vec(enc_vle(32, 8, XA), BUF_A));
  u_core.add(item_vec(enc_opfvv(F6_VFMACC, 8, 16, 24)));
  u_core.add(item_vec(enc_vse(32, 8, XA), BUF_B));
  u_core.add(item_vec(enc_vlre(2, 32, 2, XA), BUF_A));

  // Reserved vtype sets vill again
  add_vsetvli(32, 4, 64);
  u_core.add(item_vec(enc_vsetvl(XT, XN, XA), 20, 64'h0000_0000_0000_0100));
  u_core.add(item_vec(enc_opfvv(F6_VFADD, 4, 8, 12)));
  add_vsetvli(32, 4, 64);

  // Misaligned groups, overlap of mask and destination, FP at SEW 8
  u_core.add(item_vec(enc_vle(32, 2, XA), BUF_A));
  u_core.add(item_vec(enc_opfvv(F6_VFADD, 4, 9, 12)));
  u_core.add(item_vec(enc_opfvv(F6_VFADD, 0, 8, 12, 0)));
  u_core.add(item_vec(enc_vlre(3, 8, 2, XA), BUF_A));
  add_vsetvli(8, 1, 16);
  u_core.add(item_vec(enc_opfvv(F6_VFADD, 4, 8, 12)));

  // vsetvl with nonzero bits 29:25, mew set, reserved frm
  u_core.add(item_vec(enc_vsetvl(XT, XN, XA) | 32'h0200_0000, 8, 64'h10));
  u_core.add(item_vec(enc_vle(32, 8, XA) | 32'h1000_0000, BUF_A));
  add_vsetvli(32, 1, 16);
  u_core.add(item_vec(enc_opfvv(F6_VFADD, 4, 8, 12), 0, 0, 0, 3'd5));

  // Legal again, to see the unit carries on
  u_core.add(item_vec(enc_vle(32, 8, XA), BUF_A));
  u_core.add(item_vec(enc_opfvv(F6_VFADD, 9, 8, 8)));
  finish_with_dump();
  if (u_core.traps_illegal < 8)
    tb_error($sformatf("only %0d illegal responses", u_core.traps_illegal));
endtask

// Chain of dependent vfmacc.vv at LMUL 8, SEW 32
task automatic test_perf_vfmacc();
  int unsigned chain = 64;
  longint unsigned cycles;
  real rate;
  set_performance_knobs();
  u_core.add_zero_prologue();
  fill_fp32(BUF_A, 384, 120, 128);
  add_vsetvli(32, 8, 128);
  u_core.add(item_vec(enc_vle(32, 8, XA), BUF_A));
  u_core.add(item_vec(enc_vle(32, 16, XA), BUF_A + 512));
  u_core.add(item_vec(enc_vle(32, 24, XA), BUF_A + 1024));
  add_fence();
  run_part();

  add_vsetvli(32, 8, 128);
  for (int i = 0; i < chain; i++) u_core.add(item_vec(enc_opfvv(F6_VFMACC, 24, 16, 8)));
  add_fence();
  run_part();
  cycles = u_core.last_cmpl_cycle - u_core.first_req_cycle + 1;
  rate   = real'(chain * 128) / real'(cycles);
  tb_note($sformatf("vfmacc chain: %0d FMAs in %0d cycles", chain * 128, cycles));
  print_figure("vfmacc_lmul8_fma_per_cycle", rate, 7.2);
  if (rate < 7.2) tb_error($sformatf("vfmacc chain at %0.2f FMAs per cycle, target 7.2", rate));
  finish_with_dump();
endtask

// vle32/vse32 copy at memory latency 40 to 60 with 10% read-channel stalls
task automatic test_perf_copy(int unsigned source_offset);
  int unsigned total = 65536;
  longint unsigned read_cycles;
  longint unsigned write_cycles;
  real read_rate;
  real write_rate;
  string suffix = source_offset == 0 ? "aligned" : "unaligned";
  set_performance_knobs();
  u_core.add_zero_prologue();
  add_fence();
  run_part();

  fill_random(BUF_A, total + 64);
  fill_random(BUF_B, total);
  clear_traffic_stats();
  u_copy_mon.start();
  for (int unsigned done = 0; done < total; done += 512) begin
    add_vsetvli(32, 8, (total - done) / 4);
    u_core.add(item_vec(enc_vle(32, 8, XA), BUF_A + source_offset + done));
    u_core.add(item_vec(enc_vse(32, 8, XB), BUF_B + done));
  end
  add_fence();
  run_part();
  read_cycles = r_last_cycle - r_first_cycle + 1;
  write_cycles = w_last_cycle - w_first_cycle + 1;
  read_rate = real'(total) / real'(read_cycles);
  write_rate = real'(total) / real'(write_cycles);
  tb_note($sformatf(
          "copy %s: %0d bytes, %0d read beats in %0d cycles, %0d write beats in %0d",
          suffix,
          total,
          r_beats,
          read_cycles,
          w_beats,
          write_cycles
          ));
  u_copy_mon.report({"copy ", suffix});
  print_figure({"copy_", suffix, "_read_bytes_per_cycle"}, read_rate, 28.0);
  print_figure({"copy_", suffix, "_write_bytes_per_cycle"}, write_rate, 28.0);
  if (read_rate < 28.0 || write_rate < 28.0)
    tb_error($sformatf(
             "copy %s at %0.2f / %0.2f bytes per cycle, target 28", suffix, read_rate, write_rate));
  finish_with_dump();
endtask

// A page or access fault at a random element of loads and stores, restarted by the handler
task automatic test_fault_random();
  scramble_pages = 1;
  u_core.add_zero_prologue();
  for (int round = 0; round < 8; round++) begin
    int unsigned element = $urandom_range(1, 127);
    longint unsigned page = FAR_BASE + round * 64'h10_000;
    longint unsigned source = page + 4096 - 4 * element;
    longint unsigned target = page + 64'h8000 + 4096 - 4 * $urandom_range(0, 127);
    int unsigned kind = $urandom_range(1, 2);
    fill_fp32(source, 128, 120, 134);
    fill_random(target, 512);
    if (round % 2 == 0) fault_load[(source>>12)+1] = kind;
    else fault_store[(target>>12)+1] = kind;
    add_vsetvli(32, 8, 128);
    u_core.add(item_vec(enc_vle(32, 8, XA), source));
    u_core.add(item_vec(enc_opfvv(F6_VFADD, 16, 8, 8)));
    u_core.add(item_vec(enc_vse(32, 16, XB), target));
  end
  finish_with_dump();
  if (u_core.traps_fault < 8)
    tb_error($sformatf("%0d faults taken, 8 injected", u_core.traps_fault));
endtask

// DR-1: a narrowed slice is complete before a store reads it
task automatic test_dr1();
  r_stall_pct = 30;
  u_core.add_zero_prologue();
  fill_fp32(BUF_A, 256, 110, 140);
  fill_random(BUF_B, 1024);
  for (int round = 0; round < 4; round++) begin
    add_vsetvli(32, 8, 128);
    u_core.add(item_vec(enc_vle(32, 8, XA), BUF_A + 64 * round));
    add_vsetvli(16, 4, 128);
    u_core.add(item_vec(enc_opfvv(6'b010010, 4, 8, 5'b10100)));
    u_core.add(item_vec(enc_vse(16, 4, XB), BUF_B + 256 * round));
    u_core.add(item_vec(enc_vle(16, 4, XA), BUF_A + 512 + 64 * round));
    u_core.add(item_vec(enc_vse(16, 4, XB), BUF_C + 256 * round));
  end
  finish_with_dump();
endtask

// DR-2: a source read more than once is released at its last use
task automatic test_dr2();
  r_stall_pct = 20;
  u_core.add_zero_prologue();
  fill_fp32(BUF_A, 1024, 120, 134);
  fill_random(BUF_D, 64);
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), BUF_D));
  add_vsetvli(32, 8, 128);
  u_core.add(item_vec(enc_vle(32, 16, XA), BUF_A));
  u_core.add(item_vec(enc_vle(32, 24, XA), BUF_A + 512));
  for (int round = 0; round < 4; round++) begin
    u_core.add(item_vec(enc_opfvv(F6_VFADD, 8, 16, 24, 0)));
    u_core.add(item_vec(enc_opfvv(6'b011011, 0, 24, 16)));
    u_core.add(item_vec(enc_vse(32, 8, XB), BUF_B + 512 * round));
  end
  u_core.add(item_vec(enc_opfvv(F6_VFMACC, 8, 16, 16)));
  u_core.add(item_vec(enc_vle(32, 16, XA), BUF_A + 1024));
  u_core.add(item_vec(enc_vse(32, 8, XB), BUF_C));
  finish_with_dump();
endtask

// DR-6: answers change after every request; each page is translated once per instruction
task automatic test_dr6();
  u_core.add_zero_prologue();
  for (int unsigned page = 0; page < 512; page++) begin
    u_core.preload(FAR_BASE + page * 4096, {$urandom, $urandom});
    flip_after_answer[(FAR_BASE>>12)+page] = 1;
  end
  add_vsetvli(8, 8, 512);
  u_core.add(item_vec(enc_vlse(8, 8, XA, XB), FAR_BASE, 4096));
  u_core.add(item_vec(enc_vlse(8, 16, XA, XB), FAR_BASE + 1, 4096));
  finish_with_dump();
endtask

// DR-7: a vsetvli queued behind a faulting vle32 must not survive the trap
task automatic test_dr7();
  scramble_pages = 1;
  u_core.add_zero_prologue();
  for (int round = 0; round < 4; round++) begin
    longint unsigned source = FAR_BASE + round * 64'h10_000 + 4096 - 4 * $urandom_range(1, 127);
    fill_fp32(source, 128, 120, 134);
    fault_load[(source>>12)+1] = 1;
    add_vsetvli(32, 8, 128);
    u_core.add(item_vec(enc_vle(32, 8, XA), source));
    add_vsetvli(32, 1, 3);
    u_core.add(item_vec(enc_opfvv(F6_VFADD, 16, 8, 8)));
    add_vsetvli(64, 2, 5);
    u_core.add(item_vec(enc_opfvv(F6_VFADD, 18, 8, 8)));
  end
  finish_with_dump();
  if (u_core.traps_fault < 4)
    tb_error($sformatf("%0d faults taken, 4 injected", u_core.traps_fault));
endtask

// DR-8: a request held valid across a fault response and an illegal response
task automatic test_dr8();
  longint unsigned source = FAR_BASE + 4096 - 4 * 77;
  scramble_pages = 1;
  u_core.add_zero_prologue();
  fill_fp32(source, 128, 120, 134);
  for (int pass = 0; pass < 2; pass++) begin
    fault_load[(source>>12)+1] = 1;
    add_vsetvli(32, 8, 128);
    u_core.add(item_vec(enc_vle(32, 8, XA), source));
    for (int i = 0; i < 24; i++) u_core.add(item_vec(enc_opfvv(F6_VFADD, 16, 8, 8)));
    add_vsetvli(8, 1, 16);
    u_core.add(item_vec(enc_opfvv(F6_VFADD, 4, 8, 12)));
    for (int i = 0; i < 24; i++) add_vsetvli(32, 1, 1 + i);
    u_core.add(item_fence_flush());
    run_part();
    u_core.hold_across_trap = 0;
  end
  finish_with_dump();
  if (u_core.traps_fault < 2 || u_core.traps_illegal < 2)
    tb_error($sformatf(
             "%0d faults and %0d illegal responses, 2 of each expected",
             u_core.traps_fault,
             u_core.traps_illegal
             ));
endtask

// vl = 0 and vstart >= vl write nothing; a nonzero vstart below vl is honoured
task automatic test_vl0_vstart();
  u_core.add_zero_prologue();
  fill_fp32(BUF_A, 512, 120, 134);
  fill_random(BUF_B, 1024);
  u_core.add(item_vec(enc_vlre(8, 32, 8, XA), BUF_A));
  add_vsetvli(32, 1, 0);
  u_core.add(item_vec(enc_vle(32, 1, XA), BUF_A));
  u_core.add(item_vec(enc_vse(32, 8, XB), BUF_B));
  u_core.add(item_vec(enc_opfvv(F6_VFADD, 2, 8, 8)));
  u_core.add(item_vec(enc_opfvv(F6_VFMACC, 3, 8, 9)));
  add_vsetvli(32, 1, 10, 0, 0);
  u_core.add(item_vec(enc_vle(32, 1, XA), BUF_A, 0, 10));
  u_core.add(item_vec(enc_vle(32, 1, XA), BUF_A, 0, 12));
  u_core.add(item_vec(enc_vse(32, 8, XB), BUF_B, 0, 10));
  u_core.add(item_vec(enc_opfvv(F6_VFMACC, 3, 8, 9), 0, 0, 20));
  u_core.add(item_vec(enc_opfvv(F6_VFADD, 5, 8, 9), 0, 0, 4));
  u_core.add(item_vec(enc_vle(32, 6, XA), BUF_A + 64, 0, 3));
  u_core.add(item_vec(enc_vse(32, 9, XB), BUF_B + 128, 0, 7));
  u_core.add(item_vec(enc_vlre(1, 8, 12, XA), BUF_A, 0, 60));
  u_core.add(item_vec(enc_vlre(1, 8, 13, XA), BUF_A, 0, 64));
  finish_with_dump();
endtask

// SLVERR on a read and on a write in the middle of their bursts
task automatic test_slverr();
  bit read_seen = 0;
  bit write_seen = 0;
  bit overflow_seen = 0;
  u_core.add_zero_prologue();
  fill_fp32(BUF_A, 512, 120, 134);
  fill_random(BUF_B, 2048);
  add_vsetvli(32, 8, 128);
  u_core.add(item_vec(enc_vle(32, 16, XA), BUF_A + 512));
  add_fence();
  run_part();

  read_error_beat[va_to_pa(BUF_A+32)] = BV_AXI_RESP_SLVERR;
  write_error_beat[va_to_pa(BUF_B+256+64)] = BV_AXI_RESP_SLVERR;
  // The whole failing read may be dropped, not only its failing beat
  u_core.excuse_vreg(8, '1);
  u_core.excuse_vreg(9, '1);
  u_core.add(item_vec(enc_vle(32, 8, XA), BUF_A));
  u_core.add(item_vec(enc_vse(32, 16, XB), BUF_B + 256));
  add_fence();
  run_part();

  // The unit carries on after the errors
  u_core.add(item_vec(enc_vle(32, 24, XA), BUF_A + 512));
  u_core.add(item_vec(enc_vse(32, 24, XB), BUF_B + 1024));
  finish_with_dump();
  foreach (u_core.bus_errors[i]) begin
    tb_note($sformatf(
            "bus error: write %0d resp %0d addr %h overflow %0d",
            u_core.bus_errors[i].write,
            u_core.bus_errors[i].resp,
            u_core.bus_errors[i].addr,
            u_core.bus_errors[i].overflow
            ));
    if (!u_core.bus_errors[i].write && u_core.bus_errors[i].addr == va_to_pa(
            BUF_A
        ) && u_core.bus_errors[i].resp == BV_AXI_RESP_SLVERR)
      read_seen = 1;
    if (u_core.bus_errors[i].write && u_core.bus_errors[i].addr == va_to_pa(
            BUF_B + 256
        ) && u_core.bus_errors[i].resp == BV_AXI_RESP_SLVERR)
      write_seen = 1;
    overflow_seen |= u_core.bus_errors[i].overflow;
  end
  if (!read_seen) tb_error("read SLVERR not reported with the burst address");
  if (!write_seen && !overflow_seen) tb_error("write SLVERR neither reported nor counted");
  if (read_error_beat.size() != 0 || write_error_beat.size() != 0)
    tb_error("an injected bus error was never used");
endtask

// Fence with stores waiting for slow write responses, with and without a TLB flush
task automatic test_fence_stores();
  b_lat_min = 40;
  b_lat_max = 80;
  u_core.add_zero_prologue();
  fill_random(BUF_A, 4096);
  add_vsetvli(64, 8, 64);
  u_core.add(item_vec(enc_vle(64, 8, XA), BUF_A));
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < 8; i++)
    u_core.add(item_vec(enc_vse(64, 8, XB), BUF_B + 4096 * round + 512 * i));
    add_fence();
    u_core.add(item_vec(enc_vle(64, 16, XA), BUF_B + 4096 * round + 512 * round));
    u_core.add(item_vec(enc_vse(64, 16, XB), BUF_C + 512 * round));
  end
  add_fence();
  finish_with_dump();
endtask

// After a unit reset the old copy is abandoned: a new program starts in the first cycle
// after the reset, and the bytes of the abandoned stores take the unit's values
task automatic restart_after_unit_reset(longint unsigned abandoned_base,
                                        longint unsigned abandoned_bytes, bit store_first = 0);
  longint unsigned latency;
  longint unsigned release_cycle;
  int unsigned reports = u_core.bus_errors.size();
  u_core.check_flags_at_reset();
  u_core.model_fflags = u_core.dut_fflags;
  u_core.model_vxsat = u_core.dut_vxsat;
  u_core.unit_reset_state();
  u_core.forget_store_checks();
  u_core.ignore_writes = 1;
  u_core.program_items.delete();

  // A store that needs no load goes first, so its beats meet whatever is left of an old burst
  if (store_first) begin
    add_vsetvli(32, 8, 128);
    u_core.add(item_vec(enc_opv(6'b010111, 3'b011, 16, 0, 7)));
    u_core.add(item_vec(enc_vse(32, 16, XB), BUF_D + 2048));
  end

  // Nothing of the old copy is architectural now
  fill_random(BUF_C, 2048);
  u_core.add(item_vec(enc_vlre(8, 32, 8, XA), BUF_C));
  u_core.add(item_vec(enc_vlre(8, 8, 0, XA), u_core.ZERO_BASE));
  u_core.add(item_vec(enc_vlre(8, 8, 16, XA), u_core.ZERO_BASE));
  u_core.add(item_vec(enc_vlre(8, 8, 24, XA), u_core.ZERO_BASE));
  add_vsetvli(32, 8, 128);
  u_core.add(item_vec(enc_vse(32, 8, XB), BUF_D));
  u_core.add(item_vec(enc_vle(32, 16, XA), BUF_C + 512));
  u_core.add(item_vec(enc_vse(32, 16, XB), BUF_D + 512));
  fork
    run_part();
  join_none
  wait (rst_n && axi_rst_n);
  release_cycle = cycle;
  wait (u_core.first_req_cycle != 0 || !u_core.running);
  latency = u_core.first_req_cycle - release_cycle;
  tb_note($sformatf("first request taken %0d cycles after reset release", latency));
  wait fork;
  wait_quiet();
  u_core.adopt_memory(abandoned_base, abandoned_bytes);
  finish_with_dump();

  // Transactions abandoned by the unit reset report no bus error
  if (u_core.bus_errors.size() != reports || buserr_valid)
    tb_error("a bus-error report after the unit reset");
endtask

// Reset in the middle of a copy, then a request in the first cycle after reset
task automatic test_reset_traffic(bit unit, bit bus);
  set_performance_knobs();
  u_core.add_zero_prologue();
  fill_random(BUF_A, 16384);
  fill_random(BUF_B, 16384);
  for (int unsigned done = 0; done < 16384; done += 512) begin
    add_vsetvli(32, 8, 128);
    u_core.add(item_vec(enc_vle(32, 8, XA), BUF_A + done));
    u_core.add(item_vec(enc_vse(32, 8, XB), BUF_B + done));
  end
  add_fence();
  fork
    run_part();
  join_none
  // The copy ends about 780 cycles after power-on, so the reset must come well before
  wait_cycles($urandom_range(300, 550));

  // DR-15: the unit reset alone comes with reads outstanding and a write burst half sent
  if (unit && !bus) begin
    int unsigned count = 0;
    w_ready_pct = 30;
    while (!(u_mem.any_read_outstanding() && u_mem.writes_addr.size() != 0 &&
             u_mem.writes_addr[0].beats_seen != 0 &&
             u_mem.writes_addr[0].beats_seen < u_mem.writes_addr[0].beats) && count < 20000) begin
      @(posedge clk);
      count++;
    end
    if (count >= 20000) tb_error("no write burst half sent with reads outstanding");
    tb_note($sformatf("unit reset with beat %0d of %0d of the burst at %h sent",
                      u_mem.writes_addr[0].beats_seen, u_mem.writes_addr[0].beats,
                      u_mem.writes_addr[0].addr));
  end
  if (!u_core.running) tb_error("copy finished before the reset");
  fork
    pulse_resets(unit, bus, $urandom_range(2, 8));
  join_none
  wait (!rst_n);
  wait (!u_core.running);
  w_ready_pct = 100;
  restart_after_unit_reset(BUF_B, 16384, unit && !bus);
endtask

// Bus reset alone while idle, then a load in the first cycle after it
task automatic test_reset_bus();
  u_core.add_zero_prologue();
  fill_random(BUF_A, 1024);
  add_fence();
  run_part();
  wait_quiet();
  fork
    pulse_resets(0, 1, 4);
  join_none
  wait (!axi_rst_n);
  add_vsetvli(64, 8, 64);
  u_core.add(item_vec(enc_vle(64, 8, XA), BUF_A));
  u_core.add(item_vec(enc_vse(64, 8, XB), BUF_B));
  wait (axi_rst_n);
  finish_with_dump();

  // A bus reset of an idle unit reports no bus error
  if (u_core.bus_errors.size() != 0 || buserr_valid) tb_error("a bus-error report after an idle bus reset");
endtask

// DR-10: a whole-register load in the first cycle after reset, while vtype has vill
task automatic test_dr10();
  longint unsigned release_cycle;
  u_core.add_zero_prologue();
  add_vsetvli(32, 1, 4);
  fill_random(BUF_A, 1024);
  run_part();
  wait_quiet();
  fork
    pulse_resets(1, 0, 3);
  join_none
  wait (!rst_n);
  @(posedge clk);
  u_core.unit_reset_state();
  u_core.add(item_vec(enc_vlre(8, 32, 8, XA), BUF_A));
  u_core.add(item_vec(enc_vlre(1, 64, 1, XA), BUF_A + 512));
  u_core.add(item_vec(enc_vlre(2, 16, 2, XA), BUF_A + 64));
  u_core.add(item_vec(enc_vlre(4, 8, 4, XA), BUF_A + 128));
  u_core.add(item_vec(enc_vlre(8, 8, 16, XA), u_core.ZERO_BASE));
  u_core.add(item_vec(enc_vlre(8, 8, 24, XA), u_core.ZERO_BASE));
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), u_core.ZERO_BASE));
  u_core.add(item_vec(enc_vlre(1, 8, 3, XA), u_core.ZERO_BASE));
  u_core.add(item_vec(enc_vlre(2, 8, 6, XA), u_core.ZERO_BASE));
  fork
    run_part();
  join_none
  wait (rst_n);
  release_cycle = cycle;
  wait (u_core.first_req_cycle != 0 || !u_core.running);
  tb_note(
      $sformatf(
      "first request taken %0d cycles after reset release", u_core.first_req_cycle - release_cycle
      ));
  wait fork;
  finish_with_dump();
endtask

// Random loads, stores and FP arithmetic with random vtype, masks and backpressure
task automatic test_random_mix(int unsigned count);
  int sew = 32;
  int lmul = 1;
  int unsigned vlmax = 16;
  u_core.add_zero_prologue();
  fill_random(BUF_A, 16384);
  fill_fp32(BUF_B, 4096, 100, 150);
  fill_random(BUF_C, 16384);
  u_core.add(item_vec(enc_vlre(8, 8, 8, XA), BUF_B));
  u_core.add(item_vec(enc_vlre(8, 8, 16, XA), BUF_B + 512));
  u_core.add(item_vec(enc_vlre(8, 8, 24, XA), BUF_B + 1024));
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), BUF_A));
  for (int i = 0; i < count; i++) begin
    int choice = $urandom_range(0, 99);
    int group = lmul;
    int vd = group * $urandom_range(1, 32 / group - 1);
    int vs1 = group * $urandom_range(0, 32 / group - 1);
    int vs2 = group * $urandom_range(0, 32 / group - 1);
    bit vm = $urandom_range(0, 3) != 0;
    logic [8:0] vstart = $urandom_range(0, 9) == 0 ? 9'($urandom_range(0, vlmax)) : 9'd0;
    if (choice < 10) begin
      int sews [3] = '{16, 32, 64};
      int lmuls[4] = '{1, 2, 4, 8};
      sew   = sews[$urandom_range(0, 2)];
      lmul  = lmuls[$urandom_range(0, 3)];
      vlmax = 512 / sew * lmul;
      add_vsetvli(sew, lmul, $urandom_range(0, vlmax + 4), $urandom_range(0, 1), $urandom_range(0, 1
                  ));
    end else if (choice < 30) begin
      u_core.add(item_vec(
                 enc_vle(sew, vd, XA, vm), BUF_B + (sew / 8) * $urandom_range(0, 1024), 0, vstart));
    end else if (choice < 45) begin
      u_core.add(item_vec(
                 enc_vse(sew, vs2, XB, vm), BUF_C + (sew / 8) * $urandom_range(0, 1024), 0, vstart
                 ));
    end else if (choice < 50) begin
      u_core.add(item_vec(enc_vle(sew, 0, XA), BUF_A + 64 * $urandom_range(0, 200)));
    end else if (choice < 52) begin
      add_fence();
    end else begin
      logic [5:0] ops[6] = '{F6_VFADD, F6_VFMUL, F6_VFMACC, F6_VFNMACC, F6_VFMSAC, 6'b000010};
      u_core.add(item_vec(
                 enc_opfvv(
                     ops[$urandom_range(0, 5)], vd, vs2, vs1, vm
                 ),
                 0,
                 0,
                 vstart,
                 3'($urandom_range(
                     0, 4))
                 ));
    end
  end
  finish_with_dump();
endtask

`include "bv_tb_tests_cover.svh"
`include "bv_tb_tests_busreset.svh"
`include "bv_tb_tests_dot.svh"
`include "bv_tb_tests_trim.svh"
`include "bv_tb_tests_perm.svh"
`include "bv_tb_tests_mem.svh"
`include "bv_tb_tests_legal.svh"
`include "bv_tb_tests_chain.svh"
`include "bv_tb_tests_stress.svh"
`include "bv_tb_tests_corner.svh"
`include "bv_tb_tests_cov.svh"
`include "bv_tb_tests_rules.svh"
`include "bv_tb_tests_edge.svh"
`include "bv_tb_tests_gate.svh"
`include "bv_tb_tests_axi.svh"
`include "bv_tb_tests_illegal.svh"
`include "bv_tb_tests_kept.svh"
`include "bv_tb_tests_arid0.svh"
`include "bv_tb_tests_reset.svh"

task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "illegal_vill": test_illegal();
    "vsetvl_edges", "load_fmacc_store", "copy", "copy_stream", "whole_reg", "mask_ops",
        "fp_mix", "fmacc_chain", "scalar_order", "scalar_results":
    test_iss(stim_path, 0);
    "fault_copy", "fault_load_fmacc_store": test_iss(stim_path, 3);
    // Its seeds are chosen so that the injected fault trims a fault-only-first load
    "fault_mem_chain": begin
      test_iss(stim_path, 3);
      if (u_core.trims == 0) tb_error("no fault-only-first load of the chain was trimmed");
    end
    "fault_random": test_fault_random();
    "perf_vfmacc": test_perf_vfmacc();
    "perf_copy": test_perf_copy(0);
    "perf_copy_unaligned": test_perf_copy(4);
    "dr1": test_dr1();
    "dr2": test_dr2();
    "dr6": test_dr6();
    "dr7": test_dr7();
    "dr8": test_dr8();
    "dr10": test_dr10();
    "vl0_vstart": test_vl0_vstart();
    "slverr": test_slverr();
    "fence_stores": test_fence_stores();
    "reset_unit": test_reset_traffic(1, 0);
    "reset_both": test_reset_traffic(1, 1);
    "reset_bus": test_reset_bus();
    "reset_bus_busy": test_reset_bus_busy();
    "reset_bus_ar_waiting": test_reset_bus_busy(1'b1);
    "reset_bus_drain": test_reset_bus_drain();
    "reset_bus_write": test_reset_bus_write();
    "reset_bus_fence": test_reset_bus_fence();
    "reset_bus_store_held": test_reset_bus_store_held();
    "reset_bus_ff": test_reset_bus_answer(1'b0);
    "reset_bus_trap": test_reset_bus_answer(1'b1);
    "reset_bus_kept_beat": test_reset_bus_kept_beat();
    "reset_bus_first_cycle": test_reset_bus_first_cycle();
    "reset_overlap_bus_first": test_reset_overlap(1'b0);
    "reset_overlap_unit_first": test_reset_overlap(1'b1);
    "bus_error_overflow": test_bus_error_overflow();
    "random_mix": test_random_mix(300);
    "vertex_loop": test_vertex_loop();
    "dot4_cancel": test_dot4_cancel();
    "dot4_frm": test_dot4_frm(4);
    "dot4_vstart": test_dot4_vstart(6);
    "dot_random": test_dot_random(300);
    "trim_illegal": test_trim_illegal();
    "perm_tree": test_perm_tree();
    "perm_edges": test_perm_edges();
    "perm_random": test_perm_random(400);
    "perm_fred_e16": test_fred_directed(16);
    "perm_fred_e32": test_fred_directed(32);
    "perm_fred_e64": test_fred_directed(64);
    "perm_fred_hand": test_fred_hand();
    "perm_vlmax": test_perm_vlmax();
    "perm_vl0_all": test_perm_vl0_all();
    "perf_perm_ired": test_perf_perm_ired();
    "perf_perm_fred": test_perf_perm_fred();
    "perf_perm_fredosum": test_perf_perm_fredosum();
    "perf_perm_slide": test_perf_perm_move("slide");
    "perf_perm_gather": test_perf_perm_move("gather");
    "perf_perm_compress": test_perf_perm_move("compress");
    "fault_forms": test_fault_forms(28);
    "ff_trim": test_ff_trim();
    "seg_fault_page": test_seg_fault_page();
    "r3_strided_store": test_r3();
    "r5_vloxei_order": test_r5();
    "perf_vlse32": test_perf_elements(0);
    "perf_vluxei32": test_perf_elements(1);
    "dr6_forms": test_dr6_forms();
    "gatherei16_overlap": test_gatherei16_overlap();
    "src_eew_overlap": test_src_eew_overlap();
    "seg_unit": test_seg_unit();
    "seg_unit_fault": test_seg_unit_fault(24);
    "perf_vlseg": test_perf_segments();
    "perf_vloxei32": test_perf_elements(1, 1);
    "r5_vloxei_pairs": test_r5_pairs(12);
    "kept_beat_fence": test_kept_beat_fence();
    "seg_stream": test_seg_stream(60);
    "ff_trim_reduce": test_ff_trim_reduce();
    "stress_shared_read": test_stress_shared_read(12);
    "stress_war": test_stress_war(24);
    "stress_gather": test_stress_gather(3);
    "stress_xlt_fault": test_stress_xlt_fault(12);
    "stress_crowd": test_stress_crowd(60);
    "corner_random", "corner_random_trap": test_corner_random(400);
    "corner_inactive_fault": test_corner_inactive_fault();
    "corner_ff_vstart": test_corner_ff_vstart();
    "corner_vstart_legal": test_corner_vstart_legal();
    "corner_flags_trap": test_corner_flags_trap(4);
    "corner_ack_late": test_corner_ack_late();
    "corner_trap_fence": test_corner_trap_fence();
    "corner_trap_reset": test_corner_trap_reset();
    "corner_reset_fence": test_corner_reset_fence();
    "corner_fp_trap": test_corner_fp_trap(60);
    "cov_illegal_forms": test_cov_illegal_forms();
    "cov_misaligned": test_cov_misaligned();
    "cov_pageq_hit": test_cov_pageq_hit();
    "cov_read_error_beats": test_cov_read_error_beats();
    "corner_widen_subnormal": test_corner_widen_subnormal();
    "dr13": test_dr13(8);
    "dr14": test_dr14(6);
    "trap_bus_reset": test_trap_bus_reset(4);
    "trap_unit_reset": test_trap_unit_reset();
    "reset_unit_xlt_owed": test_reset_unit_xlt_owed();
    "scalar_move_vstart": test_scalar_move_vstart();
    "gatherei16_dest": test_gatherei16_dest();
    "edge_random_fault": test_edge_random("fault", 400);
    "edge_random_slow": test_edge_random("slow", 400);
    "edge_random_fast": test_edge_random("fast", 400);
    "edge_random_far": test_edge_random("far", 400);
    "edge_random_special": test_edge_random("special", 400);
    "edge_random_chain": test_edge_random("chain", 400);
    "fault_forms_long": test_fault_forms_long(24);
    "edge_ff_every": test_edge_ff_every();
    "overlap_legal": test_overlap_legal(300);
    "edge_reset_random": test_edge_reset_random(0);
    "edge_reset_random_both": test_edge_reset_random(1);
    "gate_all": test_gate_all();
    "axi_b_bunch": test_axi_b_bunch(60);
    "axi_r_bunch": test_axi_r_bunch(30);
    "reset_bus_edges": test_reset_bus_edges();
    "reset_bus_held_report": test_reset_bus_held_report();
    "page_edge_overlap": test_page_edge_overlap(24);
    "seg_store_vstart": test_seg_store_vstart();
    "reset_bus_twice": test_reset_bus_twice();
    "reset_bus_bunch": test_reset_bus_bunch();
    "illegal_result": test_illegal_result();
    "reset_bus_kept_drop": test_reset_bus_kept_drop(6);
    "arid0_strided": test_arid0_strided(4);
    "arid0_pair": test_arid0_pair(24);
    "reset_unit_ar_sweep": test_reset_unit_sweep(SWEEP_AR);
    "reset_unit_aw_sweep": test_reset_unit_sweep(SWEEP_AW);
    "reset_unit_w_sweep": test_reset_unit_sweep(SWEEP_W);
    "reset_first_access_unit": test_reset_first_access(1, 0);
    "reset_first_access_bus": test_reset_first_access(0, 1);
    "reset_first_access_both": test_reset_first_access(1, 1);
    "reset_bus_last_edge": test_reset_bus_last_edge();
    "reset_xlt_random": test_reset_xlt_random(12);
    default: begin
      // Any other name runs the ISS program of that name, if there is one
      // and fault_<name> runs it with faults injected on three random pages
      int fd = stim_path == "" ? 0 : $fopen(stim_path, "r");
      bit faults = name.substr(0, 5) == "fault_";
      // slow_<name> runs the program with backpressure on every port
      if (faults) name = name.substr(6, name.len() - 1);
      if (name.substr(0, 4) == "slow_") begin
        set_slow_knobs();
        name = name.substr(5, name.len() - 1);
      end
      if (fd == 0) begin
        tb_error($sformatf("unknown test %s", name));
      end else begin
        $fclose(fd);
        // The stress programs get vftrv4 and vfdot4 in their dot slots
        if (name.substr(0, 10) == "rand_stress") test_stress_iss(stim_path, faults ? 3 : 0);
        else test_iss(stim_path, faults ? 3 : 0);
      end
    end
  endcase
endtask
