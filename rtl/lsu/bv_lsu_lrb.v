// Load reorder buffer
//
// Every AXI read owns one entry, and the entry index is the ARID. Entries are
// allocated and released in order; beats arrive in any order between entries
// and are written into a 1R1W RAM at row {entry, beat}. The head entry drains
// beat by beat through a two-beat output queue once all its beats are in, so a
// failing read (any beat answered SLVERR or DECERR) is marked on every beat. An
// abort (bus-side reset) completes every entry still owed data as failed.
module bv_lsu_lrb #(
    parameter integer LANES = 4,
    parameter integer ENTRIES = 32,
    parameter integer BEATS = 4,
    parameter integer ADDR_W = 56,
    parameter integer DATA_W = LANES * 64,
    parameter integer ID_W = $clog2(ENTRIES),
    parameter integer BEAT_W = $clog2(BEATS)
) (
    input  wire              clk,
    input  wire              rst_n,
    // allocation
    input  wire              lrb_alloc_valid,
    input  wire              lrb_alloc_null,
    input  wire [BEAT_W-1:0] lrb_alloc_beats_m1,
    input  wire [ADDR_W-1:0] lrb_alloc_addr,
    output wire              lrb_alloc_ready,
    output wire [  ID_W-1:0] lrb_alloc_id,
    // read data
    input  wire              lrb_fill_valid,
    input  wire [  ID_W-1:0] lrb_fill_id,
    input  wire [DATA_W-1:0] lrb_fill_data,
    input  wire [       1:0] lrb_fill_resp,
    input  wire              lrb_abort,
    output wire              lrb_done_valid,
    output wire [  ID_W-1:0] lrb_done_id,
    output wire              lrb_done_err,
    output wire [       1:0] lrb_done_resp,
    // the address of the entry completed in the cycle before
    output wire [ADDR_W-1:0] lrb_done_addr,
    // in-order beats
    output wire              lrb_beat_valid,
    output wire [DATA_W-1:0] lrb_beat_data,
    output wire              lrb_beat_off,
    input  wire              lrb_beat_pop,
    output wire              lrb_empty
);

  localparam integer ROW_W = ID_W + BEAT_W;
  localparam integer ROWS = ENTRIES * BEATS;
  localparam [ID_W-1:0] LAST_ID = ENTRIES[ID_W-1:0] - 1'b1;

  reg  [ENTRIES-1:0] lrb_valid_q;
  reg  [ENTRIES-1:0] lrb_null_q;
  reg  [ENTRIES-1:0] lrb_err_q;
  reg  [   BEAT_W:0] lrb_count_q      [0:ENTRIES-1];
  reg  [ BEAT_W-1:0] lrb_beats_m1_q   [0:ENTRIES-1];
  reg  [        1:0] lrb_resp_q       [0:ENTRIES-1];
  reg  [ ADDR_W-1:0] lrb_addr_q       [0:ENTRIES-1];
  reg  [   ID_W-1:0] lrb_head_q;
  reg  [   ID_W-1:0] lrb_tail_q;
  reg  [ BEAT_W-1:0] lrb_drain_beat_q;
  reg  [   ID_W-1:0] lrb_done_id_q;

  // read stage and output queue
  reg                lrb_rd_valid_q;
  reg                lrb_rd_off_q;
  wire [        2:0] lrb_out_count;
  wire               lrb_out_push;
  wire [ DATA_W-1:0] lrb_ram_data;
  wire               lrb_head_ready;
  wire               lrb_head_last;
  wire               lrb_rd_fire;
  wire               lrb_fill_err;
  wire               lrb_fill_last;
  wire [   BEAT_W:0] lrb_fill_count;

  // allocation at the tail
  assign lrb_alloc_ready = !lrb_valid_q[lrb_tail_q];
  assign lrb_alloc_id = lrb_tail_q;

  // fill
  assign lrb_fill_count = lrb_count_q[lrb_fill_id];
  assign lrb_fill_last = lrb_fill_count[BEAT_W-1:0] == lrb_beats_m1_q[lrb_fill_id];
  assign lrb_fill_err = lrb_fill_resp == 2'd2 || lrb_fill_resp == 2'd3;
  assign lrb_done_valid = lrb_fill_valid && lrb_fill_last;
  assign lrb_done_id = lrb_fill_id;
  assign lrb_done_err = lrb_err_q[lrb_fill_id] || lrb_fill_err;
  // A burst reports the code of its first failing beat
  assign lrb_done_resp = lrb_fill_err && !lrb_err_q[lrb_fill_id] ? lrb_fill_resp :
      lrb_resp_q[lrb_fill_id];
  // The fill ID comes from the port late in the cycle, so the wide address select
  // waits for it in a register. The entry cannot be released before then.
  assign lrb_done_addr = lrb_addr_q[lrb_done_id_q];

  // drain of complete head entries
  assign lrb_head_ready = lrb_valid_q[lrb_head_q] &&
      lrb_count_q[lrb_head_q] == {1'b0, lrb_beats_m1_q[lrb_head_q]} + 1'b1;
  assign lrb_head_last = lrb_drain_beat_q == lrb_beats_m1_q[lrb_head_q];
  assign lrb_rd_fire = lrb_head_ready &&
      ({1'b0, lrb_out_count} + {3'd0, lrb_rd_valid_q}) < 4'd2 + {3'd0, lrb_beat_pop};
  assign lrb_out_push = lrb_rd_valid_q;
  assign lrb_empty = lrb_valid_q == {ENTRIES{1'b0}} && !lrb_rd_valid_q && lrb_out_count == 3'd0;

  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrb_valid_q      <= {ENTRIES{1'b0}};
      lrb_null_q       <= {ENTRIES{1'b0}};
      lrb_err_q        <= {ENTRIES{1'b0}};
      lrb_head_q       <= {ID_W{1'b0}};
      lrb_tail_q       <= {ID_W{1'b0}};
      lrb_drain_beat_q <= {BEAT_W{1'b0}};
      lrb_rd_valid_q   <= 1'b0;
      lrb_rd_off_q     <= 1'b0;
      for (e = 0; e < ENTRIES; e = e + 1) begin
        lrb_count_q[e]    <= {(BEAT_W + 1) {1'b0}};
        lrb_beats_m1_q[e] <= {BEAT_W{1'b0}};
        lrb_resp_q[e]     <= 2'd0;
      end
    end else begin
      // allocate
      if (lrb_alloc_valid) begin
        lrb_valid_q[lrb_tail_q] <= 1'b1;
        lrb_null_q[lrb_tail_q] <= lrb_alloc_null;
        lrb_err_q[lrb_tail_q] <= 1'b0;
        lrb_resp_q[lrb_tail_q] <= 2'd0;
        lrb_beats_m1_q[lrb_tail_q] <= lrb_alloc_beats_m1;
        lrb_count_q[lrb_tail_q]    <= lrb_alloc_null ? {1'b0, lrb_alloc_beats_m1} + 1'b1 :
            {(BEAT_W + 1) {1'b0}};
        lrb_tail_q <= lrb_tail_q == LAST_ID ? {ID_W{1'b0}} : lrb_tail_q + 1'b1;
      end

      // fill
      if (lrb_fill_valid) begin
        lrb_count_q[lrb_fill_id] <= lrb_fill_count + 1'b1;
        if (lrb_fill_err) begin
          lrb_err_q[lrb_fill_id] <= 1'b1;
          if (!lrb_err_q[lrb_fill_id]) begin
            lrb_resp_q[lrb_fill_id] <= lrb_fill_resp;
          end
        end
      end

      // Reads lost at a bus reset. No fill or read allocation can meet the abort,
      // because the AXI side is in reset in that cycle.
      if (lrb_abort) begin
        for (e = 0; e < ENTRIES; e = e + 1) begin
          if (lrb_valid_q[e] && lrb_count_q[e] != {1'b0, lrb_beats_m1_q[e]} + 1'b1) begin
            lrb_count_q[e] <= {1'b0, lrb_beats_m1_q[e]} + 1'b1;
            lrb_err_q[e]   <= 1'b1;
          end
        end
      end

      // drain read and release
      lrb_rd_valid_q <= lrb_rd_fire;
      if (lrb_rd_fire) begin
        lrb_rd_off_q <= lrb_null_q[lrb_head_q] || lrb_err_q[lrb_head_q];
        if (lrb_head_last) begin
          lrb_valid_q[lrb_head_q] <= 1'b0;
          lrb_drain_beat_q        <= {BEAT_W{1'b0}};
          lrb_head_q              <= lrb_head_q == LAST_ID ? {ID_W{1'b0}} : lrb_head_q + 1'b1;
        end else begin
          lrb_drain_beat_q <= lrb_drain_beat_q + 1'b1;
        end
      end
    end
  end

  // Error addresses
  always @(posedge clk) begin
    lrb_done_id_q <= lrb_fill_id;
    if (lrb_alloc_valid) begin
      lrb_addr_q[lrb_tail_q] <= lrb_alloc_addr;
    end
  end

  bv_ram_1r1w #(
      .DEPTH (ROWS),
      .WIDTH (DATA_W),
      .ADDR_W(ROW_W)
  ) u_ram (
      .clk        (clk),
      .ram_wr_en  (lrb_fill_valid),
      .ram_wr_addr({lrb_fill_id, lrb_fill_count[BEAT_W-1:0]}),
      .ram_wr_data(lrb_fill_data),
      .ram_rd_en  (lrb_rd_fire),
      .ram_rd_addr({lrb_head_q, lrb_drain_beat_q}),
      .ram_rd_data(lrb_ram_data)
  );

  // Output queue
  bv_lsu_fifo #(
      .DEPTH(2),
      .WIDTH(DATA_W + 1)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push      (lrb_out_push),
      .push_data ({lrb_rd_off_q, lrb_ram_data}),
      .pop       (lrb_beat_pop),
      .head_valid(lrb_beat_valid),
      .head_data ({lrb_beat_off, lrb_beat_data}),
      .count     (lrb_out_count[1:0])
  );
  assign lrb_out_count[2] = 1'b0;

endmodule
