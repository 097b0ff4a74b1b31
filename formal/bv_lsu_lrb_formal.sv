// Proof harness for bv_lsu_lrb at two lanes, also run in Verilator from tb_bv_lsu_lrb_formal

module bv_lsu_lrb_formal #(
    parameter int LANES = 2,
    parameter int ENTRIES = 4,
    parameter int BEATS = 4,
    parameter int ADDR_W = 56,
    localparam int DATA_W = LANES * 64,
    localparam int ID_W = $clog2(ENTRIES),
    localparam int BEAT_W = $clog2(BEATS)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               alloc_valid,
    input  logic               alloc_null,
    input  logic [ BEAT_W-1:0] alloc_beats_m1,
    input  logic [ ADDR_W-1:0] alloc_addr,
    input  logic               fill_valid,
    input  logic [   ID_W-1:0] fill_id,
    input  logic [ DATA_W-1:0] fill_data,
    input  logic [        1:0] fill_resp,
    input  logic               abort,
    input  logic               beat_pop,
    input  logic               track_start,
    input  logic [ BEAT_W-1:0] track_beat,
    output logic               env_alloc_ready,
    output logic [ENTRIES-1:0] env_wait,
    output logic               env_beat_valid
);

  // Proofs take an immediate assertion of the current cycle, simulation the same
  // expression as a concurrent one
`ifndef BV_PROVE
`ifdef FORMAL
  `define BV_PROVE(name, expr) always_comb if (rst_n) name: assert (expr);
`else
  `define BV_PROVE(name, expr) name: assert property (@(posedge clk) disable iff (!rst_n) expr);
`endif
`endif

  // Sequence numbers wrap, so they only need to span the beats in flight
  localparam int SEQ_W = $clog2(ENTRIES * BEATS + 4) + 1;
  localparam int ROW_W = ID_W + BEAT_W;
  localparam int ROWS = ENTRIES * BEATS;
  localparam int OUT_W = $clog2(2) + 1;

  // A head entry that holds all its beats is released within this many cycles while
  // every valid output beat is popped
  localparam int RELEASE_LIMIT = BEATS;

  logic              alloc_ready;
  logic [  ID_W-1:0] alloc_id;
  logic              done_valid;
  logic [  ID_W-1:0] done_id;
  logic              done_err;
  logic [       1:0] done_resp;
  logic [ADDR_W-1:0] done_addr;
  logic              beat_valid;
  logic [DATA_W-1:0] beat_data;
  logic              beat_off;
  logic              empty;

  bv_lsu_lrb #(
      .LANES  (LANES),
      .ENTRIES(ENTRIES),
      .BEATS  (BEATS),
      .ADDR_W (ADDR_W)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .lrb_alloc_valid   (alloc_valid),
      .lrb_alloc_null    (alloc_null),
      .lrb_alloc_beats_m1(alloc_beats_m1),
      .lrb_alloc_addr    (alloc_addr),
      .lrb_alloc_ready   (alloc_ready),
      .lrb_alloc_id      (alloc_id),
      .lrb_fill_valid    (fill_valid),
      .lrb_fill_id       (fill_id),
      .lrb_fill_data     (fill_data),
      .lrb_fill_resp     (fill_resp),
      .lrb_abort         (abort),
      .lrb_done_valid    (done_valid),
      .lrb_done_id       (done_id),
      .lrb_done_err      (done_err),
      .lrb_done_resp     (done_resp),
      .lrb_done_addr     (done_addr),
      .lrb_beat_valid    (beat_valid),
      .lrb_beat_data     (beat_data),
      .lrb_beat_off      (beat_off),
      .lrb_beat_pop      (beat_pop),
      .lrb_empty         (empty)
  );

  // Reference entries: allocated in order from the tail, released from the head
  logic [   ID_W-1:0] ref_tail_q;
  logic [   ID_W-1:0] ref_head_q;
  logic [     ID_W:0] ref_count_q;
  logic [   BEAT_W:0] ref_fills_q   [ENTRIES];
  logic [ BEAT_W-1:0] ref_beats_m1_q[ENTRIES];
  logic [ ADDR_W-1:0] ref_addr_q    [ENTRIES];
  logic [        1:0] ref_resp_q    [ENTRIES];
  logic [  SEQ_W-1:0] ref_seq_q     [ENTRIES];
  logic [ENTRIES-1:0] ref_null_q;
  logic [ENTRIES-1:0] ref_err_q;
  logic [ENTRIES-1:0] ref_live;
  logic [ENTRIES-1:0] ref_wait;
  logic [ENTRIES-1:0] ref_full;
  logic [ENTRIES-1:0] ref_newest;

  function automatic logic [ID_W-1:0] age(input int entry, input logic [ID_W-1:0] head);
    return ID_W'(entry) - head;
  endfunction

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      ref_live[e]   = {1'b0, age(e, ref_head_q)} < ref_count_q;
      ref_newest[e] = {1'b0, age(e, ref_head_q)} + 1'b1 == ref_count_q;
      ref_full[e]   = ref_null_q[e] || ref_fills_q[e] == {1'b0, ref_beats_m1_q[e]} + 1'b1;
      ref_wait[e]   = ref_live[e] && !ref_null_q[e] && ref_fills_q[e] <= {1'b0, ref_beats_m1_q[e]};
    end
  end

  // Release is seen as a valid bit that falls. The reference head follows one cycle
  // later, so in that cycle the released entry is still live in the reference.
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0] released;
  logic               release_seen;

  assign valid_q      = dut.lrb_valid_q;
  assign released     = ref_live & ~valid_q;
  assign release_seen = released != '0;

  // Beat sequence numbers: every allocated beat gets the next number, and the output
  // must hand them out in the same order
  logic [ SEQ_W-1:0] alloc_seq_q;
  logic [ SEQ_W-1:0] out_seq_q;

  // One tracked beat: its sequence number, the data filled into it and its error state
  logic              track_on_q;
  logic              track_held_q;
  logic [  ID_W-1:0] track_id_q;
  logic [BEAT_W-1:0] track_beat_q;
  logic [ SEQ_W-1:0] track_seq_q;
  logic              track_filled_q;
  logic [DATA_W-1:0] track_data_q;
  logic              track_off_q;
  logic              track_out;

  // Completion and release watch
  logic              done_seen_q;
  logic [  ID_W-1:0] done_seen_id_q;
  logic [       3:0] head_wait_q;
  logic              abort_seen_q;

  wire               fill_err = fill_resp == 2'd2 || fill_resp == 2'd3;
  wire               track_fill = track_held_q && fill_valid && fill_id == track_id_q;
  wire               fill_last = ref_fills_q[fill_id] == {1'b0, ref_beats_m1_q[fill_id]};
  wire               head_full = ref_live[ref_head_q] && ref_full[ref_head_q] && !release_seen;
  assign track_out = track_on_q && beat_pop && beat_valid && out_seq_q == track_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_tail_q     <= '0;
      ref_head_q     <= '0;
      ref_count_q    <= '0;
      ref_null_q     <= '0;
      ref_err_q      <= '0;
      alloc_seq_q    <= '0;
      out_seq_q      <= '0;
      track_on_q     <= 1'b0;
      track_held_q   <= 1'b0;
      track_id_q     <= '0;
      track_beat_q   <= '0;
      track_seq_q    <= '0;
      track_filled_q <= 1'b0;
      track_data_q   <= '0;
      track_off_q    <= 1'b0;
      done_seen_q    <= 1'b0;
      abort_seen_q   <= 1'b0;
      done_seen_id_q <= '0;
      head_wait_q    <= '0;
      for (int e = 0; e < ENTRIES; e++) begin
        ref_fills_q[e]    <= '0;
        ref_beats_m1_q[e] <= '0;
        ref_addr_q[e]     <= '0;
        ref_resp_q[e]     <= '0;
        ref_seq_q[e]      <= '0;
      end
    end else begin
      // allocate
      if (alloc_valid) begin
        ref_tail_q                 <= ref_tail_q + 1'b1;
        ref_null_q[ref_tail_q]     <= alloc_null;
        ref_err_q[ref_tail_q]      <= 1'b0;
        ref_fills_q[ref_tail_q]    <= '0;
        ref_beats_m1_q[ref_tail_q] <= alloc_beats_m1;
        ref_addr_q[ref_tail_q]     <= alloc_addr;
        ref_resp_q[ref_tail_q]     <= '0;
        ref_seq_q[ref_tail_q]      <= alloc_seq_q;
        alloc_seq_q                <= alloc_seq_q + SEQ_W'(alloc_beats_m1) + 1'b1;
      end
      if (release_seen) begin
        ref_head_q <= ref_head_q + 1'b1;
      end
      ref_count_q <= ref_count_q + (ID_W + 1)'(alloc_valid) - (ID_W + 1)'(release_seen);

      // fill
      if (fill_valid) begin
        ref_fills_q[fill_id] <= ref_fills_q[fill_id] + 1'b1;
        if (fill_err) begin
          ref_err_q[fill_id] <= 1'b1;
          if (!ref_err_q[fill_id]) ref_resp_q[fill_id] <= fill_resp;
        end
      end

      // A bus reset completes every read still owed beats as failed
      if (abort) begin
        for (int e = 0; e < ENTRIES; e++) begin
          if (ref_wait[e]) begin
            ref_fills_q[e] <= {1'b0, ref_beats_m1_q[e]} + 1'b1;
            ref_err_q[e]   <= 1'b1;
          end
        end
        if (track_held_q && ref_wait[track_id_q]) begin
          track_off_q <= 1'b1;
        end
      end

      // output
      if (beat_pop && beat_valid) begin
        out_seq_q <= out_seq_q + 1'b1;
      end

      // Tracking starts at one allocation chosen by the environment
      if (released[track_id_q]) begin
        track_held_q <= 1'b0;
      end
      if (alloc_valid && track_start && !track_on_q && track_beat <= alloc_beats_m1) begin
        track_on_q     <= 1'b1;
        track_held_q   <= 1'b1;
        track_id_q     <= ref_tail_q;
        track_beat_q   <= track_beat;
        track_seq_q    <= alloc_seq_q + SEQ_W'(track_beat);
        track_filled_q <= 1'b0;
        track_off_q    <= alloc_null;
      end
      if (track_fill) begin
        if (ref_fills_q[fill_id] == {1'b0, track_beat_q}) begin
          track_filled_q <= 1'b1;
          track_data_q   <= fill_data;
        end
        if (fill_err) begin
          track_off_q <= 1'b1;
        end
      end
      if (track_out) begin
        track_on_q     <= 1'b0;
        track_held_q   <= 1'b0;
        track_filled_q <= 1'b0;
      end

      done_seen_q    <= done_valid;
      done_seen_id_q <= done_id;
      abort_seen_q   <= abort;

      // Cycles that a full head entry has waited for its release with no output stall
      if (!head_full || (beat_valid && !beat_pop)) begin
        head_wait_q <= '0;
      end else if (head_wait_q != '1) begin
        head_wait_q <= head_wait_q + 1'b1;
      end
    end
  end

  // Environment: allocate only when ready, one AXI beat per allocated beat of a non-null
  // entry, and pop only a valid beat. A bus reset meets no read beat and no allocation
  // of a read, because the AXI side is in reset in that cycle.
  logic env_ok;

  assign env_alloc_ready = alloc_ready;
  assign env_wait        = ref_wait;
  assign env_beat_valid  = beat_valid;

  always_comb begin
    env_ok = (!alloc_valid || alloc_ready) && (!fill_valid || ref_wait[fill_id]) &&
        (!beat_pop || beat_valid) && (!abort || (!fill_valid && (!alloc_valid || alloc_null)));
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb begin
    if (init_q) assume (!rst_n);
    if (rst_n) lrb_env : assume (env_ok);
  end
`else
  lrb_env :
  assert property (@(posedge clk) disable iff (!rst_n) env_ok);
`endif

  // Allocation takes the entry after the last one allocated, and it is refused only
  // when every entry is held
  logic [ID_W:0] held_count;
  logic alloc_ok;

  assign held_count = ref_count_q - (ID_W + 1)'(release_seen);
  assign alloc_ok = (!alloc_valid || alloc_id == ref_tail_q) &&
      alloc_ready == (held_count < (ID_W + 1)'(ENTRIES));
  `BV_PROVE(lrb_alloc_order, alloc_ok)

  // One entry at a time is released, the oldest live one
  `BV_PROVE(lrb_release_order, released == '0 || released == ENTRIES'(1) << ref_head_q)

  // Every entry held is an allocated, unreleased one, so with the release order none is
  // lost or duplicated, and the output never runs ahead of allocation
  logic count_ok;

  assign count_ok = ref_count_q <= (ID_W + 1)'(ENTRIES) && (valid_q & ~ref_live) == '0 &&
      alloc_seq_q - out_seq_q <= SEQ_W'(ENTRIES * BEATS + 3);
  `BV_PROVE(lrb_count_bound, count_ok)

  // A fill is counted against its own entry, and an entry completes at its last beat
  // with the error state and the first error code of all its beats
  `BV_PROVE(lrb_fill_live, !fill_valid || dut.lrb_count_q[fill_id] == ref_fills_q[fill_id])

  logic       done_err_ok;
  logic [1:0] first_resp;
  logic       done_ok;

  assign first_resp = ref_err_q[fill_id] ? ref_resp_q[fill_id] : fill_resp;
  assign done_err_ok = done_err == (ref_err_q[fill_id] || fill_err) &&
      (!done_err || done_resp == first_resp);
  assign done_ok = done_valid == (fill_valid && fill_last) && done_id == fill_id &&
      (!done_valid || done_err_ok) && (!done_seen_q || done_addr == ref_addr_q[done_seen_id_q]);
  `BV_PROVE(lrb_done, done_ok)

  // The tracked beat leaves at its place in allocation order with the data filled into it
  `BV_PROVE(lrb_data, !track_out || track_off_q || (track_filled_q && beat_data == track_data_q))

  // A null entry or one with an error response is marked on every beat
  `BV_PROVE(lrb_off, !track_out || beat_off == track_off_q)

  // After a bus reset no entry is owed a beat
  logic owed;

  always_comb begin
    owed = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid_q[e] && dut.lrb_count_q[e] != {1'b0, dut.lrb_beats_m1_q[e]} + 1'b1) owed = 1'b1;
    end
  end

  `BV_PROVE(lrb_abort, !abort_seen_q || !owed)

  // Empty exactly when nothing is allocated or waiting at the output
  `BV_PROVE(lrb_empty, empty == (ref_count_q == '0 && !beat_valid))

  // A full head entry is released within the limit unless the output stalls
  logic progress_ok;

  assign progress_ok = head_wait_q <= 4'(RELEASE_LIMIT) &&
      (!head_full || head_wait_q <= 4'(dut.lrb_drain_beat_q));
  `BV_PROVE(lrb_progress, progress_ok)

  // Invariants that make the properties inductive: the buffer's state matches the
  // reference entry by entry, and the tracked beat sits in the RAM, the read stage or
  // the output queue, at the place its sequence number gives
  logic [ID_W-1:0] head_id;
  logic [SEQ_W-1:0] head_seq;
  logic [OUT_W-1:0] out_count;
  logic [SEQ_W-1:0] out_ahead;
  logic [SEQ_W-1:0] track_pos;
  logic inv_entries;
  logic inv_order;
  logic inv_track;
  logic [SEQ_W-1:0] next_seq;
  logic [BEAT_W:0] beats;

  assign head_id = dut.lrb_head_q;
  assign out_count = OUT_W'(dut.lrb_out_count);
  assign out_ahead = SEQ_W'(out_count) + SEQ_W'(dut.lrb_rd_valid_q);
  assign head_seq = valid_q[head_id] ? ref_seq_q[head_id] + SEQ_W'(dut.lrb_drain_beat_q) :
      alloc_seq_q;
  assign track_pos = track_seq_q - out_seq_q;

  // The next entry is indexed with a modulo. A size cast of e + 1 gave read_slang a
  // wrong index here and a false induction failure.
  always_comb begin
    inv_entries = 1'b1;
    inv_order   = 1'b1;
    next_seq    = '0;
    beats       = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (ref_live[e]) begin
        beats = {1'b0, ref_beats_m1_q[e]} + 1'b1;
        if (dut.lrb_null_q[e] != ref_null_q[e] || dut.lrb_err_q[e] != ref_err_q[e] ||
            dut.lrb_beats_m1_q[e] != ref_beats_m1_q[e] || dut.lrb_resp_q[e] != ref_resp_q[e] ||
            dut.lrb_addr_q[e] != ref_addr_q[e])
          inv_entries = 1'b0;
        if (dut.lrb_count_q[e] != (ref_null_q[e] ? beats : ref_fills_q[e]) ||
            ref_fills_q[e] > beats || (ref_null_q[e] && ref_fills_q[e] != '0) ||
            (!ref_err_q[e] && ref_resp_q[e] != '0))
          inv_entries = 1'b0;
        if (released[e] && !ref_full[e]) inv_entries = 1'b0;
        next_seq = ref_seq_q[e] + SEQ_W'(ref_beats_m1_q[e]) + 1'b1;
        if (ref_newest[e] ? alloc_seq_q != next_seq : ref_seq_q[(e+1)%ENTRIES] != next_seq)
          inv_order = 1'b0;
      end
    end
  end

  logic pointers_ok;
  logic drain_ok;
  logic out_ok;

  assign pointers_ok = dut.lrb_tail_q == ref_tail_q &&
      head_id == ref_head_q + ID_W'(release_seen) && ref_tail_q == ref_head_q + ID_W'(ref_count_q);
  assign drain_ok = dut.lrb_drain_beat_q <= dut.lrb_beats_m1_q[head_id] &&
      (dut.lrb_drain_beat_q == '0 || (valid_q[head_id] && ref_full[head_id]));
  assign out_ok = out_seq_q + out_ahead == head_seq &&
      out_count + OUT_W'(dut.lrb_rd_valid_q) <= OUT_W'(2) &&
      dut.u_out.fifo_wr_q == dut.u_out.fifo_rd_q + dut.u_out.fifo_count_q[0];
  `BV_PROVE(lrb_inv_pointers, pointers_ok && drain_ok)
  `BV_PROVE(lrb_inv_entries, inv_entries)
  `BV_PROVE(lrb_inv_order, inv_order && out_ok)

  // Where the tracked beat is, and what it holds there
  logic [  DATA_W:0] track_slot;
  logic [DATA_W-1:0] track_row;
  logic [DATA_W-1:0] rd_data;
  logic [ ROW_W-1:0] track_addr;

  assign track_addr = {track_id_q, track_beat_q};
  assign track_slot = dut.u_out.fifo_data_q[dut.u_out.fifo_rd_q + track_pos[0]];
  assign rd_data    = dut.lrb_ram_data;

  // The RAM wrapper maps the product's 128 rows onto macros and other sizes onto flops
  generate
    if (ROWS == 128 && DATA_W % 64 == 0) begin : g_row_macro
      for (genvar m = 0; m < DATA_W / 64; m++) begin : g_col
        assign track_row[m*64+:64] = dut.u_ram.g_macro.g_col[m].u_macro.mem[track_addr];
      end
    end else begin : g_row_flops
      assign track_row = dut.u_ram.g_flops.ram_mem_q[track_addr];
    end
  endgenerate

  always_comb begin
    inv_track = track_on_q || !track_held_q;
    if (track_on_q) begin
      if (track_pos >= alloc_seq_q - out_seq_q) inv_track = 1'b0;
      if (track_filled_q && ref_null_q[track_id_q] && track_held_q) inv_track = 1'b0;
      if (track_pos < SEQ_W'(out_count)) begin
        if (track_slot[DATA_W] != track_off_q ||
            (!track_off_q && (!track_filled_q || track_slot[DATA_W-1:0] != track_data_q)))
          inv_track = 1'b0;
      end else if (track_pos == SEQ_W'(out_count) && dut.lrb_rd_valid_q) begin
        if (dut.lrb_rd_off_q != track_off_q ||
            (!track_off_q && (!track_filled_q || rd_data != track_data_q)))
          inv_track = 1'b0;
      end else begin
        if (!track_held_q || !valid_q[track_id_q] ||
            track_seq_q != ref_seq_q[track_id_q] + SEQ_W'(track_beat_q) ||
            track_beat_q > ref_beats_m1_q[track_id_q] ||
            (!track_off_q && track_filled_q != (ref_fills_q[track_id_q] > {1'b0, track_beat_q})) ||
            (track_filled_q && track_row != track_data_q))
          inv_track = 1'b0;
      end
      if (track_held_q && (!ref_live[track_id_q] ||
          track_seq_q != ref_seq_q[track_id_q] + SEQ_W'(track_beat_q) ||
          track_off_q != (ref_null_q[track_id_q] || ref_err_q[track_id_q])))
        inv_track = 1'b0;
    end
  end

  `BV_PROVE(lrb_inv_track, inv_track)

endmodule
