// Read beats of an unaligned load stream

// Each load of the stream starts in the last beat of the one before, and no store is
// in flight, so the kept beat must serve it: every 32-byte beat is read exactly once.
// Each burst is at most four beats and ends at a page end, so the first load reads 17
// beats in five bursts and every later one the 16 beats after its kept beat in four,
// plus one for each page end inside a load.
task automatic t_kept_stream();
  int loads = 24;
  longint unsigned first = REGION_A + 4;
  int reads = 0;
  int bursts = 0;
  int expected_bursts = 0;
  int repeats = 0;
  int expected;
  int seen[longint unsigned];
  begin_test("kept_beat_stream", 22);
  for (int i = 0; i < loads; i++)
    prog.push_back(op(0, 2, 8 * (i % 3) + 8, first + 512 * i, 128));
  expected = int'(((first + 512 * loads - 1) >> 5) - (first >> 5) + 1);
  for (int i = 0; i < loads; i++) begin
    longint unsigned beat = (first + 512 * i) >> 5;
    longint unsigned last = (first + 512 * i + 511) >> 5;
    if (i > 0) beat++;
    while (beat <= last) begin
      longint unsigned page_last = beat | 127;
      longint unsigned burst_last = beat + 3;
      if (burst_last > page_last) burst_last = page_last;
      if (burst_last > last) burst_last = last;
      expected_bursts++;
      beat = burst_last + 1;
    end
  end
  fork
    run_prog(100000);
    while (prog_idx < prog.size() || ops_completed != ops_issued) begin
      @(posedge clk);
      if (axi_arvalid && axi_arready) begin
        bursts++;
        for (int b = 0; b <= int'(axi_arlen); b++) begin
          longint unsigned beat = (longint'(axi_araddr) >> 5) + b;
          if (seen.exists(beat)) repeats++;
          seen[beat] = 1;
          reads++;
        end
      end
    end
  join
  if (reads != expected || repeats != 0)
    fail($sformatf("%0d beats read for %0d distinct beats, %0d read again", reads, expected,
                   repeats));
  if (bursts != expected_bursts)
    fail($sformatf("%0d reads for %0d loads, expected %0d", bursts, loads, expected_bursts));
  end_test();
endtask

// The kept beat carries the error state of its read. Each load A ends one beat into a
// SLVERR page, so that beat is A's last read and fails. Loads B and C start in it and
// take it as the kept beat: their bytes there stay unwritten, like every byte of the
// page, and the beat is read once.
task automatic t_kept_error();
  int reads[longint unsigned];
  begin_test("kept_beat_error", 24);
  for (int i = 0; i < 6; i++) begin
    longint unsigned bad = REGION_A + 64'h2000 * i + 64'h1000;
    int o = 4 * (i + 1);
    mem.err_page[ppn_of(bad>>12)] = 2'd2;
    prog.push_back(op(0, 2, 8, bad - 512 + o, 128));
    prog.push_back(op(0, 2, 16, bad + o, (32 - o) / 4));
    prog.push_back(op(0, 2, 24, bad + o, 64));
    prog.push_back(op(0, 2, 2, bad - 256, 32));
  end
  fork
    run_prog(100000);
    while (prog_idx < prog.size() || ops_completed != ops_issued) begin
      @(posedge clk);
      if (axi_arvalid && axi_arready)
        for (int b = 0; b <= int'(axi_arlen); b++) begin
          longint unsigned beat = (longint'(axi_araddr) >> 5) + b;
          reads[beat] = reads.exists(beat) ? reads[beat] + 1 : 1;
        end
    end
  join
  for (int i = 0; i < 6; i++) begin
    longint unsigned beat = (ppn_of((REGION_A + 64'h2000 * i + 64'h1000) >> 12) << 12) >> 5;
    int count = reads.exists(beat) ? reads[beat] : 0;
    if (count != 1) fail($sformatf("failed kept beat %h read %0d times", beat << 5, count));
  end
  if (bus_errors == 0) fail("no bus error reported");
  end_test();
endtask

// A fault-only-first load B trimmed on its second page has read and drained beats of
// its first page when its fault marker ends it. Load C then starts in the last beat of
// load A, which came before B, and must read that beat again.
task automatic t_kept_trim();
  begin_test("kept_beat_trim", 25);
  for (int i = 0; i < 6; i++) begin
    longint unsigned x = REGION_A + 1024 * i + 4 * (i + 1);
    longint unsigned y = REGION_B + 64'h2000 * i + 64'h1000 - 200 + 4 * i;
    fault_pct[(y>>12)+1]  = 100;
    fault_kind[(y>>12)+1] = BV_XLT_PAGE_FAULT;
    prog.push_back(op(0, 2, 8, x, 128));
    prog.push_back(op(0, 2, 16, y, 128, 0, 1, BV_UMOP_FF));
    prog.push_back(op(0, 2, 24, x + 512, 8));
  end
  run_prog(100000);
  end_test();
endtask

// The bus resets while the read of a load's last beat is the only transaction
// outstanding. After the unit has recovered, and with no fence, a load that starts
// right after the first one's last byte, in that beat, must read the beat from memory,
// because the reset dropped the kept beat. The first load keeps its old bytes wherever
// the lost read would have served it.
task automatic t_kept_bus_reset();
  logic [255:0] vrf_before[64];
  begin_test("kept_beat_bus_reset", 26);
  loose_loads = 1;
  for (int i = 0; i < 6; i++) begin
    int o = 8 + $urandom_range(15);
    int vl = 40 + $urandom_range(150);
    int first = ops.size();
    int second;
    int cycles = 0;
    int n_ar;
    bit reread = 0;
    longint unsigned base = REGION_A + 1024 * i + o;
    longint unsigned held_lo = 0;
    longint unsigned held_hi = 0;
    if ((o + vl) % 32 == 0) vl--;
    mem.hold_beat = pa_of(base + vl - 1) & ~64'd31;
    mem.hold_read = 1;
    for (int s = 0; s < 64; s++) vrf_before[s] = vrf[s];
    prog.push_back(op(0, 0, 8, base, vl));

    // the held read alone on the bus, every other read of the load answered
    while (cycles < 20000 && !(prog_idx == prog.size() && mem.reads.size() == 1 &&
                               mem.held(mem.reads[0]))) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles >= 20000) begin
      fail("the read of the last beat never was the only one outstanding");
      break;
    end
    held_lo = mem.reads[0].addr;
    held_hi = mem.reads[0].addr + 32 * mem.reads[0].beats;
    repeat (5) @(negedge clk);
    axi_rst_n = 0;
    @(negedge clk);
    axi_rst_n = 1;
    mem.hold_read = 0;
    wait_idle_after_reset("a bus reset with the last read of a load open");
    if (bus_reset_reports != i + 1)
      fail($sformatf("%0d bus reset reports after %0d resets", bus_reset_reports, i + 1));

    // the first load: bytes of the lost read keep their old values, the rest are written
    for (int g = 0; g < vl; g++) begin
      longint unsigned pa = pa_of(base + longint'(g));
      int slice = field_slice(ops[first].it, 0, g);
      bit lost = pa >= held_lo && pa < held_hi;
      if (ops[first].got_be[slice][g%32] == lost) begin
        fail($sformatf("first load byte %0d at %h %s", g, pa, lost ? "written" : "not written"));
        break;
      end
      if (lost) begin
        if (vrf[slice][(g%32)*8+:8] !== vrf_before[slice][(g%32)*8+:8])
          fail($sformatf("first load byte %0d lost but changed", g));
        ref_vrf[slice][(g%32)*8+:8] = vrf[slice][(g%32)*8+:8];
      end
    end

    repeat (20) @(posedge clk);
    n_ar = ar_log.size();
    second = ops.size();
    prog.push_back(op(0, 0, 16, base + vl, 40));
    run_prog(20000);
    for (int j = n_ar; j < ar_log.size(); j++)
    if (mem.hold_beat >= ar_log[j] && mem.hold_beat < ar_log[j] + 32 * (ar_len_log[j] + 1))
      reread = 1;
    if (!reread) fail($sformatf("beat %h not read again after the bus reset", mem.hold_beat));

    // the second load: every byte written with memory's value
    for (int g = 0; g < 40; g++) begin
      longint unsigned pa = pa_of(base + longint'(vl + g));
      int slice = field_slice(ops[second].it, 0, g);
      if (!ops[second].got_be[slice][g%32] || vrf[slice][(g%32)*8+:8] !== mem.rd_byte(pa)) begin
        fail($sformatf("second load byte %0d at %h is %h, memory holds %h (%s)", g, pa,
                       vrf[slice][(g%32)*8+:8], mem.rd_byte(pa),
                       ops[second].got_be[slice][g%32] ? "written" : "not written"));
        break;
      end
    end
  end
  end_test();
endtask
