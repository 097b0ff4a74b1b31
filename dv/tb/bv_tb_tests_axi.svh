// Top-level tests of AXI response timing, bus resets, page edges and segment restarts

// No read and write of the same bytes are outstanding together at the ports. A read of
// bytes that an outstanding write covers belongs either to a younger load, which must
// wait for the write response, or to an older one, whose data a younger store must wait
// for; the same holds for a write issued while a read of its bytes is outstanding. The
// tests that turn the check on access memory in whole aligned beats, so that a shared
// beat means shared bytes.
typedef struct {
  longint unsigned first;
  longint unsigned last;
} byte_range_t;

bit overlap_watch;
byte_range_t open_reads[32][$];
byte_range_t open_writes[$];
int unsigned reads_open_max;
int unsigned writes_open_max;
int unsigned r_refused_cycles;
int unsigned b_refused_cycles;
int unsigned b_back_to_back;
longint unsigned last_b_cycle;

initial begin
  overlap_watch = 0;
  reads_open_max = 0;
  writes_open_max = 0;
  r_refused_cycles = 0;
  b_refused_cycles = 0;
  b_back_to_back = 0;
  last_b_cycle = 0;
end

function automatic byte_range_t burst_range(longint unsigned addr, int unsigned len);
  longint unsigned first = addr & ~64'h1f;
  return '{first, first + 32 * (len + 1) - 1};
endfunction

function automatic bit ranges_meet(byte_range_t a, byte_range_t b);
  return a.first <= b.last && b.first <= a.last;
endfunction

function automatic int unsigned reads_open_now();
  int unsigned count = 0;
  foreach (open_reads[id]) count += open_reads[id].size();
  return count;
endfunction

always @(posedge clk) begin
  if (!axi_rst_n) begin
    foreach (open_reads[id]) open_reads[id].delete();
    open_writes.delete();
  end else begin
    int unsigned reads_open;
    byte_range_t range;

    // Responses first, so that an issue in the cycle of the response is not flagged
    if (axi_rvalid && axi_rready && axi_rlast && open_reads[axi_rid].size() != 0)
      void'(open_reads[axi_rid].pop_front());
    if (axi_bvalid && axi_bready && open_writes.size() != 0) begin
      void'(open_writes.pop_front());
      if (last_b_cycle + 1 == cycle) b_back_to_back++;
      last_b_cycle = cycle;
    end
    if (axi_rvalid && !axi_rready) r_refused_cycles++;
    if (axi_bvalid && !axi_bready) b_refused_cycles++;

    if (axi_arvalid && axi_arready) begin
      range = burst_range(axi_araddr, axi_arlen);
      if (overlap_watch)
        foreach (open_writes[i])
        if (ranges_meet(range, open_writes[i]))
          tb_error($sformatf(
                   "read of %h to %h issued while the write of %h to %h waits for its response",
                   range.first,
                   range.last,
                   open_writes[i].first,
                   open_writes[i].last
                   ));
      open_reads[axi_arid].push_back(range);
    end
    if (axi_awvalid && axi_awready) begin
      range = burst_range(axi_awaddr, axi_awlen);
      if (overlap_watch)
        foreach (open_reads[id])
        foreach (open_reads[id][k])
        if (ranges_meet(range, open_reads[id][k]))
          tb_error($sformatf(
                   "write of %h to %h issued while the read of %h to %h waits for its data",
                   range.first,
                   range.last,
                   open_reads[id][k].first,
                   open_reads[id][k].last
                   ));
      open_writes.push_back(range);
    end
    reads_open = reads_open_now();
    if (reads_open > 32) tb_error($sformatf("%0d reads outstanding, at most 32", reads_open));
    if (reads_open > reads_open_max) reads_open_max = reads_open;
    if (open_writes.size() > writes_open_max) writes_open_max = open_writes.size();
  end
end

// Hold one response channel until the unit has reached its limit of outstanding
// transactions on it (or for at most WAIT_MAX cycles), then let everything owed come back
// at once, and again until the program ends. FULL counts the holds that reached the limit.
task automatic bunch_responses(bit writes, int unsigned limit, int unsigned wait_max,
                               output int unsigned full);
  full = 0;
  wait (u_core.running);
  while (u_core.running) begin
    int unsigned waited = 0;
    int unsigned wait_limit = $urandom_range(wait_max / 4, wait_max);
    if (writes) u_mem.hold_b = 1;
    else u_mem.hold_r = 1;
    while (u_core.running && waited < wait_limit &&
           (writes ? open_writes.size() : reads_open_now()) < limit) begin
      @(posedge clk);
      waited++;
    end
    if ((writes ? open_writes.size() : reads_open_now()) >= limit) full++;
    wait_cycles($urandom_range(0, 30));
    u_mem.hold_b = 0;
    u_mem.hold_r = 0;
    wait_cycles($urandom_range(1, 60));
  end
  u_mem.hold_b = 0;
  u_mem.hold_r = 0;
endtask

// Write responses held back until 16 writes wait, then returned back to back, while
// loads read the bytes of the stores just before them and stores write the bytes of the
// loads before them
task automatic test_axi_b_bunch(int unsigned rounds);
  int unsigned full;
  u_core.add_zero_prologue();
  fill_random(BUF_A, 4096);
  fill_random(BUF_B, 32768);
  u_core.add(item_vec(enc_vlre(8, 32, 8, XA), BUF_A));
  u_core.add(item_vec(enc_vlre(8, 32, 16, XA), BUF_A + 512));
  add_fence();
  run_part();

  aw_ready_pct = 100;
  w_ready_pct = 100;
  b_stall_pct = 0;
  b_lat_min = 0;
  b_lat_max = 3;
  overlap_watch = 1;
  add_vsetvli(32, 8, 128);
  for (int round = 0; round < rounds; round++) begin
    longint unsigned target = BUF_B + 512 * $urandom_range(0, 63);
    longint unsigned other = BUF_B + 32 * $urandom_range(0, 1008);
    case ($urandom_range(0, 4))
      0: begin
        u_core.add(item_vec(enc_vse(32, 8, XB), target));
        u_core.add(item_vec(enc_vle(32, 24, XA), target + 32 * $urandom_range(0, 15)));
      end
      1: begin
        u_core.add(item_vec(enc_vsr(8, 16, XB), target));
        u_core.add(item_vec(enc_vlre(8, 32, 24, XA), target));
        u_core.add(item_vec(enc_vse(32, 24, XB), other));
      end
      2: begin
        // Four short stores, then one load over all of them
        add_vsetvli(32, 2, 32);
        for (int i = 0; i < 4; i++)
        u_core.add(item_vec(enc_vse(32, 8 + 2 * i, XB), target + 128 * i));
        add_vsetvli(32, 8, 128);
        u_core.add(item_vec(enc_vle(32, 24, XA), target));
      end
      3: begin
        // A load, then a store over its bytes
        u_core.add(item_vec(enc_vle(32, 24, XA), other));
        u_core.add(item_vec(enc_vse(32, 8, XB), other));
      end
      default: begin
        // New data for the next stores
        u_core.add(item_vec(enc_opv(6'b000000, 3'b011, 8, 8, $urandom_range(1, 15))));
        u_core.add(item_vec(enc_vse(32, 8, XB), target));
      end
    endcase
  end
  add_fence();
  fork
    run_part();
    bunch_responses(1, 16, 400, full);
  join
  overlap_watch = 0;
  tb_note($sformatf(
          "write limit reached %0d times, %0d back-to-back write responses, %0d cycles of bready low",
          full,
          b_back_to_back,
          b_refused_cycles
          ));
  if (writes_open_max > 16) tb_error($sformatf("%0d writes outstanding", writes_open_max));
  if (full == 0) tb_error("16 writes never waited for their responses together");
  if (b_back_to_back < 16) tb_error("fewer than 16 back-to-back write responses");
  finish_with_dump();
endtask

// Read data held back until 32 reads wait, then returned without a stall, mixed between
// the IDs, while older instructions keep the loads from writing their destinations
task automatic test_axi_r_bunch(int unsigned rounds);
  int unsigned full;
  u_core.add_zero_prologue();
  fill_random(BUF_A, 65536);
  fill_fp32(BUF_B, 1024, 100, 140);
  u_core.add(item_vec(enc_vlre(8, 32, 16, XA), BUF_B));
  u_core.add(item_vec(enc_vlre(8, 32, 24, XA), BUF_B + 2048));
  add_fence();
  run_part();

  ar_ready_pct = 100;
  r_stall_pct = 0;
  axi_lat_min = 2;
  axi_lat_max = 20;
  overlap_watch = 1;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned source = BUF_A + 32 * $urandom_range(0, 1500);
    int vd = 8 * $urandom_range(0, 1) + 8;
    case ($urandom_range(0, 3))
      0: begin
        // Strided: one read per element on IDs 1 to 31
        add_vsetvli(32, 8, $urandom_range(16, 128));
        u_core.add(item_vec(enc_vlse(32, vd, XA, XB), source, 32 * $urandom_range(1, 5)));
      end
      1: begin
        // Unit-stride: reads of four beats on ID 0
        add_vsetvli(32, 8, 128);
        u_core.add(item_vec(enc_vle(32, vd, XA), source));
      end
      2: begin
        // A slow reader of the destination ahead of the load
        add_vsetvli(64, 8, 64);
        u_core.add(item_vec(enc_opfvv(6'b100000, 24, vd, 16)));
        u_core.add(item_vec(enc_vle(64, vd, XA), source));
      end
      default: begin
        // Unordered indexed: offsets of 128 bytes from vid.v in v0 to v7
        add_vsetvli(32, 8, 128);
        u_core.add(item_vec(enc_opv(6'b010100, 3'b010, 0, 0, 17)));
        u_core.add(item_vec(enc_opv(6'b100101, 3'b011, 0, 0, 7)));
        u_core.add(item_vec(enc_vmem(0, 1, 1, 1, 0, 32, vd, XA), BUF_A + 32 * $urandom_range(0, 200)));
      end
    endcase
    u_core.add(item_vec(enc_vsr(8, vd, XB), BUF_C + 512 * (round % 32)));
  end
  add_fence();
  fork
    run_part();
    bunch_responses(0, 32, 400, full);
  join
  overlap_watch = 0;
  tb_note($sformatf("read limit reached %0d times, %0d reads outstanding at most, %0d cycles of rready low",
                    full, reads_open_max, r_refused_cycles));
  if (full == 0) tb_error("32 reads never waited for their data together");
  finish_with_dump();
endtask

// Fall of axi_rst_n 0.3 ns after a clock edge, held for CYCLES edges
task automatic bus_reset_after_edge(int unsigned cycles);
  #0.3;
  axi_rst_n = 1'b0;
  #0.05;
  note_bus_reset();
  fork
    begin
      wait_cycles(cycles);
      #0.6;
      axi_rst_n = 1'b1;
    end
  join_none
endtask

// Edges of the last read beat and the write response, seen with the values before the edge
longint unsigned r_last_edge;
longint unsigned b_edge;

always @(posedge clk) begin
  if (axi_rst_n && axi_rvalid && axi_rready && axi_rlast) r_last_edge = cycle;
  if (axi_rst_n && axi_bvalid && axi_bready) b_edge = cycle;
end

// The bus resets around the transfer of the last beat of a read or of a write response:
// one cycle before it (the transaction is lost) and 0 to 3 cycles after it (nothing is
// lost, the read's bytes are written and the write stands). The beat and the response
// pass a register in the trackers, which resets from a two-stage copy of axi_rst_n.
task automatic test_reset_bus_edges();
  int unsigned phase = 0;
  bus_reset_prologue();
  for (int write = 0; write < 2; write++) begin
    for (int delay = -1; delay <= 3; delay++) begin
      longint unsigned address = (write ? BUF_B : BUF_A) + 1024 * phase;
      // A load whose read is lost leaves its register unlike the model, so no register
      // is used twice
      int reg_index = (write ? 18 : 8) + 2 * (delay + 1);
      string name = $sformatf("%s, bus reset %0d cycles after the %s", write ? "store" : "load",
                              delay, write ? "write response" : "last read beat");
      axi_lat_min = 4;
      axi_lat_max = 12;
      r_stall_pct = 0;
      b_lat_min = 2;
      b_lat_max = 6;
      b_stall_pct = 0;
      start_phase();
      add_vsetvli(32, 2, 32);
      if (write) begin
        u_core.add(item_vec(enc_vse(32, reg_index, XB), address));
        track_store(address, 128);
      end else begin
        u_core.add(item_vec(enc_vle(32, reg_index, XA), address));
        track_load(address, 128, reg_index);
      end
      r_last_edge = 0;
      b_edge = 0;
      fork
        run_part();
      join_none
      if (delay < 0) begin
        int unsigned count = 0;
        forever begin
          @(posedge clk);
          #0.2;
          count++;
          if (write ? axi_bvalid && axi_bready : axi_rvalid && axi_rready && axi_rlast) break;
          if (count > 5000) break;
        end
        if (count > 5000) tb_error($sformatf("%s: the response never came", name));
        bus_reset_after_edge(4);
      end else begin
        wait ((write ? b_edge : r_last_edge) != 0);
        wait_cycles(delay);
        bus_reset_after_edge(4);
      end
      wait fork;
      wait (axi_rst_n);
      tb_note($sformatf("%s: %0d transactions lost", name, u_mem.lost.size() - phase_lost));
      if ((u_mem.lost.size() != phase_lost) != (delay < 0))
        tb_error($sformatf("%s: %0d transactions outstanding at the reset", name,
                           u_mem.lost.size() - phase_lost));

      // A store that stands is read back after the reset
      if (write && delay >= 0) u_core.add(item_vec(enc_vle(32, 30, XA), address));
      finish_bus_reset_phase();
      phase++;
    end
  end
endtask

// Fence answers, completions and bv_idle while the bus alone is in reset
longint unsigned fence_answer_cycle;
int unsigned cmpl_in_bus_reset;
bit idle_in_bus_reset;

initial begin
  fence_answer_cycle = 0;
  cmpl_in_bus_reset = 0;
  idle_in_bus_reset = 0;
end

always @(posedge clk) begin
  if (fence_valid && fence_ready) fence_answer_cycle = cycle;
  if (rst_n && !axi_rst_n && cmpl_valid) cmpl_in_bus_reset++;
  if (rst_n && !axi_rst_n && bv_idle) idle_in_bus_reset = 1;
end

// A bus reset meets a held bus-error report and work whose requests have all reached the
// ports: a load whose data the memory holds back, a store waiting for its write responses,
// a younger add and a fence. The instructions complete and the fence is answered while
// axi_rst_n is still low, and the unit goes idle. The reset sets the overflow flag of the
// held report and raises no report of its own.
task automatic test_reset_bus_held_report();
  int unsigned first;
  int unsigned pending;
  int unsigned waited = 0;
  longint unsigned fall_cycle;
  int unsigned taken;
  port_error_t wanted;
  bus_reset_prologue();
  set_slow_bus();
  u_core.buserr_hold = 1;

  // The held report: a read answered SLVERR
  first = port_errors.size();
  add_vsetvli(32, 1, 16);
  expect_kept(4, '1);
  read_error_beat[va_to_pa(BUF_C+8192)] = BV_AXI_RESP_SLVERR;
  u_core.add(item_vec(enc_vle(32, 4, XA), BUF_C + 8192));
  add_fence();
  run_part();
  wait_cycles(20);
  if (!buserr_valid || port_errors.size() != first + 1) begin
    tb_error("no bus-error report held after the failing read");
    return;
  end
  wanted = port_errors[first];

  start_phase();
  u_mem.hold_r = 1;
  u_mem.hold_b = 1;
  add_vsetvli(32, 8, 128);
  u_core.add(item_vec(enc_vle(32, 16, XA), BUF_A));
  track_load(BUF_A, 512, 16);
  u_core.add(item_vec(enc_vse(32, 8, XB), BUF_B));
  track_store(BUF_B, 512);
  u_core.add(item_vec(enc_opv(6'b000000, 3'b011, 24, 8, 1)));
  add_fence();
  queued_writes_possible = 0;
  fork
    run_part();
  join_none
  while (!(fence_valid && port_reads.size() >= phase_reads + 4 && u_mem.bresp_queue.size() >= 2 &&
           u_mem.writes_addr.size() == 0) && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 20000) tb_error("the load's reads and the store's writes never all reached the ports");
  wait_cycles($urandom_range(2, 10));
  pending = u_core.issue_count - u_core.cmpl_count;
  tb_note($sformatf("bus reset with %0d micro-ops not complete", pending));
  if (pending == 0) tb_error("every micro-op completed before the bus reset");
  cmpl_in_bus_reset = 0;
  idle_in_bus_reset = 0;
  fall_cycle = cycle;
  bus_reset_after_edge(300);
  u_mem.hold_r = 0;
  u_mem.hold_b = 0;
  wait (axi_rst_n);
  tb_note($sformatf("during the bus reset: %0d completions, fence answered %0d cycles after the fall",
                    cmpl_in_bus_reset, fence_answer_cycle - fall_cycle));
  if (cmpl_in_bus_reset != pending)
    tb_error($sformatf("%0d completions during the bus reset, %0d micro-ops were not complete",
                       cmpl_in_bus_reset, pending));
  if (fence_answer_cycle <= fall_cycle || fence_answer_cycle > cycle)
    tb_error("the fence was not answered during the bus reset");
  if (!idle_in_bus_reset) tb_error("bv_idle did not rise during the bus reset");
  wait fork;

  // One report: the held one, with the overflow flag that the reset set
  wait_cycles(20);
  if (!buserr_valid) begin
    tb_error("the held bus-error report is gone after the bus reset");
  end else if (buserr_write != wanted.write || buserr_resp != wanted.resp ||
               buserr_addr != 56'(wanted.addr) || !buserr_overflow) begin
    tb_error($sformatf(
             "report after the bus reset: write %0d resp %0d addr %h overflow %0d, expected %0d %0d %h 1",
             buserr_write, buserr_resp, buserr_addr, buserr_overflow, wanted.write, wanted.resp,
             wanted.addr));
  end
  taken = u_core.bus_errors.size();
  u_core.buserr_hold = 0;
  wait_cycles(200);
  if (u_core.bus_errors.size() != taken + 1 || buserr_valid)
    tb_error($sformatf("%0d reports taken after the bus reset, one expected",
                       u_core.bus_errors.size() - taken + int'(buserr_valid)));
  u_core.add_dump_epilogue();
  run_part();
  wait_quiet();
  check_store_outcomes();
  final_check(0);
  check_load_outcomes();
  check_kept_regs();
endtask

// Stores across a page edge, with a store fault on either page, each followed by a load,
// fault-only-first load, strided or whole-register load that overlaps the stored bytes
// across the same edge, sometimes with a load fault of its own. Write responses are late,
// so the loads meet unacknowledged stores.
task automatic test_page_edge_overlap(int unsigned rounds);
  int unsigned store_faults = 0;
  scramble_pages = 1;
  b_lat_min = 20;
  b_lat_max = 90;
  u_core.add_zero_prologue();
  fill_random(BUF_A, 2048);
  for (int r = 0; r < 32; r += 8) u_core.add(item_vec(enc_vlre(8, 8, r, XA), BUF_A + 64 * r));
  for (int round = 0; round < rounds; round++) begin
    longint unsigned page = FAR_BASE + 64'h4000 * round;
    int eew_log = $urandom_range(0, 3);
    int eew = 8 << eew_log;
    int bytes = 1 << eew_log;
    int lmul_log = $urandom_range(0, 3);
    int lmul = 1 << lmul_log;
    int vlmax = (64 >> eew_log) * lmul;
    int vl = $urandom_range(vlmax / 2 > 2 ? vlmax / 2 : 2, vlmax);
    int edge_element = $urandom_range(1, vl - 1);
    longint unsigned base = page + 4096 - bytes * edge_element;
    int vs3 = lmul * $urandom_range(0, 32 / lmul - 1);
    int vd = lmul * $urandom_range(1, 32 / lmul - 1);
    int shift = $urandom_range(0, vl) - edge_element;
    longint unsigned load_base = base + bytes * shift;
    int choice = $urandom_range(0, 3);
    bit vm = $urandom_range(0, 1);
    fill_random(page + 4096 - 1024, 2048);
    add_vsetvli(eew, lmul, vl, $urandom_range(0, 1), $urandom_range(0, 1));
    case ($urandom_range(0, 5))
      0, 1, 2: begin
        fault_store[(page>>12)+1] = $urandom_range(1, 2);
        store_faults++;
      end
      3: begin
        fault_store[page>>12] = $urandom_range(1, 2);
        store_faults++;
      end
      default: ;
    endcase
    if ($urandom_range(0, 2) == 0) fault_load[(page>>12)+1] = $urandom_range(1, 2);
    u_core.add(item_vec(enc_vse(eew, vs3, XB), base));
    case (choice)
      0: u_core.add(item_vec(enc_vle(eew, vd, XA, vm), load_base));
      1: u_core.add(item_vec(enc_vleff(eew, vd, XA, vm), load_base));
      2:
      u_core.add(item_vec(enc_vlse(eew, vd, XA, XB, vm), base + bytes * (vl - 1),
                          -longint'(bytes)));
      default: u_core.add(item_vec(enc_vlre(1, 8, vd, XA), page + 4096 - 32 * $urandom_range(0, 2)));
    endcase
    // A store of what was loaded, behind the load
    u_core.add(item_vec(enc_vse(eew, vd, XB), page + 64'h2000 + 64 * $urandom_range(0, 8)));
    if (round % 4 == 3) add_fence();
  end
  finish_with_dump();
  tb_note($sformatf("%0d store faults injected, %0d faults and %0d trims taken", store_faults,
                    u_core.traps_fault, u_core.trims));
  if (u_core.traps_fault < store_faults)
    tb_error($sformatf("%0d faults taken, %0d store faults injected", u_core.traps_fault,
                       store_faults));
endtask

// Segment stores started at every vstart from 0 to vl, in unit-stride, strided and
// ordered indexed form, masked and unmasked; then strided and indexed segment stores and a
// strided segment load with one segment per page and a fault on every page, so that the
// instruction traps and is restarted at every segment
task automatic test_seg_store_vstart();
  int unsigned expected_traps = 0;
  scramble_pages = 1;
  u_core.add_zero_prologue();
  fill_random(BUF_A, 4096);
  u_core.add(item_vec(enc_vlre(8, 8, 8, XA), BUF_A));
  u_core.add(item_vec(enc_vlre(8, 8, 16, XA), BUF_A + 512));
  u_core.add(item_vec(enc_vlre(8, 8, 24, XA), BUF_A + 1024));
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), BUF_A + 1536));
  for (int pass = 0; pass < 3; pass++) begin
    int eew_log = $urandom_range(0, 3);
    int eew = 8 << eew_log;
    int bytes = 1 << eew_log;
    int lmul = $urandom_range(0, 1) ? 2 : 1;
    int nf = $urandom_range(2, 8 / lmul);
    int vlmax = (64 >> eew_log) * lmul;
    int vl = vlmax < 12 ? vlmax : $urandom_range(8, 12);
    int segment = nf * bytes;
    int vs3 = 8;
    longint unsigned area = BUF_C + 64'h1_0000 * pass;
    // Indices: the segments in a shuffled order, as 16-bit offsets in v4
    int order[$];
    logic [511:0] index_reg = '0;
    for (int i = 0; i < vl; i++) order.push_back(i);
    order.shuffle();
    for (int i = 0; i < vl; i++) index_reg[16*i+:16] = 16'(order[i] * segment);
    for (int b = 0; b < 64; b += 8) u_core.preload(BUF_D + 64 * pass + b, index_reg[8*b+:64]);
    u_core.add(item_vec(enc_vlre(1, 8, 4, XA), BUF_D + 64 * pass));
    fill_random(area, 64'h1_0000);
    add_vsetvli(eew, lmul, vl, $urandom_range(0, 1), $urandom_range(0, 1));
    for (int k = 0; k <= vl; k++) begin
      bit vm = $urandom_range(0, 2) != 0;
      longint unsigned at = area + 64'h800 * k;
      u_core.add(item_vec(enc_vmem(1, nf, 0, vm, 0, eew, vs3, XA), at, 0, 9'(k)));
      u_core.add(item_vec(enc_vmem(1, nf, 2, vm, XB, eew, vs3, XA), at + 64'h8000,
                          segment + bytes * $urandom_range(0, 2), 9'(k)));
      u_core.add(item_vec(enc_vmem(1, nf, 3, vm, 4, 16, vs3, XA), at + 64'h400, 0, 9'(k)));
    end
  end
  add_fence();
  run_part();

  // One segment per page, a fault on every page. The faults of each instruction are set
  // when the one before has finished, behind a fence that empties the micro-TLB.
  for (int pass = 0; pass < 3; pass++) begin
    int eew_log = $urandom_range(1, 3);
    int eew = 8 << eew_log;
    int bytes = 1 << eew_log;
    int nf = $urandom_range(2, 8);
    int vl = $urandom_range(4, 8);
    int split = $urandom_range(0, nf - 1);
    longint unsigned area = FAR_BASE + 64'h2_0000 * pass;
    // Segments start SPLIT fields before a page end, so those that straddle put the fault
    // on their second page
    longint unsigned base = area + 4096 - bytes * split;
    logic [511:0] index_reg = '0;
    for (int i = 0; i < vl; i++) index_reg[32*i+:32] = 32'(4096 * i);
    for (int b = 0; b < 64; b += 8) u_core.preload(BUF_D + 256 + 64 * pass + b, index_reg[8*b+:64]);
    u_core.add(item_vec(enc_vlre(1, 8, 4, XA), BUF_D + 256 + 64 * pass));
    fill_random(area, 4096 * (vl + 2));
    add_vsetvli(eew, 1, vl);
    u_core.add(item_fence_flush());
    run_part();
    for (int form = 0; form < 3; form++) begin
      for (int i = 0; i <= vl; i++) begin
        longint unsigned vpn = ((base + 4096 * i) >> 12);
        if (form == 2) fault_load[vpn] = $urandom_range(1, 2);
        else fault_store[vpn] = $urandom_range(1, 2);
      end
      case (form)
        0: u_core.add(item_vec(enc_vmem(1, nf, 2, 1, XB, eew, 8, XA), base, 4096));
        1: u_core.add(item_vec(enc_vmem(1, nf, 3, 1, 4, 32, 8, XA), base));
        default: u_core.add(item_vec(enc_vmem(0, nf, 2, 1, XB, eew, 16, XA), base, 4096));
      endcase
      // Every segment meets a faulting page, the first one or two
      expected_traps += vl + (split != 0 ? 1 : 0);
      u_core.add(item_fence_flush());
      run_part();
    end
  end
  finish_with_dump();
  tb_note($sformatf("%0d faults taken, %0d expected", u_core.traps_fault, expected_traps));
  if (u_core.traps_fault != expected_traps)
    tb_error($sformatf("%0d faults taken, %0d expected", u_core.traps_fault, expected_traps));
endtask

// Wait for a condition of the traffic, for at most LIMIT cycles
`define BV_AXI_WAIT_FOR(condition, limit, what) \
  begin \
    int unsigned waited = 0; \
    while (!(condition) && waited < (limit)) begin \
      @(posedge clk); \
      waited++; \
    end \
    if (!(condition)) tb_error($sformatf("%s: not reached in %0d cycles", what, limit)); \
  end

// Two bus resets close together in a load and store stream: the second falls 0 to 8
// cycles after the first is released, while the trackers and the unit still see the
// release through their synchronizers, or just after the first waiting requests went out.
// Each reset that took transactions from the ports must be reported, either by a report
// of its own or by the overflow flag of the one before when that is still held. A reset
// that only met requests inside the unit's queues may be reported or not.
task automatic test_reset_bus_twice();
  int unsigned first_hold = $urandom_range(2, 4);
  int unsigned gap = $urandom_range(0, 8);
  int unsigned second_hold = $urandom_range(2, 6);
  int unsigned busy;
  int unsigned reports;
  int unsigned overflows = 0;
  int unsigned count = 0;
  bus_reset_prologue();
  set_slow_bus();
  start_phase();
  add_vsetvli(32, 4, 64);
  for (int n = 0; n < 4; n++) begin
    u_core.add(item_vec(enc_vle(32, 8 + 4 * n, XA), BUF_A + 256 * n));
    track_load(BUF_A + 256 * n, 256, 8 + 4 * n);
    u_core.add(item_vec(enc_vse(32, 24 + 4 * (n % 2), XB), BUF_B + 256 * n));
    track_store(BUF_B + 256 * n, 256);
  end
  add_fence();
  fork
    run_part();
  join_none
  `BV_AXI_WAIT_FOR(u_mem.any_read_outstanding() && u_mem.writes_outstanding != 0, 20000,
                   "reads and writes outstanding")
  tb_note($sformatf("bus resets held %0d and %0d cycles, %0d cycles apart", first_hold,
                    second_hold, gap));
  bus_reset_after_edge(first_hold);
  wait (axi_rst_n);
  @(posedge clk);
  wait_cycles(gap);
  bus_reset_after_edge(second_hold);
  wait fork;
  u_core.add_dump_epilogue();
  run_part();
  wait_quiet();

  // Reports of the two resets
  while (buserr_valid && count < 200) begin
    @(posedge clk);
    count++;
  end
  busy = u_mem.busy_bus_resets - phase_busy_resets;
  reports = u_core.bus_errors.size() - phase_reports;
  for (int i = phase_reports; i < u_core.bus_errors.size(); i++) begin
    if (u_core.bus_errors[i].write || u_core.bus_errors[i].resp != 0 ||
        u_core.bus_errors[i].addr != 0)
      tb_error("a bus reset's report is not write 0, resp 0, addr 0");
    overflows += u_core.bus_errors[i].overflow;
  end
  tb_note($sformatf("%0d bus resets took transactions, %0d reports, %0d with overflow", busy,
                    reports, overflows));
  if (reports + overflows < busy || reports + overflows > 2 || (busy != 0 && reports == 0))
    tb_error($sformatf("%0d reports (%0d with overflow) for %0d bus resets that took transactions",
                       reports, overflows, busy));
  check_store_outcomes();
  final_check(0);
  check_load_outcomes();
endtask

// A bus reset in the middle of bunched responses: in a copy loop the memory holds write
// responses until 12 writes wait and then read data until 24 reads wait, returns them
// all back to back, and the bus resets 0 to 20 cycles later. The copy's outcome is
// checked as in reset_bus_busy.
task automatic test_reset_bus_bunch();
  int unsigned waited = 0;
  int unsigned reads_held;
  int unsigned writes_held;
  set_performance_knobs();
  u_core.add_zero_prologue();
  add_fence();
  run_part();

  fill_random(BUF_A, 16384);
  fill_random(BUF_B, 16384);
  start_phase();
  for (int unsigned done = 0; done < 16384; done += 512) begin
    add_vsetvli(32, 8, 128);
    u_core.add(item_vec(enc_vle(32, 8, XA), BUF_A + done));
    u_core.add(item_vec(enc_vse(32, 8, XB), BUF_B + done));
    track_store(BUF_B + done, 512);
  end
  add_fence();
  fork
    run_part();
  join_none
  `BV_AXI_WAIT_FOR(u_mem.any_read_outstanding() && u_mem.writes_outstanding != 0, 20000,
                   "reads and writes outstanding")
  // Write responses first, since the stores need the loads' data
  u_mem.hold_b = 1;
  while (open_writes.size() < 12 && waited < 3000) begin
    @(posedge clk);
    waited++;
  end
  u_mem.hold_r = 1;
  while (reads_open_now() < 24 && waited < 6000) begin
    @(posedge clk);
    waited++;
  end
  reads_held = reads_open_now();
  writes_held = open_writes.size();
  if (reads_held < 24 || writes_held < 12)
    tb_error($sformatf("only %0d reads and %0d writes waited together", reads_held, writes_held));
  u_mem.hold_r = 0;
  u_mem.hold_b = 0;
  wait_cycles($urandom_range(0, 20));
  tb_note($sformatf("bus reset with %0d reads and %0d writes open after holding %0d and %0d",
                    reads_open_now(), open_writes.size(), reads_held, writes_held));

  // Every byte of v8 and of the copy's target now waits for the outcome check
  for (int r = 8; r < 16; r++) u_core.excuse_vreg(r, '1);
  for (int unsigned b = 0; b < 16384; b++) excused_pa[va_to_pa(BUF_B+b)] = 1;
  bus_reset_after_edge($urandom_range(2, 8));
  wait fork;
  u_core.add_dump_epilogue();
  run_part();
  wait_quiet();
  check_reset_reports();
  check_copy_outcome(32);
  final_check(0);
endtask

`undef BV_AXI_WAIT_FOR
