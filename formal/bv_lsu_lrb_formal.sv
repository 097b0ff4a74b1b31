// Proof harness for bv_lsu_lrb at two lanes

module bv_lsu_lrb_formal #(
    parameter int LANES = 2,
    parameter int ENTRIES = 32,
    parameter int BEATS = 4,
    parameter int ADDR_W = 56,
    localparam int DATA_W = LANES * 64,
    localparam int ID_W = $clog2(ENTRIES),
    localparam int BEAT_W = $clog2(BEATS)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              alloc_valid,
    input logic              alloc_null,
    input logic [BEAT_W-1:0] alloc_beats_m1,
    input logic [ADDR_W-1:0] alloc_addr,
    input logic              fill_valid,
    input logic [  ID_W-1:0] fill_id,
    input logic [DATA_W-1:0] fill_data,
    input logic [       1:0] fill_resp,
    input logic              beat_pop,
    input logic              track_start,
    input logic [BEAT_W-1:0] track_beat
);

`ifndef BV_PROVE
`ifdef FORMAL
  `define BV_PROVE(name, expr) always_comb if (rst_n) name: assert (expr);
`else
  `define BV_PROVE(name, expr) name: assert property (@(posedge clk) disable iff (!rst_n) expr);
`endif
`endif

  localparam int SEQ_W = 12;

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
      .lrb_abort         (1'b0),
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
  logic [ENTRIES-1:0] ref_live;
  logic [ENTRIES-1:0] ref_wait;
  logic [   BEAT_W:0] ref_fills_q   [ENTRIES];
  logic [ BEAT_W-1:0] ref_beats_m1_q[ENTRIES];
  logic [ENTRIES-1:0] ref_null_q;

  function automatic logic [ID_W-1:0] age(input int entry, input logic [ID_W-1:0] head);
    return ID_W'(entry) - head;
  endfunction

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      ref_live[e] = {1'b0, age(e, ref_head_q)} < ref_count_q;
      ref_wait[e] = ref_live[e] && !ref_null_q[e] && ref_fills_q[e] <= {1'b0, ref_beats_m1_q[e]};
    end
  end

  // An entry leaves the valid set when its last beat is read from the RAM
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0] prev_valid_q;
  logic [ENTRIES-1:0] released;
  logic [ENTRIES-1:0] alloc_mask;

  assign valid_q    = dut.lrb_valid_q;
  assign released   = prev_valid_q & ~valid_q;
  assign alloc_mask = alloc_valid ? ENTRIES'(1) << ref_tail_q : '0;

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

  wire               fill_err = fill_resp == 2'd2 || fill_resp == 2'd3;
  wire               track_fill = track_held_q && fill_valid && fill_id == track_id_q;
  assign track_out = track_on_q && beat_pop && beat_valid && out_seq_q == track_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_tail_q     <= '0;
      ref_head_q     <= '0;
      ref_count_q    <= '0;
      ref_null_q     <= '0;
      prev_valid_q   <= '0;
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
      for (int e = 0; e < ENTRIES; e++) begin
        ref_fills_q[e]    <= '0;
        ref_beats_m1_q[e] <= '0;
      end
    end else begin
      if (alloc_valid) begin
        ref_tail_q                 <= ref_tail_q + 1'b1;
        ref_null_q[ref_tail_q]     <= alloc_null;
        ref_fills_q[ref_tail_q]    <= '0;
        ref_beats_m1_q[ref_tail_q] <= alloc_beats_m1;
        alloc_seq_q                <= alloc_seq_q + SEQ_W'(alloc_beats_m1) + 1'b1;
      end
      if (|released) begin
        ref_head_q <= ref_head_q + 1'b1;
      end
      ref_count_q <= ref_count_q + (ID_W + 1)'(alloc_valid) - (ID_W + 1)'(|released);
      if (fill_valid) begin
        ref_fills_q[fill_id] <= ref_fills_q[fill_id] + 1'b1;
      end
      prev_valid_q <= valid_q;
      if (beat_pop && beat_valid) begin
        out_seq_q <= out_seq_q + 1'b1;
      end

      // Tracking starts at one allocation chosen by the environment
      if (released[track_id_q]) begin
        track_held_q <= 1'b0;
      end
      if (alloc_valid && track_start && !track_on_q && track_beat <= alloc_beats_m1) begin
        track_on_q   <= 1'b1;
        track_held_q <= 1'b1;
        track_id_q   <= ref_tail_q;
        track_beat_q <= track_beat;
        track_seq_q  <= alloc_seq_q + SEQ_W'(track_beat);
        track_off_q  <= alloc_null;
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
        track_filled_q <= 1'b0;
      end
    end
  end

  // Environment: allocate only when ready, one AXI beat per allocated beat of a non-null
  // entry, and pop only a valid beat
  logic env_ok;

  always_comb begin
    env_ok = (!alloc_valid || alloc_ready) && (!fill_valid || ref_wait[fill_id]) &&
        (!beat_pop || beat_valid);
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

  // Allocation takes the entry after the last one allocated
  `BV_PROVE(lrb_alloc_order, !alloc_valid || alloc_id == ref_tail_q)

  // One entry at a time is released, the oldest live one
  `BV_PROVE(lrb_release_order, released == '0 || released == ENTRIES'(1) << ref_head_q)

  // The entries held are exactly the allocated, unreleased ones, so none is lost or
  // duplicated, and the output never runs ahead of allocation
  `BV_PROVE(
      lrb_count_bound,
      valid_q == (ref_live & ~released) && ref_count_q <= (ID_W + 1)'(ENTRIES) && alloc_seq_q - out_seq_q <= SEQ_W'(ENTRIES * BEATS + 3))

  // A fill is counted against its own entry
  `BV_PROVE(lrb_fill_live, !fill_valid || dut.lrb_count_q[fill_id] == ref_fills_q[fill_id])

  // The tracked beat leaves at its place in allocation order with the data filled into it
  `BV_PROVE(lrb_data, !track_out || track_off_q || (track_filled_q && beat_data == track_data_q))

  // A null entry or one with an error response is marked on every beat
  `BV_PROVE(lrb_off, !track_out || beat_off == track_off_q)

  // Empty exactly when nothing is allocated or waiting at the output
  `BV_PROVE(lrb_empty, !empty || (ref_count_q == '0 && !beat_valid))

endmodule
