// Top-level tests of load/store ordering against held write responses, failing kept beats,
// the trap window and the scalar moves

// Reads in [READS_FROM, end) that cover a byte of a write in [WRITES_FROM, end) inside
// [FIRST, LAST] must be issued after that write's response
function automatic int unsigned reads_before_response(string round, int unsigned reads_from,
                                                      int unsigned writes_from,
                                                      longint unsigned first,
                                                      longint unsigned last);
  int unsigned early = 0;
  for (int unsigned w = writes_from; w < port_writes.size(); w++) begin
    longint unsigned write_first = port_writes[w].addr & ~64'h1f;
    longint unsigned write_end = write_first + 32 * port_writes[w].beats;
    if (write_end <= first || write_first > last) continue;
    if (port_writes[w].done_cycle == 0) begin
      tb_error($sformatf("%s: the write at %h has no response", round, port_writes[w].addr));
      continue;
    end
    for (int unsigned n = reads_from; n < port_reads.size(); n++) begin
      longint unsigned read_first = port_reads[n].addr & ~64'h1f;
      longint unsigned read_end = read_first + 32 * port_reads[n].beats;
      longint unsigned low = read_first > write_first ? read_first : write_first;
      longint unsigned high = read_end < write_end ? read_end : write_end;
      if (low >= high || high <= first || low > last) continue;
      if (port_reads[n].valid_cycle <= port_writes[w].done_cycle) begin
        early++;
        tb_error($sformatf(
                 "%s: read of %h issued at cycle %0d, the older write of %h answered at %0d",
                 round,
                 port_reads[n].addr,
                 port_reads[n].valid_cycle,
                 port_writes[w].addr,
                 port_writes[w].done_cycle
                 ));
      end
    end
  end
  return early;
endfunction

// DR-13: a store, then a load of the same bytes, with every write response held back 60
// cycles. The load is answered while the store is still unacknowledged, and it must
// return the stored bytes (checked against the model) with no read of them issued before
// the response. Rounds alternate vse32/vle32 and vs8r.v/vl8re32.v (spill and reload),
// aligned and not, with full and short vl.
task automatic test_dr13(int unsigned rounds);
  int unsigned waited = 0;
  u_core.add_zero_prologue();
  fill_random(BUF_D, 8192);
  for (int round = 0; round < rounds; round++) begin
    bit whole = round % 2 == 1;
    longint unsigned a0 = BUF_A + 4096 * round + 4 * $urandom_range(0, 7) * (round / 2 % 2);
    int vl = round % 4 == 2 ? $urandom_range(9, 127) : 128;
    longint unsigned bytes = whole ? 512 : 4 * vl;
    string name = $sformatf("round %0d (%s at %h, %0d bytes)", round,
                            whole ? "vs8r.v/vl8re32.v" : "vse32/vle32", a0, bytes);
    int unsigned reads_before;
    int unsigned writes_before;
    int unsigned responses_before;
    longint unsigned load_answered = 0;
    longint unsigned first_response = 0;
    int unsigned count = 0;

    // New data in v8 to v15, and old bytes in memory that differ from it
    fill_random(a0 & ~64'hfff, 4096);
    u_core.add(item_vec(enc_vlre(8, 32, 8, XA), BUF_D + 512 * (round % 16)));
    add_fence();
    run_part();

    b_lat_min = 60;
    b_lat_max = 60;
    b_stall_pct = 0;
    reads_before = port_reads.size();
    writes_before = port_writes.size();
    responses_before = u_core.responses;
    if (whole) begin
      u_core.add(item_vec(enc_vsr(8, 8, XB), a0));
      u_core.add(item_vec(enc_vlre(8, 32, 16, XA), a0));
    end else begin
      add_vsetvli(32, 8, vl, 0, 0);
      responses_before++;
      u_core.add(item_vec(enc_vse(32, 8, XB), a0));
      u_core.add(item_vec(enc_vle(32, 16, XA), a0));
    end
    u_core.add(item_vec(enc_vsr(8, 16, XB), BUF_C + 512 * (round % 8)));
    add_fence();
    fork
      run_part();
    join_none
    while (u_core.responses < responses_before + 2 && count < 100000) begin
      @(posedge clk);
      count++;
    end
    load_answered = cycle;
    wait fork;

    // The case happened: the load was answered before the store's first write response
    for (int unsigned w = writes_before; w < port_writes.size(); w++) begin
      longint unsigned write_first = port_writes[w].addr & ~64'h1f;
      longint unsigned write_end = write_first + 32 * port_writes[w].beats;
      if (write_end > va_to_pa(a0) && write_first < va_to_pa(a0) + bytes &&
          (first_response == 0 || port_writes[w].done_cycle < first_response))
        first_response = port_writes[w].done_cycle;
    end
    if (first_response == 0 || load_answered >= first_response)
      tb_error($sformatf("%s: load answered at cycle %0d, store's first response at %0d", name,
                         load_answered, first_response));
    else waited++;
    if (reads_before_response(name, reads_before, writes_before, va_to_pa(a0),
                              va_to_pa(a0 + bytes - 1)) == 0) begin
      longint unsigned first_read = 0;
      for (int unsigned n = reads_before; n < port_reads.size(); n++)
      if (first_read == 0 || port_reads[n].valid_cycle < first_read)
        first_read = port_reads[n].valid_cycle;
      tb_note($sformatf("%s: load answered at cycle %0d, first write response at %0d, first read at %0d",
                        name, load_answered, first_response, first_read));
    end
    b_lat_min = 2;
    b_lat_max = 10;
    b_stall_pct = 10;
  end
  finish_with_dump();
  tb_note($sformatf("%0d of %0d loads answered while the store was unacknowledged", waited, rounds
          ));
endtask

// DR-14: a stream of unaligned vle32 loads, each starting in the last beat of the one
// before. The read of one such shared beat answers SLVERR (DECERR in odd rounds). The
// bytes of the failing read are left unwritten. Where the next load takes the beat from
// the earlier read instead of reading it again, its bytes in that beat are left unwritten
// too; where it reads the beat again, that read succeeds and its bytes are written. Each
// failing read is reported once with its address and code.
typedef struct {
  string name;
  int vd[4];
  longint unsigned va[4];
  logic [511:0] old[4];
  int fail;
  longint unsigned shared_pa;
  port_txn_t failing;
  int unsigned reads_of_beat;
} dr14_round_t;

function automatic void dr14_check_registers(dr14_round_t round);
  for (int i = 0; i < 4; i++) begin
    logic [511:0] seen = u_core.dumped_vreg(round.vd[i]);
    logic [511:0] wanted = u_core.model.get_vreg(round.vd[i]);
    for (int b = 0; b < 64; b++) begin
      longint unsigned pa = va_to_pa(round.va[i] + b);
      bit in_shared = (pa & ~64'h1f) == round.shared_pa;
      bit in_failing = port_txn_covers(round.failing, pa);
      bit unwritten = round.reads_of_beat == 1 &&
          (i == round.fail && in_failing || i == round.fail + 1 && in_shared);

      // Read twice: which load's read failed is not known, so either value is right there
      bit either = round.reads_of_beat > 1 && (i == round.fail || i == round.fail + 1) &&
          in_failing;
      if (unwritten || either && seen[8*b+:8] == round.old[i][8*b+:8])
        wanted[8*b+:8] = round.old[i][8*b+:8];
    end
    if (seen != wanted)
      tb_error($sformatf("%s: v%0d after load %0d: %h\n  expected %h", round.name, round.vd[i],
                         i, seen, wanted));
  end
endfunction

task automatic test_dr14(int unsigned rounds);
  int unsigned kept_taken = 0;
  dr14_round_t done[$];
  u_core.add_zero_prologue();
  fill_random(BUF_D, 2048);
  for (int r = 0; r < 32; r += 8) u_core.add(item_vec(enc_vlre(8, 32, r, XA), BUF_D + 64 * r));
  add_fence();
  run_part();
  add_vsetvli(32, 1, 16, 0, 0);

  // Six rounds of four loads each fill v8 to v31
  for (int round = 0; round < rounds && round < 6; round++) begin
    dr14_round_t record;
    longint unsigned start = BUF_A + 4096 * round + 256 * $urandom_range(0, 8) +
        4 * $urandom_range(1, 7);
    logic [1:0] code = round % 2 ? BV_AXI_RESP_DECERR : BV_AXI_RESP_SLVERR;
    int unsigned reads_before = port_reads.size();
    int unsigned reports_before = u_core.bus_errors.size();
    int unsigned failing_reads = 0;

    fill_random(start & ~64'hfff, 4096);
    record.fail = $urandom_range(0, 2);
    for (int i = 0; i < 4; i++) begin
      record.vd[i] = 8 + 4 * round + i;
      record.va[i] = start + 64 * i;
      record.old[i] = u_core.model.get_vreg(record.vd[i]);
      u_core.excuse_vreg(record.vd[i], '1);
    end
    record.shared_pa = va_to_pa((record.va[record.fail] + 63) & ~64'h1f);
    record.name = $sformatf("round %0d (beat %h between loads %0d and %0d)", round,
                            record.shared_pa, record.fail, record.fail + 1);
    read_error_beat[record.shared_pa] = code;
    for (int i = 0; i < 4; i++) u_core.add(item_vec(enc_vle(32, record.vd[i], XA), record.va[i]));
    add_fence();
    run_part();

    // The failing read and every read of the shared beat
    record.reads_of_beat = 0;
    for (int unsigned n = reads_before; n < port_reads.size(); n++) begin
      if (port_txn_covers(port_reads[n], record.shared_pa)) record.reads_of_beat++;
      if (port_reads[n].resp != 2'd0) begin
        record.failing = port_reads[n];
        failing_reads++;
      end
    end
    if (failing_reads != 1 || !port_txn_covers(record.failing, record.shared_pa)) begin
      tb_error($sformatf("%s: %0d failing reads at the ports, one of the shared beat expected",
                         record.name, failing_reads));
      continue;
    end
    if (record.reads_of_beat == 1) kept_taken++;
    done.push_back(record);

    // One report, of the failing read
    wait_cycles(20);
    if (u_core.bus_errors.size() != reports_before + 1)
      tb_error($sformatf("%s: %0d bus-error reports, one expected", record.name,
                         u_core.bus_errors.size() - reports_before));
    else if (u_core.bus_errors[reports_before].write ||
             u_core.bus_errors[reports_before].resp != code ||
             u_core.bus_errors[reports_before].addr != record.failing.addr ||
             u_core.bus_errors[reports_before].overflow)
      tb_error($sformatf(
               "%s: report write %0d resp %0d addr %h overflow %0d, expected read %0d at %h",
               record.name,
               u_core.bus_errors[reports_before].write,
               u_core.bus_errors[reports_before].resp,
               u_core.bus_errors[reports_before].addr,
               u_core.bus_errors[reports_before].overflow,
               code,
               record.failing.addr
               ));
    tb_note($sformatf("%s: failing read at %h of %0d beats, shared beat read %0d time%s",
                      record.name, record.failing.addr, record.failing.beats,
                      record.reads_of_beat, record.reads_of_beat == 1 ? ", kept beat taken" : "s"
                      ));
  end
  finish_with_dump();
  foreach (done[i]) dr14_check_registers(done[i]);
  if (kept_taken == 0)
    tb_error("no later load took the failing kept beat, the case never occurred");
  if (read_error_beat.size() != 0) tb_error("an injected read error was never used");
endtask

// A vle32 at LMUL 8 that faults at a random element of its second page, and work that
// the trap discards
function automatic void add_trap_program(int round);
  int unsigned element = $urandom_range(1, 127);
  longint unsigned source = FAR_BASE + round * 64'h10_000 + 4096 - 4 * element;
  longint unsigned target = FAR_BASE + round * 64'h10_000 + 64'h8000;
  fill_fp32(source, 128, 120, 134);
  fill_random(target, 512);
  fault_load[(source>>12)+1] = $urandom_range(1, 2);
  add_vsetvli(32, 8, 128);
  u_core.add(item_vec(enc_vle(32, 8, XA), source));
  u_core.add(item_vec(enc_opfvv(F6_VFADD, 16, 8, 8)));
  u_core.add(item_vec(enc_vse(32, 16, XB), target));
endfunction

// Waits for the next fault response, then until the unit and the memory are idle
task automatic wait_trap_idle(string round, int unsigned traps_before, output bit idle);
  int unsigned count = 0;
  wait (u_core.running);
  while (u_core.traps_fault == traps_before && u_core.running && count < 100000) begin
    @(posedge clk);
    count++;
  end
  if (u_core.traps_fault == traps_before) tb_error($sformatf("%s: no fault was taken", round));
  count = 0;
  while (!(bv_idle && u_mem.quiet()) && count < 5000) begin
    @(posedge clk);
    count++;
  end
  idle = bv_idle && u_mem.quiet();
  if (!idle)
    tb_error($sformatf("%s: bv_idle still low 5000 cycles after the fault response", round));
  if (disp_req_ready) tb_error($sformatf("%s: disp_req_ready high before the acknowledge", round));
endtask

// A bus reset alone in the trap window, while bv_idle is high. The window stays as it was:
// the request channel stays closed through the reset and until the acknowledge, which
// comes in the first cycle after the reset in odd rounds and later in even ones.
task automatic test_trap_bus_reset(int unsigned rounds);
  scramble_pages = 1;
  u_core.trap_ack_min = 0;
  u_core.trap_ack_max = 0;
  u_core.flush_after_fault_pct = 0;
  u_core.add_zero_prologue();
  run_part();
  for (int round = 0; round < rounds; round++) begin
    string name = $sformatf("round %0d", round);
    int unsigned traps_before = u_core.traps_fault;
    int unsigned reads_before;
    longint unsigned release_cycle;
    bit idle;
    add_trap_program(round);
    u_core.trap_ack_hold = 1;
    fork
      run_part();
    join_none
    wait_trap_idle(name, traps_before, idle);
    wait_cycles($urandom_range(0, 20));
    reads_before = port_reads.size();
    pulse_resets(0, 1, $urandom_range(2, 8));
    release_cycle = cycle;
    if (round % 2 == 0) wait_cycles($urandom_range(1, 40));
    if (disp_req_ready)
      tb_error($sformatf("%s: disp_req_ready high after the bus reset, before the acknowledge",
                         name));
    u_core.trap_ack_hold = 0;
    wait fork;
    if (port_reads.size() == reads_before)
      tb_error($sformatf("%s: the restarted load read nothing", name));
    else
      tb_note($sformatf("%s: bus reset released at cycle %0d, first read after it at %0d", name,
                        release_cycle, port_reads[reads_before].valid_cycle));
  end
  finish_with_dump();
  if (u_core.traps_fault != rounds)
    tb_error($sformatf("%0d faults taken, %0d injected", u_core.traps_fault, rounds));
endtask

// A unit reset in the trap window, alone (odd seeds) or with the bus reset (even seeds),
// while the core holds back the acknowledge. After it the request channel takes requests
// without any acknowledge, and an acknowledge pulse in the first cycle after the reset,
// outside any trap window, has no effect.
task automatic test_trap_unit_reset();
  bit idle;
  scramble_pages = 1;
  u_core.trap_ack_min = 0;
  u_core.trap_ack_max = 0;
  u_core.add_zero_prologue();
  run_part();
  add_trap_program(0);
  add_trap_program(1);
  u_core.trap_ack_hold = 1;
  fork
    run_part();
  join_none
  wait_trap_idle("unit reset", 0, idle);
  wait_cycles($urandom_range(0, 200));
  fork
    pulse_resets(1, seed % 2 == 0, $urandom_range(2, 6));
  join_none
  wait (!rst_n);
  wait (!u_core.running);
  u_core.trap_ack_hold = 0;
  u_core.trap_ack_min = 1;
  u_core.trap_ack_max = 6;
  u_core.stray_ack = 1;
  restart_after_unit_reset(FAR_BASE, 64'h20_000);
  if (u_core.stray_acks != 1) tb_error("the acknowledge after the reset was never sent");
endtask

// vmv.s.x and vfmv.s.f write element 0 whenever vstart < vl, also for 0 < vstart < vl, and
// leave every other byte of vd alone under an undisturbed tail. vstart >= vl writes nothing.
// The expected register comes from those rules alone, and the final check compares the
// unit and the reference model with it.
typedef struct {
  int vd;
  logic [511:0] wanted;
  string text;
} move_case_t;

task automatic test_scalar_move_vstart();
  move_case_t cases[$];
  int lmuls[7] = '{-8, -4, -2, 1, 2, 4, 8};
  u_core.add_zero_prologue();
  fill_random(BUF_A, 2048);
  for (int r = 0; r < 32; r += 8) u_core.add(item_vec(enc_vlre(8, 8, r, XA), BUF_A + 64 * r));
  run_part();

  for (int vd = 0; vd < 32; vd++) begin
    int widths[4] = '{8, 16, 32, 64};
    bit fp = vd % 2 == 1;
    int sew = fp ? widths[$urandom_range(1, 3)] : widths[$urandom_range(0, 3)];
    int lmul;
    int vlmax;
    int vl;
    int vstart;
    logic [63:0] scalar = {$urandom, $urandom};
    logic [63:0] element;
    move_case_t one;
    do lmul = lmuls[$urandom_range(0, 6)]; while (lmul < 0 && sew > 64 / -lmul);
    vlmax = lmul > 0 ? lmul * 512 / sew : 512 / sew / -lmul;
    vl = $urandom_range(2, vlmax);

    // Mostly inside (0, vl), some at vl - 1, at vl and past it
    case (vd % 8)
      6: vstart = vl - 1;
      7: vstart = vl + $urandom_range(0, 3);
      default: vstart = $urandom_range(1, vl - 1);
    endcase
    if (vstart > 511) vstart = 511;
    if (fp && sew < 64 && vd % 4 != 3) scalar = scalar | ~((64'd1 << sew) - 1);

    // Expected element: the low SEW bits, and for an FP value that is not NaN-boxed the
    // canonical NaN
    element = scalar;
    if (fp && sew < 64 && (scalar | ((64'd1 << sew) - 1)) != '1)
      element = sew == 16 ? 64'h7e00 : 64'h7fc0_0000;
    one.vd = vd;
    one.wanted = u_core.model.get_vreg(vd);
    if (vstart < vl)
      for (int b = 0; b < sew / 8; b++) one.wanted[8*b+:8] = element[8*b+:8];
    one.text = $sformatf("%s v%0d at SEW %0d LMUL %0d, vl %0d, vstart %0d, scalar %h",
                         fp ? "vfmv.s.f" : "vmv.s.x", vd, sew, lmul, vl, vstart, scalar);
    cases.push_back(one);
    add_vsetvli(sew, lmul, vl, 0, 0);
    u_core.add(item_vec(enc_opv(6'h10, fp ? C_FVF : C_MVX, vd, 0, XA), scalar, 0, 9'(vstart)));
  end
  finish_with_dump();
  foreach (cases[i]) begin
    logic [511:0] seen = u_core.dumped_vreg(cases[i].vd);
    logic [511:0] modeled = u_core.model.get_vreg(cases[i].vd);
    if (modeled != cases[i].wanted)
      tb_error($sformatf("%s: model %h\n  expected %h", cases[i].text, modeled, cases[i].wanted));
    if (seen != cases[i].wanted)
      tb_error($sformatf("%s: unit %h\n  expected %h", cases[i].text, seen, cases[i].wanted));
  end
endtask

// vrgatherei16.vv: vd may not overlap the vs2 group (SEW, LMUL) or the vs1 index group
// (EEW 16, EMUL = 16 / SEW x LMUL) in any register, even where the index group is wider
// than vd or holds it at its end
task automatic test_gatherei16_dest();
  legal_rejected = 0;
  u_core.add_zero_prologue();
  fill_random(BUF_A, 2048);
  for (int r = 0; r < 32; r += 8) u_core.add(item_vec(enc_vlre(8, 8, r, XA), BUF_A + 64 * r));

  // SEW 8, LMUL 1: the index group is two registers
  add_vsetvli(8, 1, 64, 0, 0);
  legal_case(enc_gatherei16(4, 8, 4), 0);
  legal_case(enc_gatherei16(5, 8, 4), 0);
  legal_case(enc_gatherei16(8, 8, 4), 0);
  legal_case(enc_gatherei16(6, 8, 4), 1);
  legal_case(enc_gatherei16(3, 8, 4), 1);

  // SEW 32, LMUL 2: the index is one register
  add_vsetvli(32, 2, 32, 0, 0);
  legal_case(enc_gatherei16(8, 12, 9), 0);
  legal_case(enc_gatherei16(8, 12, 8), 0);
  legal_case(enc_gatherei16(12, 12, 10), 0);
  legal_case(enc_gatherei16(8, 12, 10), 1);

  // SEW 64, LMUL 4: the index is one register, here the last one of vd
  add_vsetvli(64, 4, 32, 0, 0);
  legal_case(enc_gatherei16(8, 12, 11), 0);
  legal_case(enc_gatherei16(4, 4, 12), 0);
  legal_case(enc_gatherei16(8, 4, 12), 1);
  legal_case(enc_gatherei16(8, 4, 3), 1);

  // SEW 16, LMUL 2: one width, but vd still may not meet either source
  add_vsetvli(16, 2, 64, 0, 0);
  legal_case(enc_gatherei16(8, 8, 10), 0);
  legal_case(enc_gatherei16(8, 10, 8), 0);
  legal_case(enc_gatherei16(8, 10, 10), 1);

  // Work after the last trap, visible in the dump
  add_vsetvli(32, 1, 16, 0, 0);
  legal_case(enc_gatherei16(5, 9, 10), 1);
  u_core.add(item_vec(enc_vse(32, 5, XB), BUF_C));
  finish_with_dump();
  if (u_core.traps_illegal != legal_rejected)
    tb_error($sformatf("%0d illegal responses for %0d reserved gathers", u_core.traps_illegal,
                       legal_rejected));
  tb_note($sformatf("%0d reserved gathers answered illegal", legal_rejected));
endtask
