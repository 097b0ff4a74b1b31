// bv_lsu directed and random tests

localparam longint unsigned REGION_A = 64'h0000_0000_1001_0000;
localparam longint unsigned REGION_B = 64'h0000_0000_1003_0000;

// Aligned and unaligned unit-stride at every EEW
task automatic t_basic();
  begin_test("basic", 1);
  prog.push_back(op(0, 2, 8, REGION_A, 128));
  prog.push_back(op(1, 2, 8, REGION_B, 128));
  prog.push_back(op(0, 0, 16, REGION_A + 5, 200));
  prog.push_back(op(1, 0, 16, REGION_B + 1000, 200));
  prog.push_back(op(0, 1, 24, REGION_A + 66, 100, 7));
  prog.push_back(op(1, 3, 24, REGION_B + 8, 20, 3));
  prog.push_back(op(0, 3, 4, REGION_B + 8, 16));
  run_prog();
  end_test();
endtask

// Every EEW, masked and unmasked, loads and stores meeting on the same bytes
task automatic t_random(string name, int seed, int count, bit masks, longint unsigned span);
  begin_test(name, seed);
  mem.lat_max = 30;
  for (int i = 0; i < count; i++) begin
    prog.push_back(random_op(REGION_A, span, masks));
    if ($urandom_range(99) < 3) prog.push_back(fence($urandom_range(1)));
  end
  run_prog(200000);
  end_test();
endtask

// Whole-register loads and stores, vlm.v and vsm.v
task automatic t_whole_mask();
  begin_test("whole_mask", 3);
  for (int i = 0; i < 40; i++) begin
    int nf = 1 << $urandom_range(3);
    int eew = $urandom_range(3);
    int vd = $urandom_range(31 / nf) * nf;
    longint unsigned base = (REGION_A + $urandom_range(8191)) & ~longint'((1 << eew) - 1);
    bit store = $urandom_range(1);
    if (!store && vd == 0) vd = nf;
    prog.push_back(op(store, eew, vd, base, nf * 64 >> eew, 0, 1, BV_UMOP_WHOLE));
    if (i % 5 == 0) begin
      int vl = 1 + $urandom_range(511);
      prog.push_back(op(
                     $urandom_range(
                         1
                     ),
                     0,
                     2 + 2 * $urandom_range(
                         14
                     ),
                     REGION_A + $urandom_range(
                         8191
                     ),
                     (vl + 7) / 8,
                     0,
                     1,
                     BV_UMOP_MASK
                     ));
    end
  end
  // a new mask, then masked accesses under it
  prog.push_back(op(0, 0, 0, REGION_B, 64, 0, 1, BV_UMOP_MASK));
  for (int i = 0; i < 20; i++) begin
    item_t it = random_op(REGION_A, 8192, 1);
    it.vm = 0;
    prog.push_back(it);
  end
  run_prog(100000);
  end_test();
endtask

// Page and access faults at random elements, restarted from the fault
task automatic t_faults(int seed);
  begin_test($sformatf("faults_%0d", seed), seed);
  for (int p = 0; p < 16; p++) begin
    if ($urandom_range(99) < 40) begin
      fault_pct[(REGION_A>>12)+p]  = 50;
      fault_kind[(REGION_A>>12)+p] = $urandom_range(1) ? BV_XLT_PAGE_FAULT : BV_XLT_ACCESS_FAULT;
    end
  end
  for (int i = 0; i < 120; i++) begin
    item_t it = random_op(REGION_A, 65536, 1);
    it.restart = 1;
    if (!it.store && $urandom_range(99) < 25) it.umop = BV_UMOP_FF;
    prog.push_back(it);
    if ($urandom_range(99) < 5) prog.push_back(fence(1));
  end
  run_prog(300000);
  end_test();
endtask

// A load takes the kept beat that an earlier load read before an older store
// to the beat was written (model counterexample, kept beat older than a store)
task automatic t_kept_store();
  begin_test("kept_beat_store", 11);
  mem.lat_min   = 10;
  mem.lat_max   = 40;
  mem.b_lat_max = 30;
  for (int i = 0; i < 40; i++) begin
    longint unsigned x = REGION_A + 64 * i + 32;
    prog.push_back(op(1, 0, 2, x, 1));
    prog.push_back(op(0, 0, 4, x + 1, 31));
    prog.push_back(op(0, 0, 6, x, 32));
  end
  run_prog(100000);
  end_test();
endtask

// A younger store must not overwrite kept-beat bytes before the read that
// filled the beat has returned (model counterexample, store ahead of a load)
task automatic t_kept_source();
  begin_test("kept_beat_source", 12);
  mem.lat_min = 10;
  mem.lat_max = 50;
  for (int i = 0; i < 40; i++) begin
    longint unsigned x = REGION_A + 128 * i;
    prog.push_back(op(0, 0, 2, x, 1));
    prog.push_back(op(0, 0, 4, x, 64));
    prog.push_back(op(1, 0, 6, x + 1, 1));
  end
  run_prog(100000);
  end_test();
endtask

// A store leaves the op queue once its beats are sent, long before its late
// write response, and the load of the same bytes right behind it must still
// wait for that response
task automatic t_late_write();
  begin_test("late_write_load", 22);
  mem.b_lat_min = 40;
  mem.b_lat_max = 80;
  for (int i = 0; i < 30; i++) begin
    longint unsigned x = REGION_A + 256 * i + 8 * (i % 5);
    prog.push_back(op(1, 0, 2, x, 16 + i % 17));
    prog.push_back(op(0, 0, 4, x + i % 9, 8 + i % 13));
  end
  run_prog(100000);
  end_test();
endtask

// A kept beat read while a write that overlaps it waits for its response must
// not be reused. The first load waits behind an older store's late response, so
// the second store has left the op queue when the load before the kept beat
// reads it, and the load after takes the written bytes from that beat.
task automatic t_kept_late_write();
  begin_test("kept_beat_late_write", 23);
  mem.b_lat_min = 40;
  mem.b_lat_max = 80;
  for (int i = 0; i < 40; i++) begin
    longint unsigned x = REGION_A + 256 * i;
    longint unsigned y = REGION_B + 256 * i;
    prog.push_back(op(1, 0, 2, y, 8));
    prog.push_back(op(1, 0, 4, x + 40, 8));
    prog.push_back(op(0, 0, 6, y, 8));
    prog.push_back(op(0, 0, 8, x, 36));
    prog.push_back(op(0, 0, 10, x + 36, 28));
  end
  run_prog(100000);
  end_test();
endtask

// More pages in flight than the page queue holds, behind a slow store that
// overlaps them (model counterexample, op waiting for its own range)
task automatic t_pages();
  begin_test("page_queue_full", 13);
  mem.b_lat_max = 60;
  xlt_lat_max   = 1;
  prog.push_back(op(1, 0, 16, REGION_A + 4096 - 200, 400));
  for (int i = 0; i < 24; i++)
    prog.push_back(op(i % 3 == 0, 0, 2 * (i % 15) + 2, REGION_A + 4096 * (i % 6) + 4000, 200));
  run_prog(100000);
  end_test();
endtask

// Changing translations: without a flush the micro-TLB may keep the old one,
// after a fence with flush every page is translated again
task automatic t_tlb_change();
  item_t remap;
  begin_test("tlb_change", 14);
  remap.kind = ITEM_REMAP;
  for (int i = 0; i < 6; i++) begin
    prog.push_back(op(1, 2, 8, REGION_A + 256 * i, 64));
    prog.push_back(op(0, 2, 16, REGION_A + 256 * i, 64));
    prog.push_back(remap);
    prog.push_back(fence(1));
    prog.push_back(op(0, 2, 24, REGION_A + 256 * i, 64));
    prog.push_back(remap);
    prog.push_back(op(0, 2, 24, REGION_A + 256 * i, 64));
  end
  run_prog(100000);
  end_test();
endtask

// SLVERR and DECERR: bytes not written, error reported, every transaction completes
task automatic t_buserr();
  begin_test("bus_error", 15);
  mem.err_page[ppn_of((REGION_A>>12)+1)] = 2'd2;
  mem.err_page[ppn_of((REGION_A>>12)+3)] = 2'd3;
  for (int i = 0; i < 80; i++) prog.push_back(random_op(REGION_A, 16384, 1));
  run_prog(200000);
  if (bus_errors == 0) fail("no bus error reported");
  end_test();
endtask

// Unit reset in mid-traffic, then a new access in the first cycle after it
// With both set, the bus side (and the memory, as the interconnect) resets too
task automatic t_reset_mid(int seed, bit both = 0);
  int cycles = 0;
  begin_test($sformatf("reset_%s_%0d", both ? "both" : "mid", seed), seed);
  mem.lat_min = 20;
  mem.lat_max = 60;
  for (int i = 0; i < 60; i++) prog.push_back(random_op(REGION_A, 16384, 1));
  repeat (200 + $urandom_range(300)) @(posedge clk);
  while (mem.reads.size() == 0 && mem.writes.size() == 0 && prog_idx < prog.size()) @(posedge clk);
  if (mem.reads.size() == 0 && mem.writes.size() == 0) fail("no traffic at the reset");
  rst_n = 0;
  if (both) axi_rst_n = 0;
  repeat (2) @(posedge clk);
  if (axi_arvalid || axi_awvalid || axi_wvalid) begin
    if (both) fail("AXI output active in bus reset");
  end
  // The unit must hold every ready and valid output low in reset
  if (lsu_prb_ready || lsu_ld_ready || lsu_st_ready || lsu_ans_valid || lsu_wr_valid ||
      |lsu_rd_valid || xlt_req_valid || fence_ready || |lsu_cmp_valid)
    fail("unit output active in reset");
  clear_state();
  rst_n = 1;
  axi_rst_n = 1;
  // the first access right after reset; results are checked against a state
  // taken once the abandoned transactions have finished
  prog.push_back(op(0, 0, 30, REGION_B, 1));
  while (!(lsu_idle && mem.reads.size() == 0 && mem.writes.size() == 0) && cycles < 5000) begin
    @(posedge clk);
    cycles++;
  end
  if (cycles >= 5000) begin
    fail("transactions abandoned by the reset never finished");
    $display(
        "stale %0d reads %0d writes %0d owed %0d idle %0d ld %0d st %0d mem reads %0d writes %0d",
        dut.u_axi.stale_q, dut.u_axi.reads_q, dut.u_axi.writes_q, dut.u_axi.owed_count_q, lsu_idle,
        dut.ld_idle, dut.st_idle, mem.reads.size(), mem.writes.size());
  end
  run_prog();
  ref_mem.delete();
  foreach (mem.mem[a]) ref_mem[a] = mem.mem[a];
  for (int s = 0; s < 64; s++) ref_vrf[s] = vrf[s];
  prog.delete();
  ops.delete();
  clear_state();
  for (int i = 0; i < 40; i++) prog.push_back(random_op(REGION_A, 16384, 1));
  run_prog(100000);
  end_test();
endtask

// Everything at once: masks, faults with restarts, fault-only-first, bus errors,
// whole-register and mask accesses, fences
task automatic t_random_all(int seed);
  begin_test($sformatf("random_all_%0d", seed), seed);
  mem.lat_max = 40;
  for (int p = 0; p < 8; p++) begin
    if ($urandom_range(99) < 40) begin
      fault_pct[(REGION_A>>12)+p]  = 30;
      fault_kind[(REGION_A>>12)+p] = $urandom_range(1) ? BV_XLT_PAGE_FAULT : BV_XLT_ACCESS_FAULT;
    end
  end
  mem.err_page[ppn_of((REGION_A>>12)+5)] = 2'd2;
  for (int i = 0; i < 250; i++) begin
    item_t it;
    if ($urandom_range(99) < 10) begin
      int nf = 1 << $urandom_range(3);
      int eew = $urandom_range(3);
      int vd = nf * $urandom_range(1, 32 / nf - 1);
      longint unsigned base = REGION_A + $urandom_range(32767);
      base = base & ~longint'((1 << eew) - 1);
      it   = op($urandom_range(1), eew, vd, base, nf * 64 >> eew, 0, 1, BV_UMOP_WHOLE);
    end else begin
      it = random_op(REGION_A, 32768, 1);
      if (!it.store && $urandom_range(99) < 20) it.umop = BV_UMOP_FF;
    end
    it.restart = 1;
    prog.push_back(it);
    if ($urandom_range(99) < 4) prog.push_back(fence($urandom_range(1)));
  end
  run_prog(400000);
  end_test();
endtask

// Bus-side reset alone while the unit is idle, then traffic again
task automatic t_axi_reset_idle();
  begin_test("axi_reset_idle", 16);
  for (int i = 0; i < 30; i++) prog.push_back(random_op(REGION_A, 8192, 1));
  prog.push_back(fence(0));
  run_prog(100000);
  axi_rst_n = 0;
  repeat (3) @(posedge clk);
  if (axi_arvalid || axi_awvalid || axi_wvalid || axi_rready || axi_bready)
    fail("AXI output active in bus reset");
  axi_rst_n = 1;
  for (int i = 0; i < 30; i++) prog.push_back(random_op(REGION_A, 8192, 1));
  run_prog(100000);
  end_test();
endtask

// Copy loop at the latency and stall figures of the requirements
task automatic t_copy_rate();
  longint unsigned first_beat = 0, last_beat = 0;
  int bytes = 0;
  begin_test("copy_rate", 21);
  mem.lat_min = 40;
  mem.lat_max = 60;
  mem.r_stall_pct = 10;
  mem.ready_pct = 100;
  mem.switch_pct = 0;
  mem.due_order = 1;
  grant_pct = 100;
  xlt_ready_pct = 100;
  launch_pct = 100;
  for (int i = 0; i < 48; i++) begin
    prog.push_back(op(0, 2, 8 * (i % 3) + 8, REGION_A + 512 * i + 4, 128));
    prog.push_back(op(1, 2, 8 * (i % 3) + 8, REGION_B + 512 * i, 128));
    bytes += 512;
  end
  fork
    run_prog(100000);
    begin
      int
          kept = 0,
          drain_stall = 0,
          perm_stall = 0,
          samples = 0,
          rd_sum = 0,
          lrb_full = 0,
          ar_stall = 0,
          prb_busy = 0,
          ldq = 0;
      while (prog_idx < prog.size() || ops_completed != ops_issued) begin
        @(posedge clk);
        samples++;
        rd_sum += mem.reads.size();
        if (!dut.u_ld.lrb_alloc_ready) lrb_full++;
        if (dut.u_ld.ag_active && !dut.u_ld.ag_read && !dut.u_ld.ag_kept) ar_stall++;
        if (!dut.u_probe.prb_idle) prb_busy++;
        ldq += $countones(dut.u_ld.op_valid_q);
        if (axi_rvalid && axi_rready && first_beat == 0) first_beat = $time;
        if (axi_wvalid && axi_wready) last_beat = $time;
        if (dut.u_ld.ag_kept) kept++;
        if (dut.u_ld.lrb_beat_valid && !dut.u_ld.lrb_beat_pop) drain_stall++;
        if (dut.u_ld.u_drain.wr_valid_q && !dut.lsu_wr_valid) perm_stall++;
      end
      if ($test$plusargs("debug"))
        $display(
            "kept %0d, drain stalled %0d, write permission stalled %0d",
            kept,
            drain_stall,
            perm_stall
        );
      if ($test$plusargs("debug"))
        $display(
            "reads in flight %0.1f, lrb full %0d, ag stalled %0d, probe busy %0d, load ops %0.1f of %0d cycles",
            real'(rd_sum) / samples,
            lrb_full,
            ar_stall,
            prb_busy,
            real'(ldq) / samples,
            samples
        );
    end
  join
  $display(
      "figure: lsu copy (vle32/vse32, 512 B, unaligned source, first to last beat) %0.1f B/cycle each way",
      real'(bytes) / (real'(last_beat - first_beat) / 10.0 + 1.0));
  end_test();
endtask

// Strided loads and stores at every EEW: positive, negative, zero and page strides,
// masked and unmasked, with vstart
task automatic t_strided_basic();
  begin_test("strided_basic", 31);
  for (int eew = 0; eew < 4; eew++) begin
    int eb = 1 << eew;
    prog.push_back(sop(0, eew, 8, REGION_A + 64, 2 * eb, 64));
    prog.push_back(sop(1, eew, 8, REGION_B + 8, 3 * eb, 64));
    prog.push_back(sop(0, eew, 16, REGION_B + 8, 3 * eb, 64, 5));
    prog.push_back(sop(0, eew, 16, REGION_A + 4000, -eb, 100 > 512 / eb ? 512 / eb : 100));
    prog.push_back(sop(1, eew, 24, REGION_B + 600, -5 * eb, 60, 3));
    prog.push_back(sop(1, eew, 24, REGION_B + 40, 0, 20));
    prog.push_back(sop(0, eew, 4, REGION_B + 40, 0, 20));
    prog.push_back(sop(0, eew, 2, REGION_A + 64, 4096 + eb, 24));
    prog.push_back(sop(1, eew, 2, REGION_B + 3 * eb, 64, 50, 0, 0));
    prog.push_back(sop(0, eew, 6, REGION_B + 3 * eb, 64, 50, 2, 0));
    prog.push_back(sop(0, eew, 6, REGION_A + 1, 2 * eb, 10));
  end
  run_prog(100000);
  end_test();
endtask

// Strided, unit-stride and whole-register accesses together on the same bytes, with
// faults and restarts, fault-only-first, a SLVERR page and fences
task automatic t_strided_random(int seed);
  begin_test($sformatf("strided_random_%0d", seed), seed);
  mem.lat_max = 40;
  for (int p = 0; p < 8; p++) begin
    if ($urandom_range(99) < 30) begin
      fault_pct[(REGION_A>>12)+p]  = 20;
      fault_kind[(REGION_A>>12)+p] = $urandom_range(1) ? BV_XLT_PAGE_FAULT : BV_XLT_ACCESS_FAULT;
    end
  end
  mem.err_page[ppn_of((REGION_A>>12)+6)] = 2'd2;
  for (int i = 0; i < 200; i++) begin
    item_t it;
    if ($urandom_range(99) < 55) it = random_strided(REGION_A, 16384, 1);
    else begin
      it = random_op(REGION_A, 16384, 1);
      if (!it.store && $urandom_range(99) < 20) it.umop = BV_UMOP_FF;
    end
    it.restart = 1;
    prog.push_back(it);
    if ($urandom_range(99) < 4) prog.push_back(fence($urandom_range(1)));
  end
  run_prog(600000);
  end_test();
endtask

// A vlse8 over 512 pages whose translations change after each answer (DR-6), and a
// strided load whose later element hits an older store's bytes while the page queue
// is full (R-3)
task automatic t_strided_pages();
  item_t remap;
  begin_test("strided_pages", 33);
  remap.kind = ITEM_REMAP;
  xlt_lat_max   = 2;
  mem.b_lat_max = 80;
  prog.push_back(sop(0, 0, 8, REGION_A + 3, 4096, 512));
  prog.push_back(remap);
  prog.push_back(sop(0, 0, 16, REGION_A + 5, 4096, 512));
  prog.push_back(remap);
  prog.push_back(fence(0));
  for (int i = 0; i < 6; i++) begin
    prog.push_back(op(1, 2, 2, REGION_B + 4096 * 20 + 64 * i, 16));
    prog.push_back(sop(0, 2, 8, REGION_B + 64 * i, 4096, 32));
    prog.push_back(sop(1, 2, 16, REGION_B + 4096 * 3 + 64 * i, 4096, 32));
    prog.push_back(op(0, 2, 24, REGION_B + 4096 * 10 + 64 * i, 16));
  end
  run_prog(400000);
  end_test();
endtask

// Indexed loads and stores: every index EEW against every data EEW, ordered and
// unordered, masked and unmasked, with vstart and repeated indices
task automatic t_indexed_basic();
  begin_test("indexed_basic", 41);
  set_indices(3 * 4096);
  for (int ieew = 0; ieew < 4; ieew++) begin
    for (int eew = 0; eew < 4; eew++) begin
      int vl = (128 >> ieew) < (512 >> eew) ? 128 >> ieew : 512 >> eew;
      int emul = ((vl << eew) + 63) / 64;
      int vd = emul > 4 ? 8 : emul > 2 ? 4 : emul > 1 ? 2 : 2;
      prog.push_back(iop(0, eew, vd, REGION_A, 24 + 2 * ieew, ieew, vl, 0));
      prog.push_back(iop(1, eew, vd, REGION_B, 24 + 2 * ieew, ieew, vl, eew[0]));
      prog.push_back(iop(0, eew, 16, REGION_B, 24 + 2 * ieew, ieew, vl, 1, vl / 3));
      prog.push_back(iop(1, eew, 16, REGION_A + 8, 24 + 2 * ieew, ieew, vl, 0, 0, 0));
      prog.push_back(iop(0, eew, vd, REGION_A + 8, 24 + 2 * ieew, ieew, vl, 1, 1, 0));
    end
  end
  run_prog(200000);
  end_test();
endtask

// Indexed, strided and unit-stride accesses together, with faults, restarts, a
// SLVERR page and fences
task automatic t_indexed_random(int seed);
  begin_test($sformatf("indexed_random_%0d", seed), seed);
  mem.lat_max = 40;
  set_indices(4 * 4096);
  for (int p = 0; p < 5; p++) begin
    if ($urandom_range(99) < 30) begin
      fault_pct[(REGION_A>>12)+p]  = 20;
      fault_kind[(REGION_A>>12)+p] = $urandom_range(1) ? BV_XLT_PAGE_FAULT : BV_XLT_ACCESS_FAULT;
    end
  end
  mem.err_page[ppn_of((REGION_A>>12)+2)] = 2'd2;
  for (int i = 0; i < 200; i++) begin
    item_t it;
    case ($urandom_range(2))
      0: it = random_indexed(REGION_A, 1);
      1: it = random_strided(REGION_A, 16384, 1);
      default: it = random_op(REGION_A, 16384, 1);
    endcase
    if (!it.store && !it.indexed && it.vd >= 16) it.vd = it.vd - 16;
    if (!it.store && it.vd == 0) it.vd = 8;
    it.restart = 1;
    prog.push_back(it);
    if ($urandom_range(99) < 4) prog.push_back(fence($urandom_range(1)));
  end
  run_prog(600000);
  end_test();
endtask

// An ordered indexed load reads its elements in element order on ARID 0, which memory
// answers in issue order, although it answers other IDs out of order (the R-5 case: a
// flag and its data on other pages). The reads are pipelined.
task automatic t_indexed_order();
  begin_test("indexed_order", 43);
  mem.lat_min = 5;
  mem.lat_max = 60;
  mem.switch_pct = 60;
  set_indices(4 * 4096);
  for (int round = 0; round < 6; round++) begin
    int ieew = round % 4;
    int eew = (round + 1) % 4;
    int vl = 16;
    item_t it = iop(0, eew, 8, REGION_A, 24 + 2 * ieew, ieew, vl, 1);
    longint unsigned expect_beats[$];
    ar_log.delete();
    ar_id_log.delete();
    ar_open_max = 0;
    prog.push_back(it);
    prog.push_back(fence(0));
    run_prog(100000);
    for (int i = 0; i < vl; i++) begin
      longint unsigned va = elem_addr(it, i);
      if (va % (1 << eew) == 0)
        expect_beats.push_back(((ppn_of(va >> 12) << 12) | (va & 12'hfe0)) & ((64'd1 << 56) - 1));
      else break;
    end
    foreach (ar_id_log[i])
    if (ar_id_log[i] != 0) fail($sformatf("ordered read %0d on ARID %0d", i, ar_id_log[i]));
    if (expect_beats.size() > 4 && ar_open_max < 4)
      fail($sformatf("ordered load had at most %0d reads in flight", ar_open_max));
    if (ar_log.size() != expect_beats.size())
      fail($sformatf("ordered load issued %0d reads, expected %0d", ar_log.size(),
                     expect_beats.size()));
    else
      foreach (ar_log[i])
      if (ar_log[i] != expect_beats[i])
        fail($sformatf("ordered load read %0d at %h, expected %h", i, ar_log[i], expect_beats[i]));
  end
  end_test();
endtask

// Segment loads and stores of every form, NF 2 to 8, at every EEW
task automatic t_segment_basic();
  begin_test("segment_basic", 51);
  set_indices(3 * 4096);
  for (int nf = 2; nf <= 8; nf++) begin
    int eew = nf % 4;
    int eb = 1 << eew;
    item_t it;
    it = op(0, eew, 2, REGION_A + 40 * nf, 64 >> eew);
    it.nf = nf;
    prog.push_back(it);
    it = op(1, eew, 2, REGION_B + 8 * nf, 64 >> eew, nf % 3);
    it.nf = nf;
    prog.push_back(it);
    it = sop(0, eew, 4, REGION_B + 8, -nf * eb - 16, 20 < 64 / eb ? 20 : 64 / eb, 2);
    it.nf = nf;
    prog.push_back(it);
    it = sop(1, eew, 3, REGION_A + 4000, nf * eb + 8, 30 < 64 / eb ? 30 : 64 / eb, 0, 0);
    it.nf = nf;
    prog.push_back(it);
    it = iop(0, eew, 1, REGION_A, 24 + 2 * (nf % 4), nf % 4, 16 < 64 / eb ? 16 : 64 / eb, nf[0]);
    it.nf = nf;
    prog.push_back(it);
    it = iop(1, eew, 5, REGION_B, 24 + 2 * ((nf + 1) % 4), (nf + 1) % 4, 16 < 64 / eb ? 16 : 64 / eb,
             nf[0], 3);
    it.nf = nf;
    prog.push_back(it);
  end
  begin
    item_t it = op(0, 0, 8, REGION_A + 3, 128);
    it.nf = 2;
    it.fregs = 4;
    prog.push_back(it);
    it = op(1, 1, 8, REGION_B + 2, 64);
    it.nf = 2;
    it.fregs = 4;
    prog.push_back(it);
  end
  run_prog(200000);
  end_test();
endtask

// Segment accesses among the other forms, with faults across pages and restarts,
// fault-only-first segments, a SLVERR page and fences
task automatic t_segment_random(int seed);
  begin_test($sformatf("segment_random_%0d", seed), seed);
  mem.lat_max = 40;
  set_indices(4 * 4096);
  for (int p = 0; p < 5; p++) begin
    if ($urandom_range(99) < 40) begin
      fault_pct[(REGION_A>>12)+p]  = 25;
      fault_kind[(REGION_A>>12)+p] = $urandom_range(1) ? BV_XLT_PAGE_FAULT : BV_XLT_ACCESS_FAULT;
    end
  end
  mem.err_page[ppn_of((REGION_A>>12)+3)] = 2'd2;
  for (int i = 0; i < 160; i++) begin
    item_t it;
    if ($urandom_range(99) < 60) it = random_segment(REGION_A, 16384, 1);
    else if ($urandom_range(1)) it = random_indexed(REGION_A, 1);
    else begin
      it = random_op(REGION_A, 16384, 1);
      if (!it.store && it.vd >= 16) it.vd = it.vd - 16;
      if (!it.store && it.vd == 0) it.vd = 8;
    end
    it.restart = 1;
    prog.push_back(it);
    if ($urandom_range(99) < 4) prog.push_back(fence($urandom_range(1)));
  end
  run_prog(600000);
  end_test();
endtask

// Element rate of a vlse32 at LMUL 8 with a 64-byte stride and of a vluxei32 gather,
// under the memory conditions of the copy test; reported figures, not targets
task automatic t_element_rate(bit gather, bit ordered = 0);
  longint unsigned first_ar = 0, last_write = 0;
  int elements = 0;
  begin_test(ordered ? "ordered_gather_rate" : gather ? "gather_rate" : "strided_rate", 61);
  mem.lat_min = 40;
  mem.lat_max = 60;
  mem.r_stall_pct = 10;
  mem.ready_pct = 100;
  mem.switch_pct = 0;
  mem.due_order = 1;
  grant_pct = 100;
  xlt_ready_pct = 100;
  launch_pct = 100;
  set_indices(4 * 4096, 1);
  for (int i = 0; i < 16; i++) begin
    if (gather) prog.push_back(iop(0, 2, 8 * (i % 2) + 8, REGION_A, 28, 2, 32, ordered));
    else prog.push_back(sop(0, 2, 8 * (i % 2) + 8, REGION_A + 4 * i, 64, 128));
    elements += gather ? 32 : 128;
  end
  fork
    run_prog(200000);
    while (prog_idx < prog.size() || ops_completed != ops_issued) begin
      @(posedge clk);
      if (axi_arvalid && axi_arready && first_ar == 0) first_ar = $time;
      if (lsu_wr_valid && vrf_wr_grant) last_write = $time;
    end
  join
  if (gather)
    $display("figure: lsu %s gather (e32, 40 to 60 cycles latency, 10%% R stalls) %0.2f elements/cycle",
             ordered ? "vloxei32" : "vluxei32", real'(elements) / (real'(last_write - first_ar) / 10.0 + 1.0));
  else
    $display("figure: lsu vlse32 LMUL 8 stride 64 (40 to 60 cycles latency, 10%% R stalls) %0.2f elements/cycle",
             real'(elements) / (real'(last_write - first_ar) / 10.0 + 1.0));
  end_test();
endtask

// Unit-stride segment loads, read in blocks: every NF and EEW with every field size
// that fits (EMUL x NF <= 8), masked and unmasked, vstart > 0, fault-only-first, and
// faults in the middle of a segment across a page with restarts from the fault
task automatic t_segment_block(int seed);
  begin_test($sformatf("segment_block_%0d", seed), seed);
  mem.lat_max = 40;
  for (int p = 0; p < 4; p++) begin
    if ($urandom_range(99) < 50) begin
      fault_pct[(REGION_A>>12)+p]  = 30;
      fault_kind[(REGION_A>>12)+p] = $urandom_range(1) ? BV_XLT_PAGE_FAULT : BV_XLT_ACCESS_FAULT;
    end
  end
  for (int pass = 0; pass < 2; pass++) begin
    for (int nf = 2; nf <= 8; nf++) begin
      for (int eew = 0; eew < 4; eew++) begin
        for (int fregs = 1; fregs * nf <= 8; fregs *= 2) begin
          int eb = 1 << eew;
          int vl = 1 + $urandom_range((fregs * 64 >> eew) - 1);
          int vd = $urandom_range(1, (24 - nf * fregs) / fregs) * fregs;
          longint unsigned base = (REGION_A + $urandom_range(4 * 4096 - 1)) & ~longint'(eb - 1);
          item_t it;
          if (base + vl * nf * eb > REGION_A + 5 * 4096) base = REGION_A;
          it = op(0, eew, vd, base, vl, $urandom_range(99) < 25 ? $urandom_range(vl - 1) : 0,
                  $urandom_range(1));
          it.nf = nf;
          it.fregs = fregs;
          if ($urandom_range(99) < 15) it.umop = BV_UMOP_FF;
          it.restart = 1;
          prog.push_back(it);
          if ($urandom_range(99) < 20) begin
            item_t st = random_segment(REGION_A, 4 * 4096, 1);
            st.restart = 1;
            prog.push_back(st);
          end
        end
      end
    end
  end

  // Segment 5 straddles a faulting page with its first f fields before it: a trap
  // and restart, then a fault-only-first load trimmed to 5
  for (int nf = 2; nf <= 8; nf++) begin
    for (int ff = 0; ff < 2; ff++) begin
      int eew = (nf + ff) % 4;
      int eb = 1 << eew;
      int f = 1 + $urandom_range(nf - 2);
      longint unsigned page = (REGION_B >> 12) + 4 * nf + 2 * ff + 1;
      item_t it = op(0, eew, 8, (page << 12) - 5 * nf * eb - f * eb, 8, 0, ff || nf % 3 != 0);
      fault_pct[page]  = 100;
      fault_kind[page] = nf % 2 ? BV_XLT_PAGE_FAULT : BV_XLT_ACCESS_FAULT;
      it.nf = nf;
      it.fregs = 1;
      it.restart = 1;
      if (ff) it.umop = BV_UMOP_FF;
      prog.push_back(it);
    end
  end
  run_prog(400000);
  end_test();
endtask

// Rate of vlseg4e32 at EMUL 2 (512 bytes, 16 destination slices each) under the
// memory conditions of the copy test; a reported figure
task automatic t_segment_rate();
  longint unsigned first_ar = 0, last_write = 0;
  int slices = 0;
  begin_test("segment_rate", 62);
  mem.lat_min = 40;
  mem.lat_max = 60;
  mem.r_stall_pct = 10;
  mem.ready_pct = 100;
  mem.switch_pct = 0;
  mem.due_order = 1;
  grant_pct = 100;
  xlt_ready_pct = 100;
  launch_pct = 100;
  for (int i = 0; i < 16; i++) begin
    item_t it = op(0, 2, 8 * (i % 2) + 8, REGION_A + 512 * i, 32);
    it.nf = 4;
    it.fregs = 2;
    prog.push_back(it);
    slices += 16;
  end
  fork
    run_prog(100000);
    while (prog_idx < prog.size() || ops_completed != ops_issued) begin
      @(posedge clk);
      if (axi_arvalid && axi_arready && first_ar == 0) first_ar = $time;
      if (lsu_wr_valid && vrf_wr_grant) last_write = $time;
    end
  join
  $display("figure: lsu vlseg4e32 EMUL 2 (40 to 60 cycles latency, 10%% R stalls) %0.2f slices/cycle",
           real'(slices) / (real'(last_write - first_ar) / 10.0 + 1.0));
  end_test();
endtask

// Unit-stride segment stores, written in blocks of their interleaved bytes: every NF
// and EEW with every field size that fits, masked and unmasked, vstart > 0, random
// faults with restarts, loads of the same bytes, and a segment straddling a faulting
// page with its first fields before it
task automatic t_segment_store_block(int seed);
  begin_test($sformatf("segment_store_block_%0d", seed), seed);
  mem.lat_max = 40;
  for (int p = 0; p < 4; p++) begin
    if ($urandom_range(99) < 50) begin
      fault_pct[(REGION_A>>12)+p]  = 30;
      fault_kind[(REGION_A>>12)+p] = $urandom_range(1) ? BV_XLT_PAGE_FAULT : BV_XLT_ACCESS_FAULT;
    end
  end
  for (int pass = 0; pass < 2; pass++) begin
    for (int nf = 2; nf <= 8; nf++) begin
      for (int eew = 0; eew < 4; eew++) begin
        for (int fregs = 1; fregs * nf <= 8; fregs *= 2) begin
          int eb = 1 << eew;
          int vl = 1 + $urandom_range((fregs * 64 >> eew) - 1);
          int vd = $urandom_range(1, (24 - nf * fregs) / fregs) * fregs;
          longint unsigned base = (REGION_A + $urandom_range(4 * 4096 - 1)) & ~longint'(eb - 1);
          item_t it;
          if (base + vl * nf * eb > REGION_A + 5 * 4096) base = REGION_A;
          it = op(1, eew, vd, base, vl, $urandom_range(99) < 25 ? $urandom_range(vl - 1) : 0,
                  $urandom_range(1));
          it.nf = nf;
          it.fregs = fregs;
          it.restart = 1;
          prog.push_back(it);
          if ($urandom_range(99) < 30) begin
            item_t ld = random_segment(REGION_A, 4 * 4096, 1);
            ld.restart = 1;
            prog.push_back(ld);
          end
        end
      end
    end
  end

  // Segment 5 straddles a faulting page with its first f fields before it. The trap
  // is not restarted, so memory must end with segments 0 to 4 written and none of
  // segment 5.
  for (int nf = 2; nf <= 8; nf++) begin
    int eew = nf % 4;
    int eb = 1 << eew;
    int f = 1 + $urandom_range(nf - 2);
    longint unsigned page = (REGION_B >> 12) + 2 * nf + 1;
    item_t it = op(1, eew, 8, (page << 12) - 5 * nf * eb - f * eb, 8, 0, nf % 3 != 0);
    fault_pct[page]  = 100;
    fault_kind[page] = nf % 2 ? BV_XLT_PAGE_FAULT : BV_XLT_ACCESS_FAULT;
    it.nf = nf;
    it.fregs = 1;
    prog.push_back(it);
  end
  run_prog(400000);
  end_test();
endtask

// Rate of vsseg4e32 at EMUL 2 (512 bytes, 16 source slices each) under the memory
// conditions of the copy test, from the first source read to the last write beat;
// a reported figure
task automatic t_segment_store_rate();
  longint unsigned first_rd = 0, last_w = 0;
  int slices = 0;
  begin_test("segment_store_rate", 63);
  mem.lat_min = 40;
  mem.lat_max = 60;
  mem.r_stall_pct = 10;
  mem.ready_pct = 100;
  mem.switch_pct = 0;
  mem.due_order = 1;
  grant_pct = 100;
  xlt_ready_pct = 100;
  launch_pct = 100;
  for (int i = 0; i < 16; i++) begin
    item_t it = op(1, 2, 8 * (i % 2) + 8, REGION_A + 512 * i, 32);
    it.nf = 4;
    it.fregs = 2;
    prog.push_back(it);
    slices += 16;
  end
  fork
    run_prog(100000);
    while (prog_idx < prog.size() || ops_completed != ops_issued) begin
      @(posedge clk);
      if (lsu_rd_valid[0] && vrf_rd_grant[0] && first_rd == 0) first_rd = $time;
      if (axi_wvalid && axi_wready) last_w = $time;
    end
  join
  $display("figure: lsu vsseg4e32 EMUL 2 (40 to 60 cycles latency, 10%% R stalls) %0.2f slices/cycle",
           real'(slices) / (real'(last_w - first_rd) / 10.0 + 1.0));
  end_test();
endtask

// Bus-side reset tests. Every load and store has its own window, so each 32-byte beat
// is requested at most once and the port logs tell which request carried it.
localparam longint unsigned REGION_C = 64'h0000_0000_1005_0000;

function automatic longint unsigned pa_of(longint unsigned va);
  return (ppn_of(va >> 12) << 12) | (va & 64'hfff);
endfunction

// index of the logged read (or write) whose burst covers the beat of pa, or -1
function automatic int ar_index(longint unsigned pa);
  longint unsigned beat = pa & ~64'd31;
  foreach (ar_log[j])
  if (beat >= ar_log[j] && beat < ar_log[j] + 32 * (ar_len_log[j] + 1)) return j;
  return -1;
endfunction

function automatic int aw_index(longint unsigned pa);
  longint unsigned beat = pa & ~64'd31;
  foreach (aw_log[j])
  if (beat >= aw_log[j] && beat < aw_log[j] + 32 * (aw_len_log[j] + 1)) return j;
  return -1;
endfunction

// Pulse axi_rst_n alone between two clock edges. The trackers raise their alive flag at
// the first edge after the release, so a request waiting at the unit when the bus comes
// back must be taken at the second edge and be on the port in the second cycle.
task automatic bus_reset_pulse(int cycles, bit read_port);
  bit waiting;
  axi_rst_n = 0;
  repeat (cycles) @(posedge clk);
  mem.ready_pct = 100;
  mem.w_hold = 0;
  @(negedge clk);
  axi_rst_n = 1;
  @(negedge clk);
  if (axi_arvalid || axi_awvalid || axi_wvalid)
    fail("AXI request valid in the first cycle after the bus reset");
  waiting = read_port ? dut.ar_valid : dut.aw_valid;
  @(negedge clk);
  if (!waiting)
    fail($sformatf("no request waiting at the unit when the bus came back (%0d of %0d ops complete, item %0d of %0d, st ops %b, bursts %0d)",
                   ops_completed, ops_issued, prog_idx, prog.size(), dut.u_st.op_valid_q,
                   dut.u_st.burst_count));
  else if (read_port ? !(axi_arvalid && axi_arready) : !(axi_awvalid && axi_awready))
    fail("request waiting at the release not on the port in the second cycle");
  mem.ready_pct = 80;
endtask

// Waits for the unit to finish without rst_n
task automatic wait_idle_after_reset(string what);
  int cycles = 0;
  while (!(prog_idx == prog.size() && dstate == D_IDLE && ops_completed == ops_issued &&
           lsu_idle) && cycles < 5000) begin
    @(posedge clk);
    cycles++;
  end
  if (cycles >= 5000)
    fail($sformatf("unit not idle 5000 cycles after %s (%0d of %0d ops complete)", what,
                   ops_completed, ops_issued));
  for (int c = 0; c < 200 && buserr_valid; c++) @(posedge clk);
endtask

// Bus reset alone with reads in flight, one of them part way through its burst. A
// read outstanding at the reset leaves all its bytes unwritten, and so does one the
// unit had taken but never presented; every other byte is written. A load waits at
// the read port for the release, and random traffic afterwards must be exact.
task automatic t_bus_reset_read(int seed);
  int cycles = 0;
  int n_ar;
  int lost_bytes = 0;
  longint unsigned open_lo[$];
  longint unsigned open_hi[$];
  logic [255:0] vrf_before[64];
  begin_test($sformatf("bus_reset_read_%0d", seed), seed);
  mem.lat_min = 20;
  mem.lat_max = 50;
  mem.r_stall_pct = 30;
  loose_loads = 1;
  ar_log.delete();
  ar_len_log.delete();
  ar_id_log.delete();
  for (int s = 0; s < 64; s++) vrf_before[s] = vrf[s];
  for (int i = 1; i < 15; i++)
    prog.push_back(op(0, 2, 2 * i, REGION_A + 1024 * i + (i % 3 == 0 ? 36 : 0), 32));

  while (cycles < 20000) begin
    bit partial = 0;
    @(negedge clk);
    cycles++;
    foreach (mem.reads[r]) if (mem.reads[r].next > 0) partial = 1;
    if (partial) break;
  end
  if (cycles >= 20000) begin
    fail("no read burst part way through");
    end_test();
    return;
  end
  n_ar = ar_log.size();
  foreach (mem.reads[r]) begin
    open_lo.push_back(mem.reads[r].addr);
    open_hi.push_back(mem.reads[r].addr + 32 * mem.reads[r].beats);
  end
  prog.push_back(op(0, 2, 30, REGION_B + 64, 16));
  bus_reset_pulse(150 + $urandom_range(50), 1);
  wait_idle_after_reset("a bus reset with reads in flight");

  foreach (ops[oi]) begin
    item_t it = ops[oi].it;
    for (int g = 0; g < it.vl * 4; g++) begin
      longint unsigned pa = pa_of(it.base + longint'(g));
      int j = ar_index(pa);
      int slice = field_slice(it, 0, g);
      bit open = 0;
      bit lost;
      foreach (open_lo[r]) if (pa >= open_lo[r] && pa < open_hi[r]) open = 1;
      lost = j < 0 || (j < n_ar && open);
      if (ops[oi].got_be[slice][g%32] == lost) begin
        fail($sformatf("op %0d byte %0d at %h %s, read %0d of %0d before the reset, open %0d",
                       oi, g, pa, lost ? "written" : "not written", j, n_ar, open));
        break;
      end
      if (lost && vrf[slice][(g%32)*8+:8] !== vrf_before[slice][(g%32)*8+:8]) begin
        fail($sformatf("op %0d byte %0d lost but changed", oi, g));
        break;
      end
      lost_bytes += lost;
    end
  end
  if (lost_bytes == 0) fail("the bus reset lost no load byte");
  if (bus_reset_reports != 1)
    fail($sformatf("%0d bus reset reports, expected 1", bus_reset_reports));

  // exact again from here
  for (int s = 0; s < 64; s++) ref_vrf[s] = vrf[s];
  loose_loads = 0;
  for (int i = 0; i < 40; i++) prog.push_back(random_op(REGION_A, 16384, 1));
  run_prog(100000);
  if (bus_reset_reports != 1) fail("a bus reset report without a bus reset");
  end_test();
endtask

// Bus reset alone with writes in flight. With HALF set a burst is part way through
// W at the reset: its other beats must never be sent. Without it the writes have
// all their beats sent and wait for late responses. A write answered before the
// reset is in memory, a lost one (on AW before the reset without a response, or
// taken by the unit and never presented) is not, and every later one is exact.
task automatic t_bus_reset_write(int seed, bit half);
  int cycles = 0;
  int n_aw;
  int n_b;
  bit b_pending;
  int lost_bytes = 0;
  int k = 1 + $urandom_range(4);
  begin_test($sformatf("bus_reset_%s_%0d", half ? "half_burst" : "write_resp", seed), seed);
  if (!half) begin
    mem.b_lat_min = 60;
    mem.b_lat_max = 120;
  end
  aw_log.delete();
  aw_len_log.delete();
  b_count = 0;
  for (int i = 0; i < 12; i++)
    prog.push_back(op(1, 2, 8 * (1 + i % 3), REGION_C + 1024 * i + (i % 4 == 1 ? 36 : 0), 128));

  while (cycles < 20000) begin
    @(negedge clk);
    cycles++;
    if (half && w_beats_in_burst >= k) begin
      bit room = 0;
      foreach (mem.writes[w])
      if (mem.writes[w].seen > 0 && mem.writes[w].beats - mem.writes[w].seen >= 2) room = 1;
      if (room) begin
        mem.w_hold = 1;
        repeat (3) @(negedge clk);
        if (w_beats_in_burst == 0) fail("the held burst finished");
        break;
      end
    end
    if (!half && mem.writes.size() >= 2 && w_beats_in_burst == 0 &&
        mem.writes[mem.writes.size()-1].seen == mem.writes[mem.writes.size()-1].beats)
      break;
  end
  if (cycles >= 20000) begin
    fail("no write traffic for the reset");
    end_test();
    return;
  end
  n_aw = aw_log.size();
  n_b = b_count;
  b_pending = axi_bvalid;
  // a store that waits at AW for the release, after long enough for the lost bursts
  // to drop their beats
  prog.push_back(op(1, 2, 8, REGION_C + 1024 * 12, 128));
  bus_reset_pulse(80 + $urandom_range(40), 0);
  wait_idle_after_reset("a bus reset with writes in flight");

  foreach (ops[oi]) begin
    item_t it = ops[oi].it;
    for (int g = 0; g < it.vl * 4; g++) begin
      longint unsigned pa = pa_of(it.base + longint'(g));
      int j = aw_index(pa);
      byte unsigned d = mem.rd_byte(pa);
      bit lost = j < 0 || (j < n_aw && j >= n_b);
      bit either = j == n_b && b_pending;
      if (!either && d != (lost ? mem.init_byte(pa) : ref_rd(pa))) begin
        fail($sformatf("store %0d byte %0d at %h is %h, write %0d of %0d, %0d answered: %s",
                       oi, g, pa, d, j, n_aw, n_b, lost ? "lost" : "kept"));
        break;
      end
      lost_bytes += lost;
      ref_mem[pa] = d;
    end
  end
  if (lost_bytes == 0) fail("the bus reset lost no store byte");
  if (bus_reset_reports != 1)
    fail($sformatf("%0d bus reset reports, expected 1", bus_reset_reports));

  for (int i = 0; i < 40; i++) prog.push_back(random_op(REGION_C, 16384, 1));
  run_prog(100000);
  if (bus_reset_reports != 1) fail("a bus reset report without a bus reset");
  end_test();
endtask

// DR-15: rst_n alone with reads in flight and a write burst part way through W. The
// old burst is finished with its remaining beats at all strobes low (only the up to
// two beats already queued for W may carry data), old responses are dropped, and a
// new store and load of the same bytes right after the reset are exact.
task automatic t_reset_unit_burst(int seed);
  int cycles = 0;
  int k = 1 + $urandom_range(3);
  int found = -1;
  longint unsigned held_addr;
  int held_beats;
  int held_seen;
  begin_test($sformatf("reset_unit_burst_%0d", seed), seed);
  mem.lat_min = 20;
  mem.lat_max = 50;
  for (int i = 0; i < 12; i++) begin
    if (i % 2 == 0) prog.push_back(op(0, 2, 2 + 2 * (i / 2), REGION_A + 1024 * i, 32));
    else prog.push_back(op(1, 2, 16, REGION_B + 1024 * i + (i % 4 == 1 ? 36 : 0), 128));
  end

  while (cycles < 20000) begin
    @(negedge clk);
    cycles++;
    if (w_beats_in_burst >= k && mem.reads.size() != 0) begin
      mem.w_hold = 1;
      repeat (2) @(negedge clk);
      foreach (mem.writes[w])
      if (found < 0 && mem.writes[w].seen > 0 && mem.writes[w].seen < mem.writes[w].beats)
        found = w;
      if (found >= 0 && mem.reads.size() != 0) break;
      mem.w_hold = 0;
      found = -1;
    end
  end
  if (cycles >= 20000) begin
    fail("no burst part way through with reads in flight");
    end_test();
    return;
  end
  held_addr = mem.writes[found].addr;
  held_beats = mem.writes[found].beats;
  held_seen = mem.writes[found].seen;

  rst_n = 0;
  repeat (3) @(posedge clk);
  clear_state();
  mem.w_hold = 0;
  @(negedge clk);
  rst_n = 1;
  // A load of other bytes, whose reads must wait until the old ones are answered,
  // then a store and a load of the same bytes. The store's data is in a group that
  // no load writes.
  prog.push_back(op(0, 2, 14, REGION_A + 8192 + 32, 32));
  prog.push_back(op(1, 2, 24, REGION_A + 64, 32));
  prog.push_back(op(0, 2, 28, REGION_A + 64, 32));
  run_prog(20000);
  for (int c = 0; c < 2000 && !(lsu_idle && mem.writes.size() == 0 && mem.reads.size() == 0); c++)
    @(posedge clk);

  // beats of the held burst from the third unsent one on reached memory with no strobe
  for (int b = held_seen + 2; b < held_beats; b++)
  for (int i = 0; i < 32; i++) begin
    longint unsigned a = held_addr + longint'(32 * b + i);
    if (mem.rd_byte(a) != mem.init_byte(a)) begin
      fail($sformatf("byte %h of the burst held at the reset was written", a));
      break;
    end
  end

  // the abandoned stores may have stopped anywhere
  foreach (touched[a])
  for (int p = 0; p < 4; p++)
  if (a >> 12 == pa_of(REGION_B + 4096 * p) >> 12) ref_mem[a] = mem.rd_byte(a);
  for (int s = 0; s < 64; s++) ref_vrf[s] = vrf[s];
  for (int i = 0; i < 30; i++) prog.push_back(random_op(REGION_A, 8192, 1));
  run_prog(100000);
  end_test();
endtask

task automatic run_tests();
  string only = "";
  void'($value$plusargs("test=%s", only));
  if (only == "" || only == "t_basic") t_basic();
  if (only == "" || only == "t_random") t_random("random_nomask", 2, 150, 0, 4096);
  if (only == "" || only == "t_random") t_random("random_masked", 4, 150, 1, 8192);
  if (only == "" || only == "t_random") t_random("random_dense", 5, 200, 1, 1024);
  if (only == "" || only == "t_whole_mask") t_whole_mask();
  if (only == "" || only == "t_faults") t_faults(6);
  if (only == "" || only == "t_faults") t_faults(7);
  if (only == "" || only == "t_kept_store") t_kept_store();
  if (only == "" || only == "t_kept_source") t_kept_source();
  if (only == "" || only == "t_late_write") t_late_write();
  if (only == "" || only == "t_kept_late_write") t_kept_late_write();
  if (only == "" || only == "t_pages") t_pages();
  if (only == "" || only == "t_tlb_change") t_tlb_change();
  if (only == "" || only == "t_buserr") t_buserr();
  if (only == "" || only == "t_reset_mid") t_reset_mid(8);
  if (only == "" || only == "t_reset_mid") t_reset_mid(9);
  if (only == "" || only == "t_reset_mid") t_reset_mid(10, 1);
  if (only == "" || only == "t_axi_reset_idle") t_axi_reset_idle();
  if (only == "" || only == "t_bus_reset") t_bus_reset_read(60);
  if (only == "" || only == "t_bus_reset") t_bus_reset_write(61, 1);
  if (only == "" || only == "t_bus_reset") t_bus_reset_write(62, 0);
  if (only == "" || only == "t_reset_unit_burst") t_reset_unit_burst(63);
  if (only == "" || only == "t_random_all") t_random_all(17);
  if (only == "" || only == "t_strided_basic") t_strided_basic();
  if (only == "" || only == "t_strided_random") t_strided_random(34);
  if (only == "" || only == "t_strided_random") t_strided_random(35);
  if (only == "" || only == "t_strided_pages") t_strided_pages();
  if (only == "" || only == "t_indexed_basic") t_indexed_basic();
  if (only == "" || only == "t_indexed_random") t_indexed_random(44);
  if (only == "" || only == "t_indexed_random") t_indexed_random(45);
  if (only == "" || only == "t_indexed_order") t_indexed_order();
  if (only == "" || only == "t_segment_basic") t_segment_basic();
  if (only == "" || only == "t_segment_random") t_segment_random(52);
  if (only == "" || only == "t_segment_random") t_segment_random(53);
  if (only == "" || only == "t_segment_block") t_segment_block(54);
  if (only == "" || only == "t_segment_block") t_segment_block(55);
  if (only == "" || only == "t_segment_rate") t_segment_rate();
  if (only == "" || only == "t_segment_store_block") t_segment_store_block(56);
  if (only == "" || only == "t_segment_store_block") t_segment_store_block(57);
  if (only == "" || only == "t_segment_store_rate") t_segment_store_rate();
  if (only == "" || only == "t_element_rate") t_element_rate(0);
  if (only == "" || only == "t_element_rate") t_element_rate(1);
  if (only == "" || only == "t_element_rate") t_element_rate(1, 1);
  if (only == "" || only == "t_copy_rate") t_copy_rate();
  if (only == "" || only == "t_kept_stream") t_kept_stream();
  if (only == "" || only == "t_kept_error") t_kept_error();
  if (only == "" || only == "t_kept_trim") t_kept_trim();
  if (only == "" || only == "t_kept_bus_reset") t_kept_bus_reset();
endtask
