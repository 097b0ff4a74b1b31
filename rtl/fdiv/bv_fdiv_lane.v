// One lane of the divider: walks the active elements of its 64 bits through the core
module bv_fdiv_lane #(
    parameter integer MW = 53,
    parameter integer HAS_FP64 = 1,
    parameter integer HAS_FP16 = 1
) (
    clk,
    rst_n,
    lane_start,
    lane_fmt,
    lane_sqrt,
    lane_rm,
    lane_a,
    lane_b,
    lane_act,
    lane_busy,
    lane_res,
    lane_flags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_fdiv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire lane_start;
  input wire [BV_SEW_W-1:0] lane_fmt;
  input wire lane_sqrt;
  input wire [BV_RM_W-1:0] lane_rm;
  input wire [BV_LANE_W-1:0] lane_a;
  input wire [BV_LANE_W-1:0] lane_b;
  input wire [FDIV_LANE_SLOTS-1:0] lane_act;
  output wire lane_busy;
  output reg [BV_LANE_W-1:0] lane_res;
  output reg [BV_FFLAGS_W-1:0] lane_flags;

  reg [FDIV_LANE_SLOTS-1:0] pend;
  reg [BV_SEW_W-1:0] fmt_q;
  reg sqrt_q;
  reg [BV_RM_W-1:0] rm_q;
  reg [BV_LANE_W-1:0] a_q;
  reg [BV_LANE_W-1:0] b_q;
  reg [FDIV_SLOT_IDX_W-1:0] slot_q;

  wire core_busy;
  wire core_done;
  wire [BV_LANE_W-1:0] core_res;
  wire [BV_FFLAGS_W-1:0] core_flags;

  // Next element, lowest slot first
  reg [FDIV_SLOT_IDX_W-1:0] next_slot;
  always @(*) begin
    next_slot = 2'd3;
    if (pend[2]) next_slot = 2'd2;
    if (pend[1]) next_slot = 2'd1;
    if (pend[0]) next_slot = 2'd0;
  end

  wire core_start = (|pend) & ~core_busy;
  localparam [5:0] HALF_STEP = BV_FP16_W[5:0];
  localparam [5:0] WORD_STEP = BV_FP32_W[5:0];
  wire [5:0] elem_shift = (fmt_q == BV_SEW_16) ? next_slot * HALF_STEP : next_slot[0] * WORD_STEP;
  wire [BV_LANE_W-1:0] elem_a = a_q >> elem_shift;
  wire [BV_LANE_W-1:0] elem_b = b_q >> elem_shift;

  assign lane_busy = (|pend) | core_busy | core_done;

  bv_fdiv_core #(
      .MW(MW),
      .HAS_FP64(HAS_FP64),
      .HAS_FP16(HAS_FP16)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .core_start(core_start),
      .core_fmt(fmt_q),
      .core_sqrt(sqrt_q),
      .core_rm(rm_q),
      .core_a(elem_a),
      .core_b(elem_b),
      .core_busy(core_busy),
      .core_done(core_done),
      .core_res(core_res),
      .core_flags(core_flags)
  );

  // Element walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend <= {FDIV_LANE_SLOTS{1'b0}};
      lane_flags <= {BV_FFLAGS_W{1'b0}};
    end else if (lane_start) begin
      pend <= lane_act;
      lane_flags <= {BV_FFLAGS_W{1'b0}};
    end else begin
      if (core_start) begin
        pend[next_slot] <= 1'b0;
      end
      if (core_done) begin
        lane_flags <= lane_flags | core_flags;
      end
    end
  end

  always @(posedge clk) begin
    if (lane_start) begin
      fmt_q <= lane_fmt;
      sqrt_q <= lane_sqrt;
      rm_q <= lane_rm;
      a_q <= lane_a;
      b_q <= lane_b;
      lane_res <= {BV_LANE_W{1'b0}};
    end else begin
      if (core_start) begin
        slot_q <= next_slot;
      end
      if (core_done) begin
        case (fmt_q)
          BV_SEW_16: lane_res[slot_q*BV_FP16_W+:BV_FP16_W] <= core_res[BV_FP16_W-1:0];
          BV_SEW_32: lane_res[slot_q[0]*BV_FP32_W+:BV_FP32_W] <= core_res[BV_FP32_W-1:0];
          default:   lane_res <= core_res;
        endcase
      end
    end
  end

endmodule
