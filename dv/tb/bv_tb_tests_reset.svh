// Top-level tests of resets at every cycle offset around AXI transfers, of the first
// access after each reset and of a unit reset during a translation walk

// Shortest reset pulse that the specification allows, in rising edges of clk that sample
// the input low
localparam int unsigned RESET_PULSE_MIN = 3;

localparam longint unsigned SWEEP_BASE = 64'h0080_0000;
localparam longint unsigned SWEEP_AREA = 64'h1_0000;

// Areas of one sweep round: the old traffic's source and target, the first store after
// the reset, the load after it and its store, and fresh register data
localparam longint unsigned SWEEP_OLD_SOURCE = 64'h0000;
localparam longint unsigned SWEEP_OLD_TARGET = 64'h2000;
localparam longint unsigned SWEEP_FIRST_STORE = 64'h4000;
localparam longint unsigned SWEEP_NEW_SOURCE = 64'h6000;
localparam longint unsigned SWEEP_NEW_TARGET = 64'h8000;
localparam longint unsigned SWEEP_FRESH = 64'ha000;

typedef enum {
  SWEEP_AR,
  SWEEP_AW,
  SWEEP_W
} sweep_kind_e;

// Rising edges counted from power-on. While SWEEP_WATCH is set, the next transfer of the
// swept channel records its edge and clears it. While EDGE_TRANSFER_WATCH is set, the
// edges of every R and B transfer are kept.
longint unsigned sweep_edge;
longint unsigned sweep_transfer_edge;
sweep_kind_e sweep_kind;
bit sweep_watch;
longint unsigned edge_r_transfers[$];
longint unsigned edge_b_transfers[$];
bit edge_transfer_watch;

// Translation requests taken and not yet answered, seen at the port. A TLB is reset with
// the unit only at an edge that samples both resets low. With XLT_ORDER_WATCH set, a
// request taken while an answer is owed is an error.
int unsigned xlt_open;
longint unsigned xlt_take_edge;
longint unsigned xlt_take_vpn;
longint unsigned xlt_answer_edge;
bit xlt_order_watch;

initial begin
  sweep_edge = 0;
  sweep_transfer_edge = 0;
  sweep_kind = SWEEP_AR;
  sweep_watch = 0;
  edge_transfer_watch = 0;
  xlt_open = 0;
  xlt_take_edge = 0;
  xlt_take_vpn = 0;
  xlt_answer_edge = 0;
  xlt_order_watch = 0;
end

always @(posedge clk) begin
  bit transfer;
  sweep_edge++;
  if (!rst_n && !axi_rst_n) begin
    xlt_open = 0;
  end else begin
    if (xlt_rsp_valid) begin
      if (xlt_open == 0) tb_error("xlt: an answer with no request owed");
      else xlt_open--;
      xlt_answer_edge = sweep_edge;
    end
    if (xlt_req_valid && xlt_req_ready) begin
      if (xlt_order_watch && xlt_open != 0)
        tb_error($sformatf(
                 "xlt: request for vpn %h taken while the answer to vpn %h is owed",
                 xlt_req_vpn,
                 xlt_take_vpn
                 ));
      xlt_open++;
      xlt_take_edge = sweep_edge;
      xlt_take_vpn  = xlt_req_vpn;
    end
  end
  if (edge_transfer_watch && axi_rvalid && axi_rready) edge_r_transfers.push_back(sweep_edge);
  if (edge_transfer_watch && axi_bvalid && axi_bready) edge_b_transfers.push_back(sweep_edge);
  case (sweep_kind)
    SWEEP_AR: transfer = axi_arvalid && axi_arready;
    SWEEP_AW: transfer = axi_awvalid && axi_awready;
    default:  transfer = axi_wvalid && axi_wready;
  endcase
  if (sweep_watch && transfer) begin
    sweep_transfer_edge = sweep_edge;
    sweep_watch = 0;
  end
end

// The edge count, read between edges, and the time of an edge
function automatic longint unsigned edge_now();
  return sweep_edge;
endfunction

function automatic realtime edge_time(longint unsigned edge_index);
  return 1.25 + 2.5 * (edge_index - 1);
endfunction

// Fall of rst_n (UNIT) and axi_rst_n (BUS) LEAD ns ahead of edge FALL_EDGE, held for
// HOLD edges and released 0.6 ns after the last of them
task automatic reset_before_edge(bit unit, bit bus, longint unsigned fall_edge, real lead,
                                 int unsigned hold);
  if (edge_time(fall_edge) - lead <= $realtime) begin
    tb_error($sformatf(
             "testbench: reset asked %0.2f ns before edge %0d, which is past", lead, fall_edge));
    return;
  end
  #(edge_time(fall_edge) - lead - $realtime);
  if (unit) rst_n = 1'b0;
  if (bus) axi_rst_n = 1'b0;
  wait_cycles(hold);
  #0.6;
  if (unit) rst_n = 1'b1;
  if (bus) axi_rst_n = 1'b1;
endtask

// One of two strings, without the padding that a conditional operator gives literals
function automatic string pick(bit condition, string when_true, string when_false);
  return condition ? when_true : when_false;
endfunction

// A fall anywhere in the cycle, sometimes within 40 ps of the edge
function automatic real random_fall_lead();
  return $urandom_range(0, 3) == 0 ? 0.04 : 0.05 + 0.01 * $urandom_range(0, 230);
endfunction

function automatic int unsigned random_pulse();
  return $urandom_range(RESET_PULSE_MIN, RESET_PULSE_MIN + 3);
endfunction

// Reads of one beat at the port since read record FIRST
function automatic int unsigned beat_reads(longint unsigned beat_pa, int unsigned first);
  int unsigned count = 0;
  for (int n = first; n < port_reads.size(); n++)
  if (port_txn_covers(port_reads[n], beat_pa)) count++;
  return count;
endfunction

function automatic int unsigned beat_writes(longint unsigned beat_pa, int unsigned first);
  int unsigned count = 0;
  for (int n = first; n < port_writes.size(); n++)
  if (port_txn_covers(port_writes[n], beat_pa)) count++;
  return count;
endfunction

// Every beat of the VA range read (or written) exactly EXACT times, or at most once when
// EXACT is 0
function automatic void check_beat_counts(string what, bit write, longint unsigned va,
                                          int unsigned bytes, int unsigned first,
                                          int unsigned exact);
  for (longint unsigned beat = va & ~64'h1f; beat < va + bytes; beat += 32) begin
    int unsigned count = write ? beat_writes(
        va_to_pa(beat), first
    ) : beat_reads(
        va_to_pa(beat), first
    );
    if (exact != 0 ? count != exact : count > 1)
      tb_error($sformatf(
               "%s: the beat at va %h was %s %0d times",
               what,
               beat,
               pick(
                   write, "written", "read"
               ),
               count
               ));
  end
endfunction

// After a unit reset: the first store goes out before any load, then a load of fresh
// data and its store, and every register is written again. Stores of the abandoned work
// may or may not have reached their target. With FENCE_FIRST the core raises a fence
// before the first request.
longint unsigned restart_first_target;
longint unsigned restart_new_source;
longint unsigned restart_new_target;
int unsigned restart_first_vl;
int unsigned restart_reads;
int unsigned restart_writes;

function automatic void restart_program(longint unsigned area, bit fence_first = 0);
  restart_first_vl = $urandom_range(1, 128);
  restart_first_target = area + SWEEP_FIRST_STORE + 4 * $urandom_range(0, 255);
  restart_new_source = area + SWEEP_NEW_SOURCE + 4 * $urandom_range(0, 255);
  restart_new_target = area + SWEEP_NEW_TARGET + 4 * $urandom_range(0, 255);
  u_core.check_flags_at_reset();
  u_core.model_fflags = u_core.dut_fflags;
  u_core.model_vxsat  = u_core.dut_vxsat;
  u_core.unit_reset_state();
  u_core.forget_store_checks();

  // Writes matched up to now belong to the abandoned work, and the memory marks every
  // later write of an old burst, so the new stores are checked byte by byte from here
  observed_writes.delete();
  u_core.ignore_writes = 0;
  u_core.program_items.delete();

  if (fence_first) add_fence();
  add_vsetvli(32, 8, 128);
  u_core.add(item_vec(enc_opv(6'b010100, 3'b010, 16, 0, 17)));
  u_core.add(item_vec(enc_opv(6'b000000, 3'b100, 16, 16, XA), {$urandom, $urandom}));
  add_vsetvli(32, 8, restart_first_vl);
  u_core.add(item_vec(enc_vse(32, 16, XB), restart_first_target));
  add_vsetvli(32, 8, 128);
  u_core.add(item_vec(enc_vle(32, 24, XA), restart_new_source));
  u_core.add(item_vec(enc_vse(32, 24, XB), restart_new_target));
  u_core.add(item_vec(enc_vlre(8, 32, 8, XA), area + SWEEP_FRESH));
  u_core.add(item_vec(enc_vlre(8, 8, 0, XA), u_core.ZERO_BASE));
  add_fence();
  restart_reads  = port_reads.size();
  restart_writes = port_writes.size();
endfunction

// The old target area before a round, and the bytes that the round's abandoned stores
// would write there
logic [7:0] old_target_before[longint unsigned];
logic [7:0] old_target_stored[longint unsigned];

function automatic void start_old_stores(longint unsigned area);
  old_target_before.delete();
  old_target_stored.delete();
  for (longint unsigned b = 0; b < 4096; b++)
  old_target_before[area+SWEEP_OLD_TARGET+b] = vmem_read(area + SWEEP_OLD_TARGET + b);
endfunction

// A store of the old work: register group FIRST_REG as the model holds it now, or with
// FROM_VA the bytes found there (the data of a load before it)
function automatic void note_old_store(longint unsigned va, int unsigned bytes, int first_reg,
                                       longint unsigned from_va = 0);
  for (int unsigned b = 0; b < bytes; b++)
  old_target_stored[va+b] = from_va != 0 ? vmem_read(from_va + b) :
      u_core.model.get_vreg(first_reg + b / 64) [8*(b%64)+:8];
endfunction

// Each byte of the old target area holds its old value or the value an abandoned store
// writes to it, then the model takes what memory holds
function automatic void check_old_stores(longint unsigned area);
  int unsigned wrong = 0;
  int unsigned stored = 0;
  for (longint unsigned b = 0; b < 4096; b++) begin
    longint unsigned va = area + SWEEP_OLD_TARGET + b;
    logic [7:0] seen = vmem_read(va);
    bit allowed = seen == old_target_before[va];
    if (old_target_stored.exists(va) && seen == old_target_stored[va] && !allowed) stored++;
    if (old_target_stored.exists(va)) allowed |= seen == old_target_stored[va];
    if (!allowed) begin
      if (wrong < 4)
        tb_error($sformatf(
                 "va %h after the abandoned stores: %h, old %h%s",
                 va,
                 seen,
                 old_target_before[va],
                 old_target_stored.exists(
                     va
                 ) ? $sformatf(
                     ", stored %h", old_target_stored[va]
                 ) : ", no store"
                 ));
      wrong++;
    end
  end
  if (wrong != 0) tb_error($sformatf("%0d bytes of the abandoned stores' area wrong", wrong));
  tb_note(
      $sformatf(
      "%0d of %0d bytes of the abandoned stores reached memory", stored, old_target_stored.size()));
  u_core.adopt_memory(area + SWEEP_OLD_TARGET, 4096);
endfunction

// Each old read and write went out at most once, each beat of the new work exactly once,
// and the registers and memory match the model
task automatic restart_check(longint unsigned area, int unsigned reads_mark,
                             int unsigned writes_mark);
  wait_quiet();
  check_beat_counts("old load", 0, area + SWEEP_OLD_SOURCE, 2048, reads_mark, 0);
  check_beat_counts("old store", 1, area + SWEEP_OLD_TARGET, 2048, writes_mark, 0);
  check_beat_counts("first store after the reset", 0, restart_first_target, 4 * restart_first_vl,
                    restart_reads, 0);
  check_beat_counts("first store after the reset", 1, restart_first_target, 4 * restart_first_vl,
                    restart_writes, 1);
  check_beat_counts("load after the reset", 0, restart_new_source, 512, restart_reads, 1);
  check_beat_counts("store after the reset", 1, restart_new_target, 512, restart_writes, 1);
  check_old_stores(area);
  finish_with_dump();
  u_core.program_items.delete();
endtask

task automatic sweep_restart(longint unsigned area, int unsigned reads_mark,
                             int unsigned writes_mark);
  restart_program(area);
  run_part();
  restart_check(area, reads_mark, writes_mark);
endtask

// rst_n falls at every offset from four cycles before to four after one transfer of old
// traffic: the address of a load's read (AR), the address of a store's write (AW), or a
// beat in the middle of a write burst (W). The memory holds that transfer back and
// releases it so that it is taken at a known edge, which the queued request must still
// reach. After each reset a store, a load and a store of fresh data must complete with
// every byte in place.
task automatic test_reset_unit_sweep(sweep_kind_e kind);
  string channel = pick(kind == SWEEP_AR, "AR", pick(kind == SWEEP_AW, "AW", "W"));
  u_core.add_zero_prologue();
  fill_random(BUF_D, 2048);
  u_core.add(item_vec(enc_vlre(8, 64, 8, XA), BUF_D));
  u_core.add(item_vec(enc_vlre(8, 64, 16, XA), BUF_D + 512));
  u_core.add(item_vec(enc_vlre(8, 64, 24, XA), BUF_D + 1024));
  add_fence();
  run_part();
  wait_quiet();
  ar_ready_pct = 100;
  aw_ready_pct = 100;
  w_ready_pct  = 100;
  sweep_kind   = kind;

  for (int offset = -4; offset <= 4; offset++) begin
    longint unsigned area = SWEEP_BASE + SWEEP_AREA * longint'(offset + 4);
    int unsigned nth;
    int unsigned hold = random_pulse();
    real lead = random_fall_lead();
    longint stalled;
    longint transfer;
    int unsigned reads_mark = port_reads.size();
    int unsigned writes_mark = port_writes.size();
    bit at_port;
    fill_random(area, SWEEP_AREA);
    start_old_stores(area);

    // Old traffic with the chosen transfer held back
    case (kind)
      SWEEP_AR: begin
        nth = $urandom_range(1, 6);
        u_mem.ar_budget = nth - 1;
        add_vsetvli(32, 8, 128);
        u_core.add(item_vec(enc_vle(32, 8, XA), area + SWEEP_OLD_SOURCE + 4 * $urandom_range(0, 7)
                   ));
        u_core.add(item_vec(enc_vle(32, 16, XA), area + SWEEP_OLD_SOURCE + 1024));
      end
      SWEEP_AW: begin
        longint unsigned target = area + SWEEP_OLD_TARGET + 4 * $urandom_range(0, 7);
        nth = $urandom_range(1, 4);
        u_mem.aw_budget = nth - 1;
        add_vsetvli(32, 8, 128);
        u_core.add(item_vec(enc_vse(32, 8, XB), target));
        u_core.add(item_vec(enc_vse(32, 16, XB), area + SWEEP_OLD_TARGET + 1024));
        note_old_store(target, 512, 8);
        note_old_store(area + SWEEP_OLD_TARGET + 1024, 512, 16);
      end
      default: begin
        // The first burst has at least three beats, and one of its later beats waits
        int unsigned skip = $urandom_range(0, 5);
        nth = $urandom_range(2, 8 - skip);
        u_mem.w_budget = nth - 1;
        add_vsetvli(32, 8, 128);
        u_core.add(item_vec(enc_vse(32, 8, XB), area + SWEEP_OLD_TARGET + 32 * skip));
        u_core.add(item_vec(enc_vse(32, 16, XB), area + SWEEP_OLD_TARGET + 1024));
        note_old_store(area + SWEEP_OLD_TARGET + 32 * skip, 512, 8);
        note_old_store(area + SWEEP_OLD_TARGET + 1024, 512, 16);
      end
    endcase
    add_fence();
    fork
      run_part();
    join_none

    // The held transfer waits at the port
    begin
      int unsigned waited = 0;
      do begin
        @(posedge clk);
        waited++;
        at_port = kind == SWEEP_AR ? axi_arvalid && u_mem.ar_budget == 0 :
            kind == SWEEP_AW ? axi_awvalid && u_mem.aw_budget == 0 : axi_wvalid && u_mem.w_budget == 0;
      end while (!at_port && waited < 5000);
      if (!at_port) begin
        tb_error($sformatf("%s transfer %0d never reached the port", channel, nth));
        return;
      end
    end
    wait_cycles(3);
    #0.1;
    stalled  = edge_now();

    // It is taken at the fifth edge from here, and rst_n falls in the cycle that ends
    // OFFSET edges from that one
    transfer = stalled + 5;
    tb_note($sformatf(
            "%s transfer %0d taken at edge %0d, rst_n falls %0.2f ns before edge %0d, held %0d edges",
            channel,
            nth,
            transfer,
            lead,
            transfer + offset,
            hold
            ));
    sweep_watch = 1;
    fork
      begin
        #(edge_time(transfer - 2) + 0.1 - $realtime);
        u_mem.ar_budget = -1;
        u_mem.aw_budget = -1;
        u_mem.w_budget  = -1;
      end
      reset_before_edge(1, 0, transfer + offset, lead, hold);
    join_none
    wait (!rst_n);
    wait (!u_core.running);
    sweep_restart(area, reads_mark, writes_mark);
    if (sweep_watch || sweep_transfer_edge != transfer)
      tb_error($sformatf(
               "%s transfer %0d was not taken at edge %0d (%s)",
               channel,
               nth,
               transfer,
               pick(
                   sweep_watch, "never", $sformatf("at edge %0d", sweep_transfer_edge)
               )
               ));
    sweep_watch = 0;
    wait fork;
  end
endtask

// First edges after a release at which each port moved, counted from the first rising
// edge after the reset input rose (0: not within the watch)
typedef struct {
  int unsigned disp_ready;
  int unsigned disp_take;
  int unsigned fence_ready;
  int unsigned fences;
  int unsigned rready;
  int unsigned bready;
  int unsigned ar;
  int unsigned aw;
  int unsigned r_take;
  int unsigned b_take;
  int unsigned r_refused;
  int unsigned b_refused;
} first_edges_t;

first_edges_t first_edges;

// From the release of a reset, for EDGES rising edges. R and B offered but not taken after
// their readies first rose are counted.
task automatic watch_first_edges(int unsigned edges);
  first_edges = '{default: 0};
  for (int unsigned edge_index = 1; edge_index <= edges; edge_index++) begin
    @(posedge clk);
    if (disp_req_ready && first_edges.disp_ready == 0) first_edges.disp_ready = edge_index;
    if (disp_req_valid && disp_req_ready && first_edges.disp_take == 0)
      first_edges.disp_take = edge_index;
    // Pulses before the first request after the reset answer the fence held across it
    if (fence_ready && first_edges.disp_take == 0) begin
      if (first_edges.fence_ready == 0) first_edges.fence_ready = edge_index;
      first_edges.fences++;
    end
    if (axi_rready && first_edges.rready == 0) first_edges.rready = edge_index;
    if (axi_bready && first_edges.bready == 0) first_edges.bready = edge_index;
    if (axi_arvalid && first_edges.ar == 0) first_edges.ar = edge_index;
    if (axi_awvalid && first_edges.aw == 0) first_edges.aw = edge_index;
    if (axi_rvalid && axi_rready && first_edges.r_take == 0) first_edges.r_take = edge_index;
    if (axi_bvalid && axi_bready && first_edges.b_take == 0) first_edges.b_take = edge_index;
    if (first_edges.rready != 0 && axi_rvalid && !axi_rready) first_edges.r_refused++;
    if (first_edges.bready != 0 && axi_bvalid && !axi_bready) first_edges.b_refused++;
  end
endtask

function automatic void note_first_edges(string what);
  tb_note($sformatf(
          "%s: first edges after the release: disp_req_ready %0d, request %0d, fence_ready %0d (%0d pulses), rready %0d, bready %0d, AR %0d, AW %0d, R %0d, B %0d",
          what,
          first_edges.disp_ready,
          first_edges.disp_take,
          first_edges.fence_ready,
          first_edges.fences,
          first_edges.rready,
          first_edges.bready,
          first_edges.ar,
          first_edges.aw,
          first_edges.r_take,
          first_edges.b_take
          ));
endfunction

// The first edge at which the dispatch port may take a request after rst_n rises, and the
// edges after axi_rst_n rises at which the response readies are first sampled high and a
// waiting request is first presented (Reset)
localparam int unsigned UNIT_FIRST_EDGE = 4;
localparam int unsigned FENCE_FIRST_EDGE = 6;
localparam int unsigned FENCE_FIRST_EDGE_BOTH = 4;
localparam int unsigned BUS_READY_EDGE = 4;
localparam int unsigned BUS_REQUEST_EDGE = 5;

// The dispatch port and the fence after rst_n: nothing is taken or answered before the
// first edge that the specification allows, and a request or fence held across the
// reset is answered exactly once
function automatic void check_unit_first_edges(string what, bit fence_first, bit bus);
  int unsigned fence_edge = bus ? FENCE_FIRST_EDGE_BOTH : FENCE_FIRST_EDGE;
  if (first_edges.disp_ready != 0 && first_edges.disp_ready < UNIT_FIRST_EDGE)
    tb_error($sformatf(
             "%s: disp_req_ready sampled high at edge %0d after rst_n rose, first allowed %0d",
             what,
             first_edges.disp_ready,
             UNIT_FIRST_EDGE
             ));
  if (fence_first) begin
    if (first_edges.fence_ready == 0)
      tb_error($sformatf("%s: the fence held across the reset was not answered", what));
    else if (first_edges.fence_ready < fence_edge)
      tb_error($sformatf(
               "%s: fence_ready sampled high at edge %0d after rst_n rose, first allowed %0d",
               what,
               first_edges.fence_ready,
               fence_edge
               ));
    if (first_edges.fences > 1)
      tb_error(
          $sformatf(
          "%s: %0d fence_ready pulses for the fence held across the reset", what, first_edges.fences
          ));
  end else begin
    if (first_edges.disp_take == 0)
      tb_error($sformatf("%s: the request held across the reset was not taken", what));
    else if (first_edges.disp_take < UNIT_FIRST_EDGE)
      tb_error($sformatf(
               "%s: request taken at edge %0d after rst_n rose, first allowed %0d",
               what,
               first_edges.disp_take,
               UNIT_FIRST_EDGE
               ));
  end
endfunction

// The AXI ports after axi_rst_n: the response readies rise at the edge the specification
// gives and stay high, so a response offered in the first cycle is taken, and a waiting
// request is presented at its edge
function automatic void check_bus_first_edges(string what, bit read_waits, bit write_waits);
  if (first_edges.rready != BUS_READY_EDGE || first_edges.bready != BUS_READY_EDGE)
    tb_error($sformatf(
             "%s: rready and bready first sampled high at edges %0d and %0d after axi_rst_n rose, expected %0d",
             what,
             first_edges.rready,
             first_edges.bready,
             BUS_READY_EDGE
             ));
  if (first_edges.r_refused != 0 || first_edges.b_refused != 0)
    tb_error($sformatf(
             "%s: %0d read beats and %0d write responses refused after the readies rose",
             what,
             first_edges.r_refused,
             first_edges.b_refused
             ));
  if (read_waits && first_edges.ar != BUS_REQUEST_EDGE)
    tb_error($sformatf(
             "%s: the waiting read request first sampled at edge %0d, expected %0d",
             what,
             first_edges.ar,
             BUS_REQUEST_EDGE
             ));
  if (write_waits && first_edges.aw != BUS_REQUEST_EDGE)
    tb_error($sformatf(
             "%s: the waiting write request first sampled at edge %0d, expected %0d",
             what,
             first_edges.aw,
             BUS_REQUEST_EDGE
             ));
  if (!read_waits && first_edges.ar != 0 && first_edges.ar < BUS_REQUEST_EDGE ||
      !write_waits && first_edges.aw != 0 && first_edges.aw < BUS_REQUEST_EDGE)
    tb_error($sformatf(
             "%s: an AXI request presented at edge %0d or %0d, before edge %0d",
             what,
             first_edges.ar,
             first_edges.aw,
             BUS_REQUEST_EDGE
             ));
  if (read_waits && first_edges.r_take != BUS_REQUEST_EDGE + 1)
    tb_error($sformatf(
             "%s: the first read beat, offered at once, taken at edge %0d, expected %0d",
             what,
             first_edges.r_take,
             BUS_REQUEST_EDGE + 1
             ));
endfunction

// Old traffic for a first-access round: two loads and two stores of the area, with the
// read and write responses held back so that they are owed at the reset
task automatic first_access_traffic(longint unsigned area);
  fill_random(area, SWEEP_AREA);
  start_old_stores(area);
  note_old_store(area + SWEEP_OLD_TARGET, 512, 16);
  note_old_store(area + SWEEP_OLD_TARGET + 1024, 512, 8, area + SWEEP_OLD_SOURCE);
  add_vsetvli(32, 8, 128);
  u_core.add(item_vec(enc_vle(32, 8, XA), area + SWEEP_OLD_SOURCE));
  u_core.add(item_vec(enc_vse(32, 16, XB), area + SWEEP_OLD_TARGET));
  u_core.add(item_vec(enc_vle(32, 24, XA), area + SWEEP_OLD_SOURCE + 1024));
  u_core.add(item_vec(enc_vse(32, 8, XB), area + SWEEP_OLD_TARGET + 1024));
  add_fence();
  fork
    run_part();
  join_none
  u_mem.hold_r = 1;
  u_mem.hold_b = 1;
  begin
    int unsigned waited = 0;
    while (!(u_mem.any_read_outstanding() && u_mem.bresp_queue.size() != 0) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 5000) tb_error("first access: reads and write responses never owed together");
  end
  wait_cycles($urandom_range(0, 6));
endtask

// rst_n alone, or with axi_rst_n, at the shortest pulse, in the middle of traffic. The
// core holds a request (or a fence, FENCE_FIRST) across the reset. With rst_n alone the
// memory returns the old read data and write responses from the first cycle after the
// release, and the trackers must take them and match none to the new work.
task automatic first_access_unit_round(longint unsigned area, bit bus, bit fence_first);
  int unsigned reads_mark = port_reads.size();
  int unsigned writes_mark = port_writes.size();
  string what = $sformatf(
      "%s reset, %s held", pick(bus, "unit and bus", "unit"), pick(fence_first, "fence", "request")
  );
  first_access_traffic(area);
  axi_lat_min = 0;
  axi_lat_max = 0;
  r_stall_pct = 0;
  b_lat_min   = 0;
  b_lat_max   = 0;
  b_stall_pct = 0;
  #0.1;
  fork
    reset_before_edge(1, bus, edge_now() + 1, random_fall_lead(), RESET_PULSE_MIN);
  join_none
  wait (!rst_n);
  wait (!u_core.running);
  restart_program(area, fence_first);
  fork
    run_part();
  join_none
  wait (rst_n);
  u_mem.hold_r = 0;
  u_mem.hold_b = 0;
  watch_first_edges(60);
  note_first_edges(what);
  check_unit_first_edges(what, fence_first, bus);
  if (bus) check_bus_first_edges(what, 0, 0);
  wait fork;
  restart_check(area, reads_mark, writes_mark);
endtask

// axi_rst_n alone at the shortest pulse, while a load and a store have requests inside the
// unit that wait behind a held read and write request, and a fence waits for them. After
// the release the waiting requests go out at the first edge allowed, and the memory
// answers at once.
task automatic first_access_bus_round(longint unsigned area);
  fill_random(area, SWEEP_AREA);
  start_phase();
  axi_lat_min = 4;
  axi_lat_max = 12;
  b_lat_min = 2;
  b_lat_max = 6;
  u_mem.ar_budget = 1;
  u_mem.aw_budget = 1;
  add_vsetvli(32, 8, 128);
  u_core.add(item_vec(enc_vle(32, 8, XA), area + SWEEP_OLD_SOURCE));
  track_load(area + SWEEP_OLD_SOURCE, 512, 8);
  for (int n = 0; n < 3; n++) begin
    u_core.add(item_vec(enc_vse(32, 16, XB), area + SWEEP_OLD_TARGET + 1024 * n));
    track_store(area + SWEEP_OLD_TARGET + 1024 * n, 512);
  end
  add_fence();
  fork
    run_part();
  join_none
  begin
    int unsigned waited = 0;
    while (!(axi_arvalid && u_mem.ar_budget == 0 && axi_awvalid && u_mem.aw_budget == 0) &&
           waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 5000)
      tb_error("first access: the second read and write never waited at the ports");
  end
  wait_cycles($urandom_range(2, 6));
  axi_lat_min = 0;
  axi_lat_max = 0;
  r_stall_pct = 0;
  b_lat_min   = 0;
  b_lat_max   = 0;
  b_stall_pct = 0;
  #0.1;
  fork
    reset_before_edge(0, 1, edge_now() + 1, random_fall_lead(), RESET_PULSE_MIN);
  join_none
  wait (!axi_rst_n);
  #0.01;
  note_bus_reset();
  u_mem.ar_budget = -1;
  u_mem.aw_budget = -1;
  wait (axi_rst_n);
  watch_first_edges(60);
  note_first_edges("bus reset");
  check_bus_first_edges("bus reset", 1, 1);
  wait fork;
  finish_bus_reset_phase();

  // v8 may keep old bytes where a read was lost, so it is loaded again before the next
  // round and checked in full from then on
  u_core.add(item_vec(enc_vlre(8, 64, 8, XA), BUF_D));
  add_fence();
  run_part();
  for (int r = 8; r < 16; r++) u_core.excused_vreg[r] = '0;
endtask

// DR-17: a transfer in the first cycle each port allows after rst_n alone, axi_rst_n
// alone and both, at the shortest pulse
task automatic test_reset_first_access(bit unit, bit bus);
  u_core.add_zero_prologue();
  fill_random(BUF_D, 2048);
  u_core.add(item_vec(enc_vlre(8, 64, 8, XA), BUF_D));
  u_core.add(item_vec(enc_vlre(8, 64, 16, XA), BUF_D + 512));
  u_core.add(item_vec(enc_vlre(8, 64, 24, XA), BUF_D + 1024));
  add_fence();
  run_part();
  wait_quiet();
  ar_ready_pct  = 100;
  aw_ready_pct  = 100;
  w_ready_pct   = 100;
  rsp_ready_pct = 100;
  for (int round = 0; round < 4; round++) begin
    longint unsigned area = SWEEP_BASE + SWEEP_AREA * round;
    if (unit) first_access_unit_round(area, bus, round % 2);
    else first_access_bus_round(area);
  end
endtask

// Whether a bus reset that falls in the cycle ending OFFSET edges after the edge that
// takes the last read beat or the write response loses the transaction (Bus-side reset
// alone). A transaction is outstanding until that transfer.
function automatic bit bus_reset_loses(int offset);
  return offset <= 0;
endfunction

// The bytes of a load into v8 after a bus reset: all new when its read ended before the
// reset, all old when the reset took the read away
function automatic void check_edge_load(string what, int unsigned bytes, bit lost);
  int unsigned wrong = 0;
  for (int unsigned b = 0; b < bytes; b++) begin
    int reg_index = 8 + b / 64;
    logic [7:0] seen = u_core.dumped_vreg(reg_index) [8*(b%64)+:8];
    logic [7:0] loaded = u_core.model.get_vreg(reg_index) [8*(b%64)+:8];
    logic [7:0] old = phase_vreg[reg_index][8*(b%64)+:8];
    if (seen != (lost ? old : loaded)) begin
      if (wrong < 4)
        tb_error($sformatf(
                 "%s: v%0d byte %0d is %h, loaded %h, old %h, the read %s",
                 what,
                 reg_index,
                 b % 64,
                 seen,
                 loaded,
                 old,
                 pick(
                     lost, "was lost", "ended"
                 )
                 ));
      wrong++;
    end
  end
  if (wrong != 0) tb_error($sformatf("%s: %0d of %0d load bytes wrong", what, wrong, bytes));
endfunction


// DR-18: axi_rst_n falls at every offset from two cycles before to two cycles after the
// transfer of the last beat of a read (a four-beat unit-stride read on ARID 0, or a
// one-beat element read of a strided load) or of a write response. The memory holds the
// data or the response back and releases it so that the transfer falls on a known edge.
// A lost read leaves every byte of it unwritten, a read that ended before the reset
// writes them all, a lost write may or may not have reached memory, and one bus error is
// reported when anything was lost.
task automatic test_reset_bus_last_edge();
  int unsigned phase = 0;
  bus_reset_prologue();
  for (int kind = 0; kind < 3; kind++) begin
    for (int offset = -2; offset <= 2; offset++) begin
      for (int pass = 0; pass < 2; pass++) begin
        longint unsigned address = BUF_A + 512 * phase;
        string what;
        real lead = pass == 0 ? 0.04 : random_fall_lead();
        int unsigned beats = kind == 0 ? 4 : 1;
        longint stalled;
        longint transfer;
        bit lost;
        int unsigned lost_records;
        int unsigned reports_wanted;
        what = $sformatf(
            "%s, bus reset %0.2f ns before edge %0d from the %s",
            pick(
                kind == 0, "unit-stride load", pick(kind == 1, "strided load", "store")
            ),
            lead,
            offset,
            pick(
                kind == 2, "write response", "last read beat"
            )
        );
        axi_lat_min = 4;
        axi_lat_max = 12;
        r_stall_pct = 0;
        b_lat_min = 2;
        b_lat_max = 6;
        b_stall_pct = 0;
        start_phase();
        queued_writes_possible = 0;
        if (kind == 2) u_mem.hold_b = 1;
        else u_mem.hold_r = 1;
        case (kind)
          0: begin
            add_vsetvli(32, 2, 32);
            u_core.add(item_vec(enc_vle(32, 8, XA), address));
          end
          1: begin
            add_vsetvli(32, 1, 1);
            u_core.add(item_vec(enc_vlse(32, 8, XA, XB), address + 4 * $urandom_range(0, 7), 64));
          end
          default: begin
            add_vsetvli(32, 2, 32);
            u_core.add(item_vec(enc_vse(32, 16, XB), address));
            track_store(address, 128);
          end
        endcase
        add_fence();
        fork
          run_part();
        join_none

        // The data or the response is ready at the memory and held
        begin
          int unsigned waited = 0;
          while (!(kind == 2 ? u_mem.bresp_queue.size() != 0 : u_mem.any_read_outstanding()) &&
                 waited < 5000) begin
            @(posedge clk);
            waited++;
          end
          if (waited >= 5000)
            tb_error($sformatf("%s: the transaction never reached the memory", what));
        end
        wait_cycles(20);
        #0.1;
        stalled  = edge_now();

        // Released just after edge STALLED + 2, the data or response is presented from the
        // next edge and taken at the one after
        transfer = stalled + 3 + (kind == 2 ? 1 : beats);
        edge_r_transfers.delete();
        edge_b_transfers.delete();
        edge_transfer_watch = 1;
        fork
          begin
            #(edge_time(stalled + 2) + 0.1 - $realtime);
            u_mem.hold_r = 0;
            u_mem.hold_b = 0;
          end
          reset_before_edge(0, 1, transfer + offset, lead, 4);
        join_none
        wait (!axi_rst_n);
        #0.01;
        note_bus_reset();
        edge_transfer_watch = 0;
        lost = u_mem.lost.size() != phase_lost;
        tb_note($sformatf("%s: %0d transactions lost", what, u_mem.lost.size() - phase_lost));

        // The transfers before the fall came on their edges, so the last one is the one
        // swept
        if (kind == 2) begin
          if (offset > 0 && (edge_b_transfers.size() != 1 || edge_b_transfers[0] != transfer))
            tb_error($sformatf("%s: the write response was not taken at edge %0d", what, transfer));
        end else begin
          int before_fall = int'(beats) - 1 + offset;
          int unsigned wanted = offset > 0 ? beats : before_fall > 0 ? before_fall : 0;
          if (edge_r_transfers.size() != wanted)
            tb_error($sformatf(
                     "%s: %0d read beats before the reset, expected %0d",
                     what,
                     edge_r_transfers.size(),
                     wanted
                     ));
          foreach (edge_r_transfers[k])
          if (edge_r_transfers[k] != transfer - beats + 1 + k)
            tb_error($sformatf(
                     "%s: read beat %0d taken at edge %0d, expected %0d",
                     what,
                     k,
                     edge_r_transfers[k],
                     transfer - beats + 1 + k
                     ));
        end
        if (lost != bus_reset_loses(offset))
          tb_error(
              $sformatf(
              "%s: the transaction was%s outstanding at the reset", what, pick(lost, "", " not")));
        wait fork;
        wait (axi_rst_n);

        // The loaded bytes are checked below, the store's by check_store_outcomes
        if (kind == 0) begin
          u_core.excuse_vreg(8, '1);
          u_core.excuse_vreg(9, '1);
        end else if (kind == 1) begin
          u_core.excuse_vreg(8, 64'hf);
        end
        if (kind == 2 && !bus_reset_loses(offset))
          u_core.add(item_vec(enc_vle(32, 24, XA), address));
        u_core.add_dump_epilogue();
        run_part();
        wait_quiet();
        check_reset_reports();
        check_store_outcomes();
        final_check(0);
        if (kind != 2) check_edge_load(what, kind == 0 ? 128 : 4, bus_reset_loses(offset));

        // v8 is loaded again and checked in full from the next phase on
        u_core.add(item_vec(enc_vlre(8, 64, 8, XA), BUF_D));
        add_fence();
        run_part();
        for (int r = 8; r < 16; r++) u_core.excused_vreg[r] = '0;
        phase++;
      end
    end
  end
endtask

// One access of the program after the reset, to pages of its own: a unit-stride load or
// store that may cross into the next page, a whole-register load, or a strided load
// that touches three pages. Each page may fault for its kind of access.
function automatic void xlt_random_access(longint unsigned page, bit may_fault);
  int unsigned choice = $urandom_range(0, 3);
  bit store = choice == 1;
  int pages = choice == 3 ? 3 : 2;
  fill_random(page, 4096 * pages);
  for (int p = 0; p < pages; p++) begin
    longint unsigned vpn = (page >> 12) + p;
    if (may_fault && $urandom_range(0, 3) == 0) begin
      if (store) fault_store[vpn] = $urandom_range(1, 2);
      else fault_load[vpn] = $urandom_range(1, 2);
    end
  end
  case (choice)
    0: begin
      add_vsetvli(32, 2, $urandom_range(1, 32));
      u_core.add(item_vec(
                 enc_vle(32, 8 * $urandom_range(1, 3), XA), page + 4096 - 4 * $urandom_range(1, 40)
                 ));
    end
    1: begin
      add_vsetvli(32, 2, $urandom_range(1, 32));
      u_core.add(item_vec(
                 enc_vse(32, 8 * $urandom_range(0, 3), XB), page + 4096 - 4 * $urandom_range(1, 40)
                 ));
    end
    2:
    u_core.add(item_vec(
               enc_vlre(2, 32, 8 * $urandom_range(1, 3), XA), page + 64 * $urandom_range(0, 60)));
    default: begin
      add_vsetvli(32, 1, 3);
      u_core.add(
          item_vec(
          enc_vlse(32, 8 * $urandom_range(1, 3), XA, XB), page + 4 * $urandom_range(0, 1000), 4096
          ));
    end
  endcase
endfunction

// Section Reset, translation port: rst_n alone falls, at a random point, while the TLB
// walks for the page of a memory instruction (or just before the edge that takes the
// request), and stays low for one to four cycles. The TLB answers after its walk. The
// unit must drop that answer, send no request before it arrives, and keep bv_idle low
// until then. The accesses after the reset go to fresh pages with their own faults,
// sent at the release or after the answer, and each must reach its own frame with its
// own permission, as the reference model checks.
task automatic test_reset_xlt_random(int unsigned rounds);
  int unsigned owed_at_reset = 0;
  int unsigned before_take = 0;
  scramble_pages = 1;
  u_core.add_zero_prologue();
  fill_random(BUF_D, 2048);
  u_core.add(item_vec(enc_vlre(8, 64, 8, XA), BUF_D));
  u_core.add(item_vec(enc_vlre(8, 64, 16, XA), BUF_D + 512));
  u_core.add(item_vec(enc_vlre(8, 64, 24, XA), BUF_D + 1024));
  add_fence();
  run_part();
  wait_quiet();
  xlt_order_watch = 1;
  for (int round = 0; round < rounds; round++) begin
    longint unsigned base = FAR_BASE + 64'h10_0000 * round;
    longint unsigned page_a = base;
    longint unsigned vpn_a = page_a >> 12;
    int unsigned walk_min = $urandom_range(8, 60);
    int unsigned walk_max = walk_min + $urandom_range(0, 60);
    int unsigned hold = $urandom_range(RESET_PULSE_MIN, 4);
    bit fall_before_take = $urandom_range(0, 3) == 0;
    bit at_release = $urandom_range(0, 1);
    bit owed;
    bit idle_seen;
    longint unsigned fall_edge;
    longint unsigned release_edge;
    int unsigned count;

    // The access whose walk the reset meets
    fill_random(page_a, 8192);
    if ($urandom_range(0, 2) == 0) fault_load[vpn_a] = $urandom_range(1, 2);
    xlt_ready_pct = 100;
    xlt_lat_min   = walk_min;
    xlt_lat_max   = walk_max;
    add_vsetvli(32, 2, 32);
    u_core.add(item_vec(enc_vle(32, 8, XA), page_a + 64 * $urandom_range(0, 60)));
    fork
      run_part();
    join_none
    count = 0;
    if (fall_before_take) begin
      // Seen between edges, so the next edge takes it
      do begin
        @(negedge clk);
        count++;
      end while (!(xlt_req_valid && xlt_req_vpn == vpn_a) && count < 5000);
      fall_edge = edge_now() + 1;
    end else begin
      do begin
        @(negedge clk);
        count++;
      end while (!(xlt_open != 0 && xlt_take_vpn == vpn_a) && count < 5000);
      fall_edge = edge_now() + $urandom_range(1, walk_min - 1);
    end
    if (count >= 5000) begin
      tb_error($sformatf("round %0d: the translation of page %h was never asked for", round, page_a
               ));
      return;
    end
    xlt_lat_min = 1;
    xlt_lat_max = 30;
    // Called half a cycle before an edge, so the fall comes in the last 1.15 ns of that
    // cycle
    fork
      reset_before_edge(1, 0, fall_edge, random_fall_lead() / 2, hold);
    join_none
    wait (!rst_n);
    wait (!u_core.running);
    u_core.check_flags_at_reset();
    u_core.model_fflags = u_core.dut_fflags;
    u_core.model_vxsat  = u_core.dut_vxsat;
    u_core.unit_reset_state();
    u_core.program_items.delete();
    repair_page(vpn_a);

    // Fresh pages, and sometimes page A again with a fault status of its own
    for (int n = 0; n < $urandom_range(3, 6); n++) xlt_random_access(base + 64'h4000 * (n + 1), 1);
    if ($urandom_range(0, 1) == 0) xlt_random_access(page_a, 1);
    add_fence();
    if (at_release) begin
      fork
        run_part();
      join_none
    end
    wait (rst_n);
    @(posedge clk);
    owed = xlt_open != 0 && xlt_take_vpn == vpn_a;
    release_edge = edge_now();
    if (owed) begin
      owed_at_reset++;
      if (fall_before_take) before_take++;
    end

    // bv_idle stays low until the owed answer
    count = 0;
    idle_seen = 0;
    while (xlt_open != 0 && count < 5000) begin
      if (bv_idle && !idle_seen) begin
        tb_error($sformatf("round %0d: bv_idle high while a translation is owed", round));
        idle_seen = 1;
      end
      @(posedge clk);
      #0.1;
      count++;
    end
    if (xlt_open != 0)
      tb_error($sformatf("round %0d: the translation owed at the reset was never answered", round));
    tb_note($sformatf(
            "round %0d: rst_n fell before edge %0d, %s the request of page A (edge %0d), held %0d; answer %0s, edge %0d; new work sent %s",
            round,
            fall_edge,
            pick(
                fall_before_take, "at", "after"
            ),
            xlt_take_edge,
            hold,
            pick(
                owed, "owed at the release", "not owed at the release"
            ),
            xlt_answer_edge,
            pick(
                at_release, "at the release", "after the answer"
            )
            ));
    if (!at_release) begin
      fork
        run_part();
      join_none
    end
    wait fork;
    finish_with_dump();
    u_core.program_items.delete();
  end
  xlt_order_watch = 0;
  tb_note($sformatf(
          "%0d of %0d rounds had the answer owed at the release, %0d of them with the fall before the taking edge",
          owed_at_reset,
          rounds,
          before_take
          ));
  if (owed_at_reset < rounds / 2)
    tb_error($sformatf(
             "only %0d of %0d rounds had a translation owed at the release", owed_at_reset, rounds
             ));
endtask
