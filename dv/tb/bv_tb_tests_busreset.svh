// Top-level tests of the bus-side reset under traffic, of its overlap with the unit reset,
// and of the unit reset during a translation walk

// Load bytes whose outcome a bus reset decides: address, first register, byte count
typedef struct {
  longint unsigned va;
  int unsigned bytes;
  int first_reg;
} tracked_load_t;

typedef struct {
  longint unsigned va;
  int unsigned bytes;
} tracked_store_t;

typedef enum {
  OUTCOME_NEW,
  OUTCOME_OLD,
  OUTCOME_EITHER
} outcome_e;

tracked_load_t tracked_loads[$];
tracked_store_t tracked_stores[$];
logic [511:0] phase_vreg[32];
logic [7:0] phase_mem[longint unsigned];
int unsigned phase_reads;
int unsigned phase_lost;
int unsigned phase_reports;
int unsigned phase_busy_resets;

// Register bytes left to the outcome check, and store beats a bus reset took away
bit pending_byte[int unsigned][int unsigned];
bit lost_write_beat[longint unsigned];
bit lost_unknown_beats;
bit queued_writes_possible;

// The state that the phase's loads and stores start from. Every register byte is written
// by at most one load of the phase and every memory byte by at most one store.
function automatic void start_phase();
  for (int r = 0; r < 32; r++) phase_vreg[r] = u_core.model.get_vreg(r);
  phase_mem.delete();
  tracked_loads.delete();
  tracked_stores.delete();
  pending_byte.delete();
  lost_write_beat.delete();
  lost_unknown_beats = 0;
  queued_writes_possible = 1;
  phase_reads = port_reads.size();
  phase_lost = u_mem.lost.size();
  phase_reports = u_core.bus_errors.size();
  phase_busy_resets = u_mem.busy_bus_resets;
endfunction

function automatic void track_load(longint unsigned va, int unsigned bytes, int first_reg);
  tracked_loads.push_back('{va, bytes, first_reg});
endfunction

function automatic void track_store(longint unsigned va, int unsigned bytes);
  tracked_stores.push_back('{va, bytes});
  for (longint unsigned b = 0; b < bytes; b++) phase_mem[va_to_pa(va+b)] = vmem_read(va + b);
endfunction

// A load byte is written only when a read that returned all its beats served it. A byte
// that only a lost read could serve keeps its old value, whether its own beat came back
// before the reset or not, and so does a byte that no read served (its read was lost in
// the unit's queues). Where a finished read and a lost one both cover the beat, the load
// may have taken either, so either value is allowed.
function automatic outcome_e read_outcome(longint unsigned pa);
  longint unsigned beat = pa & ~64'h1f;
  bit served = 0;
  bit failed = 0;
  for (int n = phase_reads; n < port_reads.size(); n++)
  if (port_reads[n].done_cycle != 0 && port_txn_covers(port_reads[n], pa)) served = 1;
  for (int n = phase_lost; n < u_mem.lost.size(); n++) begin
    longint unsigned first = u_mem.lost[n].addr & ~64'h1f;
    if (!u_mem.lost[n].write && beat >= first && beat < first + 32 * u_mem.lost[n].beats)
      failed = 1;
  end
  if (!served) return OUTCOME_OLD;
  return failed ? OUTCOME_EITHER : OUTCOME_NEW;
endfunction

function automatic bit read_served_now(longint unsigned pa);
  for (int n = phase_reads; n < port_reads.size(); n++)
  if (port_reads[n].done_cycle != 0 && port_txn_covers(port_reads[n], pa)) return 1;
  return 0;
endfunction

// The unit's write queues may have held up to two more writes that never reached the
// port, taken before the reset or in the two cycles after it. They are the first blocks of
// the tracked stores that no beat was sent for, and each of them is either lost whole or
// sent whole after the reset.
task automatic note_queued_writes();
  int unsigned unstarted = 0;
  foreach (tracked_stores[i]) begin
    longint unsigned block = tracked_stores[i].va & ~64'hff;
    for (block = block; block < tracked_stores[i].va + tracked_stores[i].bytes && unstarted < 2;
         block += 256) begin
      longint unsigned first = block < tracked_stores[i].va ? tracked_stores[i].va : block;
      longint unsigned last = block + 256 < tracked_stores[i].va + tracked_stores[i].bytes ?
          block + 256 : tracked_stores[i].va + tracked_stores[i].bytes;
      bit untouched = 1;
      for (longint unsigned va = first; va < last; va++) begin
        longint unsigned pa = va_to_pa(va);
        if (!u_core.store_expect.exists(pa) || u_core.store_expect[pa].size() == 0 ||
            lost_write_beat.exists(pa & ~64'h1f))
          untouched = 0;
      end
      if (!untouched) continue;
      unstarted++;
      for (longint unsigned va = first; va < last; va++) begin
        longint unsigned pa = va_to_pa(va);
        lost_write_beat[pa&~64'h1f] = 1;
        excused_pa[pa] = 1;
        u_core.store_may_skip[pa] = 1;
      end
    end
  end
endtask

// Right after the bus reset falls: the bytes of tracked loads that no finished read served
// yet wait for the outcome check, and the write beats that the reset took away are free
task automatic note_bus_reset();
  int unsigned pending = 0;
  foreach (tracked_loads[i]) begin
    for (int unsigned b = 0; b < tracked_loads[i].bytes; b++) begin
      int reg_index = tracked_loads[i].first_reg + b / 64;
      if (!read_served_now(va_to_pa(tracked_loads[i].va + b))) begin
        pending_byte[reg_index][b%64] = 1;
        u_core.excuse_vreg(reg_index, 64'd1 << (b % 64));
        pending++;
      end
    end
  end
  for (int n = phase_lost; n < u_mem.lost.size(); n++) begin
    if (!u_mem.lost[n].write) continue;
    if (u_mem.lost[n].beats == 0) begin
      lost_unknown_beats = 1;
      tb_note($sformatf("bus reset: %0d write beats were taken ahead of their address",
                        u_mem.lost[n].beats_done));
      continue;
    end
    for (int unsigned k = 0; k < u_mem.lost[n].beats; k++) begin
      longint unsigned beat = (u_mem.lost[n].addr & ~64'h1f) + 32 * k;
      lost_write_beat[beat] = 1;
      for (int b = 0; b < 32; b++) begin
        excused_pa[beat+b] = 1;
        // A beat of a lost write is never sent after the reset
        if (u_mem.lost[n].at_port || k >= u_mem.lost[n].beats_done) begin
          u_core.store_may_skip[beat+b] = 1;
          u_core.store_expect.delete(beat + b);
        end
      end
    end
  end

  // The write queues see the reset two edges late and may take writes until then, so
  // the writes they lose are known three edges after the reset
  if (queued_writes_possible) begin
    fork
      begin
        wait_cycles(3);
        note_queued_writes();
      end
    join_none
  end
  tb_note($sformatf(
          "bus reset: %0d transactions lost, %0d tracked load bytes not yet served",
          u_mem.lost.size() - phase_lost,
          pending
          ));
endtask

// Reset the bus alone and record what it took away
task automatic bus_reset_now(int unsigned cycles);
  fork
    pulse_resets(0, 1, cycles);
  join_none
  wait (!axi_rst_n);
  #0.05;
  note_bus_reset();
endtask

// Memory bytes of the tracked stores: a write that the reset took away may or may not
// have reached memory, every other one must have
function automatic void check_store_outcomes();
  foreach (tracked_stores[i]) begin
    for (longint unsigned b = 0; b < tracked_stores[i].bytes; b++) begin
      longint unsigned va = tracked_stores[i].va + b;
      longint unsigned pa = va_to_pa(va);
      logic [7:0] seen = mem_read(pa);
      logic [7:0] stored = u_core.model.read_byte(va);
      if (!lost_write_beat.exists(pa & ~64'h1f) && !lost_unknown_beats) continue;
      if (seen != stored && seen != phase_mem[pa])
        tb_error($sformatf(
                 "memory va %h after a lost write: %h, stored %h, old %h", va, seen, stored,
                 phase_mem[pa]));
      u_core.model.write_byte(va, seen);
    end
  end
endfunction

// Register bytes of the tracked loads, after the final dump
function automatic void check_load_outcomes();
  int unsigned counts[3] = '{0, 0, 0};
  foreach (tracked_loads[i]) begin
    for (int unsigned b = 0; b < tracked_loads[i].bytes; b++) begin
      int reg_index = tracked_loads[i].first_reg + b / 64;
      int byte_index = b % 64;
      outcome_e outcome;
      logic [7:0] seen;
      logic [7:0] loaded;
      logic [7:0] old;
      if (!pending_byte.exists(reg_index) || !pending_byte[reg_index].exists(byte_index)) continue;
      outcome = read_outcome(va_to_pa(tracked_loads[i].va + b));
      counts[outcome]++;
      seen = u_core.dumped_vreg(reg_index)[8*byte_index+:8];
      loaded = u_core.model.get_vreg(reg_index)[8*byte_index+:8];
      old = phase_vreg[reg_index][8*byte_index+:8];
      if (outcome == OUTCOME_NEW && seen != loaded ||
          outcome == OUTCOME_OLD && seen != old ||
          outcome == OUTCOME_EITHER && seen != loaded && seen != old)
        tb_error($sformatf(
                 "v%0d byte %0d (va %h): %h, loaded %h, old %h, %s",
                 reg_index,
                 byte_index,
                 tracked_loads[i].va + b,
                 seen,
                 loaded,
                 old,
                 outcome == OUTCOME_NEW ? "read served it" :
                 outcome == OUTCOME_OLD ? "its read was lost" : "either may stand"
                 ));
    end
  end
  tb_note($sformatf(
          "load bytes after the bus reset: %0d written, %0d kept, %0d either",
          counts[OUTCOME_NEW],
          counts[OUTCOME_OLD],
          counts[OUTCOME_EITHER]
          ));
endfunction

// Rising edges from the fall of axi_rst_n to the first one that samples buserr_valid high
int unsigned report_edges;
bit report_watch;

initial begin
  report_edges = 0;
  report_watch = 0;
end

always @(negedge axi_rst_n) begin
  report_edges = 0;
  report_watch = rst_n && !buserr_valid;
end

always @(posedge clk) begin
  if (report_watch) begin
    report_edges++;
    if (buserr_valid || !rst_n || report_edges > 50) report_watch = 0;
  end
end

// One bus error (code 0, address 0) is reported for a bus reset that took transactions
// away, and none for one that found the ports quiet. Its valid rises at the fourth edge
// after the fall, so the fifth edge is the first to sample it high.
task automatic check_reset_reports();
  int unsigned wanted = u_mem.busy_bus_resets - phase_busy_resets;
  int unsigned taken;
  int unsigned count = 0;
  while (buserr_valid && count < 200) begin
    @(posedge clk);
    count++;
  end
  taken = u_core.bus_errors.size() - phase_reports;
  for (int i = phase_reports; i < u_core.bus_errors.size(); i++) begin
    tb_note($sformatf(
            "bus-error report: write %0d resp %0d addr %h overflow %0d",
            u_core.bus_errors[i].write,
            u_core.bus_errors[i].resp,
            u_core.bus_errors[i].addr,
            u_core.bus_errors[i].overflow
            ));
    if (u_core.bus_errors[i].write || u_core.bus_errors[i].resp != 0 ||
        u_core.bus_errors[i].addr != 0 || u_core.bus_errors[i].overflow)
      tb_error("a bus reset's report is not write 0, resp 0, addr 0 without overflow");
  end
  if (taken != wanted)
    tb_error($sformatf(
             "%0d bus-error reports after %0d bus resets with transactions lost", taken, wanted));
  if (wanted != 0 && report_edges != 5)
    tb_error($sformatf(
             "buserr_valid first sampled high at edge %0d after the bus reset fell, expected 5",
             report_edges));
endtask

// End of a phase: the program finishes and the unit goes idle without a unit reset, then
// the registers are dumped and every byte is checked
task automatic finish_bus_reset_phase();
  u_core.add_dump_epilogue();
  run_part();
  wait_quiet();
  check_reset_reports();
  check_store_outcomes();
  final_check(0);
  check_load_outcomes();
endtask

// Wait for a condition of the traffic, for at most LIMIT cycles
`define BV_WAIT_FOR(condition, limit, what) \
  begin \
    int unsigned waited = 0; \
    while (!(condition) && waited < (limit)) begin \
      @(posedge clk); \
      waited++; \
    end \
    if (!(condition)) tb_error($sformatf("%s: not reached in %0d cycles", what, limit)); \
  end

function automatic bit read_mid_burst();
  for (int i = 0; i < 32; i++)
  foreach (u_mem.reads_by_id[i][k])
  if (u_mem.reads_by_id[i][k].next_beat != 0) return 1;
  return 0;
endfunction

function automatic bit write_half_sent();
  return u_mem.writes_addr.size() != 0 && u_mem.writes_addr[0].beats_seen != 0 &&
      u_mem.writes_addr[0].beats_seen < u_mem.writes_addr[0].beats;
endfunction

function automatic bit vrf_writing();
  return |(vrf_wr_valid & vrf_wr_grant);
endfunction

function automatic void set_slow_bus();
  axi_lat_min = 30;
  axi_lat_max = 90;
  r_stall_pct = 40;
  ar_ready_pct = 100;
  aw_ready_pct = 100;
  w_ready_pct = 100;
  b_lat_min = 20;
  b_lat_max = 60;
  b_stall_pct = 0;
  rsp_ready_pct = 100;
endfunction

// Prologue: registers v8 to v31 from known data, v0 to v7 zero
task automatic bus_reset_prologue();
  u_core.add_zero_prologue();
  fill_random(BUF_A, 16384);
  fill_random(BUF_B, 16384);
  fill_random(BUF_C, 16384);
  fill_random(BUF_D, 8192);
  u_core.add(item_vec(enc_vlre(8, 64, 8, XA), BUF_D));
  u_core.add(item_vec(enc_vlre(8, 64, 16, XA), BUF_D + 2048));
  u_core.add(item_vec(enc_vlre(8, 64, 24, XA), BUF_D + 4096));
  add_fence();
  run_part();
  wait_quiet();
endtask

// After the reset: a load and a store of fresh data, checked against the model
task automatic bus_reset_after_traffic();
  add_vsetvli(32, 4, 64);
  u_core.add(item_vec(enc_vle(32, 4, XA), BUF_D + 6144));
  u_core.add(item_vec(enc_vse(32, 4, XB), BUF_C + 12288));
  add_fence();
  run_part();
endtask

// The bus resets while read data of one load returns mid-burst and an older load drains
// into the register file
task automatic test_reset_bus_drain();
  bus_reset_prologue();
  set_slow_bus();
  r_stall_pct = 60;
  start_phase();
  add_vsetvli(32, 8, 128);
  for (int n = 0; n < 3; n++) begin
    u_core.add(item_vec(enc_vle(32, 8 + 8 * n, XA), BUF_A + 512 * n));
    track_load(BUF_A + 512 * n, 512, 8 + 8 * n);
  end
  add_fence();
  fork
    run_part();
  join_none
  `BV_WAIT_FOR(read_mid_burst() && vrf_writing() && port_reads.size() > phase_reads + 4, 20000,
               "a read mid-burst while the register file is written")
  bus_reset_now($urandom_range(2, 8));
  wait fork;
  bus_reset_after_traffic();
  finish_bus_reset_phase();
endtask

// The bus resets with a write burst half sent, stores queued behind it and loads in flight
task automatic test_reset_bus_write();
  bus_reset_prologue();
  set_slow_bus();
  w_ready_pct = 30;
  start_phase();
  add_vsetvli(32, 4, 64);
  for (int n = 0; n < 4; n++) begin
    u_core.add(item_vec(enc_vse(32, 8 + 4 * n, XB), BUF_B + 256 * n));
    track_store(BUF_B + 256 * n, 256);
  end
  u_core.add(item_vec(enc_vle(32, 24, XA), BUF_A));
  u_core.add(item_vec(enc_vle(32, 28, XA), BUF_A + 256));
  track_load(BUF_A, 256, 24);
  track_load(BUF_A + 256, 256, 28);
  add_fence();
  fork
    run_part();
  join_none
  `BV_WAIT_FOR(write_half_sent() && u_mem.writes_outstanding != 0, 20000,
               "a write burst half sent")
  bus_reset_now($urandom_range(2, 8));
  w_ready_pct = 100;
  wait fork;
  bus_reset_after_traffic();
  finish_bus_reset_phase();
endtask

// The bus resets while a fence waits for write responses that the memory holds back
task automatic test_reset_bus_fence();
  bus_reset_prologue();
  set_slow_bus();
  start_phase();
  add_vsetvli(32, 8, 128);
  u_core.add(item_vec(enc_vle(32, 24, XA), BUF_A));
  track_load(BUF_A, 512, 24);
  for (int n = 0; n < 2; n++) begin
    u_core.add(item_vec(enc_vse(32, 8 + 8 * n, XB), BUF_B + 1024 * n));
    track_store(BUF_B + 1024 * n, 512);
  end
  add_fence();
  u_mem.hold_b = 1;
  fork
    run_part();
  join_none
  `BV_WAIT_FOR(fence_valid && u_mem.bresp_queue.size() >= 2, 20000,
               "a fence waiting for write responses")
  wait_cycles($urandom_range(0, 20));
  bus_reset_now($urandom_range(2, 8));
  u_mem.hold_b = 0;
  wait fork;
  bus_reset_after_traffic();
  finish_bus_reset_phase();
endtask

// The bus resets while a store to the bytes of an older load waits for the load's data.
// The store may not be issued before that data returns, so it cannot have been lost in
// the write queues and must reach memory after the reset.
task automatic test_reset_bus_store_held();
  bit early_write = 0;
  int unsigned answered;
  bus_reset_prologue();
  set_slow_bus();
  axi_lat_min = 150;
  axi_lat_max = 250;
  start_phase();
  add_vsetvli(32, 4, 64);
  u_core.add(item_vec(enc_vle(32, 24, XA), BUF_C));
  track_load(BUF_C, 256, 24);
  u_core.add(item_vec(enc_vse(32, 8, XB), BUF_C));
  track_store(BUF_C, 256);
  add_fence();
  answered = u_core.responses;
  fork
    run_part();
  join_none
  `BV_WAIT_FOR(u_core.responses >= answered + 3 && u_mem.any_read_outstanding() &&
               !read_served_now(va_to_pa(BUF_C)), 20000,
               "a store answered behind a load still reading its bytes")
  wait_cycles($urandom_range(5, 40));
  for (int n = 0; n < port_writes.size(); n++)
  if (port_writes[n].addr >= va_to_pa(BUF_C) && port_writes[n].addr < va_to_pa(BUF_C) + 256)
    early_write = 1;
  if (early_write) tb_error("the store was written before the older load read its bytes");
  if (!u_mem.any_read_outstanding()) tb_error("the load's reads returned before the reset");
  queued_writes_possible = 0;
  bus_reset_now($urandom_range(2, 8));
  wait fork;
  finish_bus_reset_phase();
endtask

// The bus resets while the answer to a fault-only-first load (TRAP 0) or a faulting load
// (TRAP 1) waits at the response port, with an older load's reads outstanding
task automatic test_reset_bus_answer(bit trap);
  longint unsigned source = BUF_C + 4096 - 256;
  int unsigned answered;
  bus_reset_prologue();
  set_slow_bus();
  axi_lat_min = 100;
  axi_lat_max = 200;
  xlt_lat_min = 10;
  xlt_lat_max = 30;
  start_phase();
  add_vsetvli(32, 8, 128);
  u_core.add(item_vec(enc_vle(32, 8, XA), BUF_A));
  track_load(BUF_A, 512, 8);
  u_core.add(item_vec(trap ? enc_vle(32, 16, XA) : enc_vleff(32, 16, XA), source));
  track_load(source, 512, 16);
  u_core.add(item_vec(enc_vle(32, 24, XA), BUF_A + 1024));
  track_load(BUF_A + 1024, 512, 24);
  add_fence();
  fault_load[(source>>12)+1] = 1;
  answered = u_core.responses;
  fork
    run_part();
  join_none
  `BV_WAIT_FOR(u_core.responses >= answered + 2, 20000, "the older load answered")
  rsp_ready_pct = 0;
  `BV_WAIT_FOR(disp_rsp_valid && u_mem.any_read_outstanding(), 20000,
               "an answer waiting at the response port with reads outstanding")
  wait_cycles($urandom_range(1, 10));
  bus_reset_now($urandom_range(2, 8));
  wait_cycles($urandom_range(0, 10));
  rsp_ready_pct = 100;
  wait fork;
  if (trap ? u_core.traps_fault != 1 : u_core.trims != 1)
    tb_error($sformatf("%0d traps and %0d trims, expected one %s", u_core.traps_fault,
                       u_core.trims, trap ? "trap" : "trim"));
  repair_page((source >> 12) + 1);
  bus_reset_after_traffic();
  finish_bus_reset_phase();
endtask

// An unaligned unit-stride stream: every load starts in the last beat of the one before.
// The bus resets while the read of such a shared beat is outstanding, after the load that
// would take it from the kept beat has been answered.
function automatic bit shared_beat_outstanding(longint unsigned first, int unsigned loads);
  for (int i = 0; i < 32; i++) begin
    foreach (u_mem.reads_by_id[i][k]) begin
      longint unsigned start = u_mem.reads_by_id[i][k].addr & ~64'h1f;
      longint unsigned last = start + 32 * (u_mem.reads_by_id[i][k].beats - 1);
      for (int n = 1; n < loads; n++)
      if (((va_to_pa(first + 64 * n)) & ~64'h1f) == last) return 1;
    end
  end
  return 0;
endfunction

task automatic test_reset_bus_kept_beat();
  longint unsigned first = BUF_A + 4 * $urandom_range(1, 7);
  int unsigned loads = 20;
  int unsigned answered;
  bus_reset_prologue();
  set_slow_bus();
  axi_lat_min = 60;
  axi_lat_max = 160;
  start_phase();
  add_vsetvli(32, 1, 16);
  for (int n = 0; n < loads; n++) begin
    u_core.add(item_vec(enc_vle(32, 8 + n, XA), first + 64 * n));
    track_load(first + 64 * n, 64, 8 + n);
  end
  answered = u_core.responses;
  run_part();
  `BV_WAIT_FOR(shared_beat_outstanding(first, loads), 20000,
               "the read of a shared beat outstanding after every load was answered")
  if (u_core.responses != answered + 1 + loads) tb_error("a load of the stream was not answered");
  bus_reset_now($urandom_range(2, 8));
  wait fork;

  // The stream goes on without a fence, from the last beat of the last load. The reset
  // dropped the kept beat, so these loads hold memory's bytes like any other.
  for (int n = 0; n < 2; n++) begin
    u_core.add(item_vec(enc_vle(32, 28 + n, XA), first + 64 * (loads + n)));
  end
  add_fence();
  run_part();
  finish_bus_reset_phase();
endtask

// Loads and a store wait through a bus reset that took reads and writes away. The
// trackers leave reset at the second edge that samples axi_rst_n high and raise rready
// at the third, so the fourth edge is the first to sample it. They take the first waiting
// request at the fourth edge and present it from then on, so the fifth is the first to
// sample it. The memory answers with no latency, so the first read's data returns while
// the next requests go out.
task automatic test_reset_bus_first_cycle();
  int unsigned edges = 0;
  int unsigned first_ar = 0;
  int unsigned first_aw = 0;
  int unsigned first_rready = 0;
  int unsigned reads_before;
  bus_reset_prologue();
  set_slow_bus();
  start_phase();
  add_vsetvli(32, 8, 128);
  u_core.add(item_vec(enc_vle(32, 8, XA), BUF_A));
  track_load(BUF_A, 512, 8);
  u_core.add(item_vec(enc_vse(32, 16, XB), BUF_B));
  track_store(BUF_B, 512);
  run_part();
  `BV_WAIT_FOR(u_mem.any_read_outstanding() && u_mem.writes_outstanding != 0, 20000,
               "reads and writes outstanding")
  bus_reset_now(60);

  // New work reaches the trackers while the bus is still in reset
  axi_lat_min = 0;
  axi_lat_max = 0;
  r_stall_pct = 0;
  b_lat_min = 0;
  b_lat_max = 0;
  add_vsetvli(32, 4, 64);
  u_core.add(item_vec(enc_vle(32, 24, XA), BUF_A + 2048));
  u_core.add(item_vec(enc_vle(32, 28, XA), BUF_A + 2304));
  u_core.add(item_vec(enc_vse(32, 20, XB), BUF_B + 2048));
  add_fence();
  reads_before = port_reads.size();
  fork
    run_part();
  join_none
  if (!axi_rst_n) begin
    wait (axi_rst_n);
    while ((first_ar == 0 || first_aw == 0 || first_rready == 0) && edges < 200) begin
      @(posedge clk);
      edges++;
      if (axi_arvalid && first_ar == 0) first_ar = edges;
      if (axi_awvalid && first_aw == 0) first_aw = edges;
      if (axi_rready && first_rready == 0) first_rready = edges;
    end
    tb_note($sformatf(
            "edges after the release that first sample rready %0d, a read request %0d, a write request %0d",
            first_rready,
            first_ar,
            first_aw
            ));
    if (first_rready != 4)
      tb_error($sformatf("axi_rready first sampled high at edge %0d after the release, expected 4",
                         first_rready));
    if (first_ar != 5)
      tb_error($sformatf(
               "the waiting read request first sampled at edge %0d after the release, expected 5",
               first_ar));
  end else begin
    tb_error("the bus reset ended before the new loads were answered");
  end
  wait fork;
  if (port_reads.size() < reads_before + 2) tb_error("the new loads issued no reads");
  finish_bus_reset_phase();
endtask

// Both resets overlap in a copy with reads and writes outstanding: the bus reset first
// (UNIT_FIRST 0) or the unit reset first, each released in a random order. A new program
// starts in the first cycle after both have ended.
task automatic test_reset_overlap(bit unit_first);
  int unsigned gap = $urandom_range(1, 6);
  int unsigned hold = $urandom_range(2, 8);
  bit same_order = $urandom_range(0, 1);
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
  wait_cycles($urandom_range(200, 600));
  `BV_WAIT_FOR(u_mem.any_read_outstanding() && u_mem.writes_outstanding != 0, 20000,
               "reads and writes outstanding")
  tb_note($sformatf("%s reset first, gap %0d, hold %0d, released %s", unit_first ? "unit" : "bus",
                    gap, hold, same_order ? "in the same order" : "in reverse order"));
  fork
    begin
      #0.3;
      if (unit_first) rst_n = 1'b0;
      else axi_rst_n = 1'b0;
      wait_cycles(gap);
      #0.3;
      if (unit_first) axi_rst_n = 1'b0;
      else rst_n = 1'b0;
      wait_cycles(hold);
      #0.6;
      if (unit_first == same_order) rst_n = 1'b1;
      else axi_rst_n = 1'b1;
      wait_cycles($urandom_range(1, 4));
      #0.6;
      rst_n = 1'b1;
      axi_rst_n = 1'b1;
    end
  join_none
  wait (!rst_n);
  wait (!u_core.running);
  restart_after_unit_reset(BUF_B, 16384);
endtask

// The copy through v8 after a bus reset. A load byte that no returned read served keeps
// the value v8 held before, and the store of that iteration writes that value. A store
// byte whose write the reset took away may also keep its old value in memory.
function automatic void check_copy_outcome(int unsigned iterations);
  logic [7:0] held[512][$];
  int unsigned kept = 0;
  int unsigned either = 0;
  for (int b = 0; b < 512; b++) held[b] = '{phase_vreg[8+b/64][8*(b%64)+:8]};
  for (int unsigned i = 0; i < iterations; i++) begin
    for (int b = 0; b < 512; b++) begin
      longint unsigned source = BUF_A + 512 * i + b;
      longint unsigned target = BUF_B + 512 * i + b;
      longint unsigned pa = va_to_pa(target);
      logic [7:0] loaded = vmem_read(source);
      logic [7:0] seen = mem_read(pa);
      bit allowed = 0;
      case (read_outcome(va_to_pa(source)))
        OUTCOME_NEW: held[b] = '{loaded};
        OUTCOME_EITHER: begin
          held[b].push_back(loaded);
          either++;
        end
        default: kept++;
      endcase
      foreach (held[b][k]) allowed |= seen == held[b][k];
      if ((lost_write_beat.exists(pa & ~64'h1f) || lost_unknown_beats) && seen == phase_mem[pa])
        allowed = 1;
      if (!allowed)
        tb_error($sformatf(
                 "copy %0d byte %0d (va %h): %h, the load's value %h, %0d values allowed",
                 i,
                 b,
                 target,
                 seen,
                 loaded,
                 held[b].size()
                 ));
      u_core.model.write_byte(target, seen);
    end
  end
  tb_note($sformatf("copy after the bus reset: %0d load bytes kept, %0d either", kept, either));
  for (int b = 0; b < 512; b++) begin
    logic [7:0] seen = u_core.dumped_vreg(8 + b / 64)[8*(b%64)+:8];
    bit allowed = 0;
    foreach (held[b][k]) allowed |= seen == held[b][k];
    if (!allowed) tb_error($sformatf("v%0d byte %0d after the copy: %h", 8 + b / 64, b % 64, seen));
  end
endfunction

// Bus reset alone in a copy with reads and writes outstanding. The lost reads and writes
// end as bus errors, the copy completes and the unit goes idle without a unit reset.
// With AR_WAITING the memory stops taking read requests first, so that one waits at the
// read address port when the reset comes.
task automatic test_reset_bus_busy(bit ar_waiting = 1'b0);
  int unsigned reads_open = 0;
  int unsigned writes_open;
  int unsigned reads_before;
  int unsigned writes_before;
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

  // Reads and writes both owed by the interconnect
  `BV_WAIT_FOR(u_mem.any_read_outstanding() && u_mem.writes_outstanding != 0, 20000,
               "reads and writes outstanding")
  wait_cycles($urandom_range(0, 3));

  // A read request held at the port
  if (ar_waiting) begin
    ar_ready_pct = 0;
    wait_cycles(2);
    `BV_WAIT_FOR(axi_arvalid, 2000, "a read request at the port")
    wait_cycles($urandom_range(1, 4));
    if (!axi_arvalid) tb_error("bus reset with a read request waiting: no read request came");
  end
  foreach (port_reads_by_id[id]) reads_open += port_reads_by_id[id].size();
  writes_open = port_writes.size() - port_write_next;
  if (reads_open == 0 || writes_open == 0 || bv_idle)
    tb_error($sformatf(
             "bus reset with %0d reads and %0d writes open, bv_idle %0d: not under traffic",
             reads_open,
             writes_open,
             bv_idle
             ));
  reads_before  = port_reads.size();
  writes_before = port_writes.size();

  // Every byte of v8 and of the copy's target now waits for the outcome check
  for (int r = 8; r < 16; r++) u_core.excuse_vreg(r, '1);
  for (int unsigned b = 0; b < 16384; b++) excused_pa[va_to_pa(BUF_B+b)] = 1;
  bus_reset_now($urandom_range(2, 8));
  ar_ready_pct = 100;
  wait fork;
  tb_note($sformatf(
          "bus reset with %0d reads and %0d writes open, then %0d reads and %0d writes issued",
          reads_open,
          writes_open,
          port_reads.size() - reads_before,
          port_writes.size() - writes_before
          ));

  u_core.add_dump_epilogue();
  run_part();
  wait_quiet();
  check_reset_reports();
  check_copy_outcome(32);
  final_check(0);
endtask

// rst_n alone while the TLB walks for the page of a vle32.v (page A, 60 to 100 cycles).
// The walk goes on through the reset and is answered after the release. In odd seeds the
// core sends whole-register loads from page C and a vse32.v to page B at the release, and
// none of their translation requests may go out before the answer of page A has arrived.
// In even seeds the core waits for that answer, and bv_idle must stay low until it comes.
// Every access must reach its own page's frame, as the reference model checks.
task automatic test_reset_unit_xlt_owed();
  longint unsigned page_a = BUF_A + 4096 * $urandom_range(1, 7);
  longint unsigned page_b = BUF_B + 4096 * $urandom_range(1, 7);
  longint unsigned page_c = BUF_C + 4096 * $urandom_range(1, 7);
  int unsigned across = u_tlb.answers_across_reset;
  bit wait_for_answer = seed % 2 == 0;
  bit started = !wait_for_answer;
  longint unsigned release_at;
  longint unsigned answer_at = 0;
  longint unsigned request_at = 0;
  scramble_pages = 1;
  u_core.add_zero_prologue();
  fill_random(page_a, 4096);
  fill_random(page_b, 4096);
  fill_random(page_c, 4096);
  run_part();
  wait_quiet();

  // The load whose walk the reset meets
  xlt_ready_pct = 100;
  xlt_lat_min = 60;
  xlt_lat_max = 100;
  add_vsetvli(32, 1, 16);
  u_core.add(item_vec(enc_vle(32, 8, XA), page_a + 64 * $urandom_range(0, 60)));
  fork
    run_part();
  join_none
  `BV_WAIT_FOR(u_tlb.walks.size() != 0 && u_tlb.request_vpn == page_a >> 12, 2000,
               "the walk of page A")
  wait_cycles($urandom_range(1, 10));
  fork
    pulse_resets(1, 0, $urandom_range(1, 4));
  join_none
  wait (!rst_n);
  wait (!u_core.running);
  xlt_lat_min = 1;
  xlt_lat_max = 4;
  u_core.check_flags_at_reset();
  u_core.model_fflags = u_core.dut_fflags;
  u_core.model_vxsat = u_core.dut_vxsat;
  u_core.unit_reset_state();
  u_core.program_items.delete();

  // Loads from page C, a store to page B, and page A again
  u_core.add(item_vec(enc_vlre(8, 32, 16, XA), page_c + 64 * $urandom_range(0, 8)));
  u_core.add(item_vec(enc_vlre(1, 32, 9, XA), page_c + 2048));
  add_vsetvli(32, 1, 16);
  u_core.add(item_vec(enc_vse(32, 16 + $urandom_range(0, 7), XB),
                      page_b + 64 * $urandom_range(0, 60)));
  u_core.add(item_vec(enc_vle(32, 10, XA), page_a + 64 * $urandom_range(0, 60)));
  if (!wait_for_answer) begin
    fork
      run_part();
    join_none
  end
  wait (rst_n);
  release_at = cycle;
  if (u_tlb.walks.size() == 0) tb_error("the walk of page A ended before the reset did");

  // Sampled between edges, so a transfer is seen before the edge that takes it
  for (int unsigned n = 0; n < 2000 && (answer_at == 0 || request_at == 0); n++) begin
    @(negedge clk);
    if (answer_at == 0) begin
      if (bv_idle) tb_error("bv_idle is high while the answer of page A is owed");
      if (xlt_rsp_valid) answer_at = cycle;
    end
    if (request_at == 0 && xlt_req_valid && xlt_req_ready) request_at = cycle;
    if (answer_at != 0 && !started) begin
      // Nothing else is in flight, so the unit goes idle once the answer is taken
      @(negedge clk);
      if (!bv_idle) tb_error("bv_idle is low after the answer of page A");
      started = 1;
      fork
        run_part();
      join_none
    end
  end
  tb_note($sformatf("answer of page A %0d cycles, next request %0d cycles after the release",
                    answer_at - release_at, request_at - release_at));
  if (answer_at == 0 || request_at == 0) tb_error("no answer of page A or no later request");
  else if (request_at <= answer_at)
    tb_error("a translation request went out while page A's answer was owed");
  if (u_tlb.answers_across_reset != across + 1)
    tb_error("the walk of page A was not answered after the reset");
  wait fork;
  finish_with_dump();
endtask

`undef BV_WAIT_FOR
