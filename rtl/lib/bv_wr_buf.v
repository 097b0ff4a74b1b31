// Elastic register-file write buffer of an execution unit, with its broadcasts
//
// A step that will produce a write reserves its place at issue, so results never
// wait for room. The head slice is requested once the sequencer gives write
// permission and is then held until granted. A granted write is broadcast the
// next cycle, and the last write of a micro-op completes it the cycle after with
// the status gathered over its steps (fflags or vxsat). With NOWR set, an entry
// can also carry no write at all: it leaves in its turn without a register file
// request or broadcast, and still completes its micro-op when it is the last.
module bv_wr_buf #(
    parameter integer DEPTH  = 8,
    parameter integer STAT_W = 5,
    parameter integer NOWR   = 0
) (
    clk,
    rst_n,
    wb_reserve,
    wb_room,
    wb_push,
    wb_push_slice,
    wb_push_tag,
    wb_push_data,
    wb_push_be,
    wb_push_last,
    wb_push_stat,
    wb_push_nowr,
    wrp_tag,
    seq_wrp_ok,
    wr_valid,
    wr_slice,
    wr_tag,
    wr_data,
    wr_be,
    vrf_wr_grant,
    wrb_valid,
    wrb_tag,
    wrb_slices,
    cmp_valid,
    cmp_tag,
    cmp_stat
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam [PTR_W-1:0] LAST_PTR = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [COUNT_W-1:0] LIMIT = DEPTH[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;

  // Reservation at issue
  input wire wb_reserve;
  output wire wb_room;

  // Results
  input wire wb_push;
  input wire [BV_SLICE_IDX_W-1:0] wb_push_slice;
  input wire [BV_TAG_W-1:0] wb_push_tag;
  input wire [BV_SLICE_W-1:0] wb_push_data;
  input wire [BV_SLICE_BYTES-1:0] wb_push_be;
  input wire wb_push_last;
  input wire [STAT_W-1:0] wb_push_stat;
  input wire wb_push_nowr;

  // Register file write
  output wire [BV_TAG_W-1:0] wrp_tag;
  input wire [BV_NUM_SLICES-1:0] seq_wrp_ok;
  output wire wr_valid;
  output wire [BV_SLICE_IDX_W-1:0] wr_slice;
  output wire [BV_TAG_W-1:0] wr_tag;
  output wire [BV_SLICE_W-1:0] wr_data;
  output wire [BV_SLICE_BYTES-1:0] wr_be;
  input wire vrf_wr_grant;

  // Write broadcast and completion
  output reg wrb_valid;
  output reg [BV_TAG_W-1:0] wrb_tag;
  output reg [BV_NUM_SLICES-1:0] wrb_slices;
  output reg cmp_valid;
  output reg [BV_TAG_W-1:0] cmp_tag;
  output reg [STAT_W-1:0] cmp_stat;

  // Entry fields
  localparam integer STAT_LSB = 0;
  localparam integer LAST_BIT = STAT_LSB + STAT_W;
  localparam integer TAG_LSB = LAST_BIT + 1;
  localparam integer BE_LSB = TAG_LSB + BV_TAG_W;
  localparam integer DATA_LSB = BE_LSB + BV_SLICE_BYTES;
  localparam integer SLICE_LSB = DATA_LSB + BV_SLICE_W;
  localparam integer NOWR_BIT = SLICE_LSB + BV_SLICE_IDX_W;
  localparam integer ENTRY_W = NOWR_BIT + ((NOWR != 0) ? 1 : 0);

  reg [ENTRY_W-1:0] wbuf[0:DEPTH-1];
  reg [PTR_W-1:0] wb_rd;
  reg [PTR_W-1:0] wb_wr;
  reg [COUNT_W-1:0] wb_count;
  reg [COUNT_W-1:0] wres;
  reg wr_hold;
  wire [ENTRY_W-1:0] wb_head = wbuf[wb_rd];
  wire wb_last = wb_head[LAST_BIT];
  wire [STAT_W-1:0] wb_stat = wb_head[STAT_LSB+:STAT_W];
  wire wb_nowr;
  wire [ENTRY_W-1:0] wb_entry_in;

  generate
    if (NOWR != 0) begin : g_nowr
      assign wb_nowr = wb_head[NOWR_BIT];
      assign wb_entry_in = {
        wb_push_nowr,
        wb_push_slice,
        wb_push_data,
        wb_push_be,
        wb_push_tag,
        wb_push_last,
        wb_push_stat
      };
    end else begin : g_wr_only
      assign wb_nowr = 1'b0;
      assign wb_entry_in = {
        wb_push_slice, wb_push_data, wb_push_be, wb_push_tag, wb_push_last, wb_push_stat
      };
      // Every entry of this buffer writes
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_nowr = wb_push_nowr;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  wire wb_pop = (wr_valid & vrf_wr_grant) | ((wb_count != {COUNT_W{1'b0}}) & wb_nowr);

  assign wb_room = (wres < LIMIT);
  assign wr_slice = wb_head[SLICE_LSB+:BV_SLICE_IDX_W];
  assign wr_data = wb_head[DATA_LSB+:BV_SLICE_W];
  assign wr_be = wb_head[BE_LSB+:BV_SLICE_BYTES];
  assign wr_tag = wb_head[TAG_LSB+:BV_TAG_W];
  assign wrp_tag = wr_tag;
  assign wr_valid = (wb_count != {COUNT_W{1'b0}}) & ~wb_nowr & (wr_hold | seq_wrp_ok[wr_slice]);

  always @(posedge clk) begin
    if (wb_push) begin
      wbuf[wb_wr] <= wb_entry_in;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_rd <= {PTR_W{1'b0}};
      wb_wr <= {PTR_W{1'b0}};
      wb_count <= {COUNT_W{1'b0}};
      wr_hold <= 1'b0;
      wres <= {COUNT_W{1'b0}};
    end else begin
      wr_hold <= wr_valid & ~vrf_wr_grant;
      if (wb_push) begin
        wb_wr <= (wb_wr == LAST_PTR) ? {PTR_W{1'b0}} : wb_wr + 1'b1;
      end
      if (wb_pop) begin
        wb_rd <= (wb_rd == LAST_PTR) ? {PTR_W{1'b0}} : wb_rd + 1'b1;
      end
      wb_count <= wb_count + {{(COUNT_W - 1) {1'b0}}, wb_push} - {{(COUNT_W - 1) {1'b0}}, wb_pop};
      wres <= wres + {{(COUNT_W - 1) {1'b0}}, wb_reserve} - {{(COUNT_W - 1) {1'b0}}, wb_pop};
    end
  end

  // Write broadcast, then completion
  reg cmp_pend;
  reg [BV_TAG_W-1:0] cmp_pend_tag;
  reg [STAT_W-1:0] cmp_pend_stat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrb_valid <= 1'b0;
      wrb_tag <= {BV_TAG_W{1'b0}};
      wrb_slices <= {BV_NUM_SLICES{1'b0}};
      cmp_pend <= 1'b0;
      cmp_pend_tag <= {BV_TAG_W{1'b0}};
      cmp_pend_stat <= {STAT_W{1'b0}};
      cmp_valid <= 1'b0;
      cmp_tag <= {BV_TAG_W{1'b0}};
      cmp_stat <= {STAT_W{1'b0}};
    end else begin
      wrb_valid <= wb_pop & ~wb_nowr;
      wrb_tag <= wr_tag;
      wrb_slices <= {{(BV_NUM_SLICES - 1) {1'b0}}, 1'b1} << wr_slice;
      cmp_pend <= wb_pop & wb_last;
      cmp_pend_tag <= wr_tag;
      cmp_pend_stat <= wb_stat;
      cmp_valid <= cmp_pend;
      cmp_tag <= cmp_pend_tag;
      cmp_stat <= cmp_pend_stat;
    end
  end

endmodule
