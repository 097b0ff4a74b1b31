// Field split, class and normalization of one divide or square-root operand
module bv_fdiv_unpack #(
    parameter integer MW = 53,
    parameter integer HAS_FP64 = 1,
    parameter integer HAS_FP16 = 1
) (
    fmt,
    x,
    sign,
    is_zero,
    is_inf,
    is_nan,
    is_snan,
    exponent,
    mant
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_fdiv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BV_SEW_W-1:0] fmt;
  input wire [BV_LANE_W-1:0] x;
  output reg sign;
  output reg is_zero;
  output reg is_inf;
  output reg is_nan;
  output reg is_snan;
  output reg [FDIV_EXP_W-1:0] exponent;
  output reg [MW-1:0] mant;

  integer i;

  wire is_d = (HAS_FP64 != 0) && (fmt == BV_SEW_64);
  wire is_h = (HAS_FP16 != 0) && (fmt == BV_SEW_16);

  localparam integer XW = BV_FP64_EXP_W;
  localparam integer FW = BV_FP64_FRAC_W;

  reg [XW-1:0] exp_field;
  reg [FDIV_EXP_W-1:0] bias;
  reg exp_ones;
  reg frac_zero;
  reg quiet_bit;
  // The significand is left-aligned in FP64 width, narrow formats leave zeros below
  /* verilator lint_off UNUSEDSIGNAL */
  reg [FW:0] mant_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MW-1:0] mant_raw;
  reg [6:0] lead_zeros;

  always @(*) begin
    // Field split
    if (is_d) begin
      sign = x[BV_FP64_W-1];
      exp_field = x[FW+:XW];
      exp_ones = &x[FW+:XW];
      frac_zero = (x[0+:FW] == {FW{1'b0}});
      quiet_bit = x[FW-1];
      bias = BV_FP64_BIAS[FDIV_EXP_W-1:0];
      mant_full = {x[FW+:XW] != {XW{1'b0}}, x[0+:FW]};
    end else if (is_h) begin
      sign = x[BV_FP16_W-1];
      exp_field = {{(XW - BV_FP16_EXP_W) {1'b0}}, x[BV_FP16_FRAC_W+:BV_FP16_EXP_W]};
      exp_ones = &x[BV_FP16_FRAC_W+:BV_FP16_EXP_W];
      frac_zero = (x[0+:BV_FP16_FRAC_W] == {BV_FP16_FRAC_W{1'b0}});
      quiet_bit = x[BV_FP16_FRAC_W-1];
      bias = BV_FP16_BIAS[FDIV_EXP_W-1:0];
      mant_full = {
        x[BV_FP16_FRAC_W+:BV_FP16_EXP_W] != {BV_FP16_EXP_W{1'b0}},
        x[0+:BV_FP16_FRAC_W],
        {(FW - BV_FP16_FRAC_W) {1'b0}}
      };
    end else begin
      sign = x[BV_FP32_W-1];
      exp_field = {{(XW - BV_FP32_EXP_W) {1'b0}}, x[BV_FP32_FRAC_W+:BV_FP32_EXP_W]};
      exp_ones = &x[BV_FP32_FRAC_W+:BV_FP32_EXP_W];
      frac_zero = (x[0+:BV_FP32_FRAC_W] == {BV_FP32_FRAC_W{1'b0}});
      quiet_bit = x[BV_FP32_FRAC_W-1];
      bias = BV_FP32_BIAS[FDIV_EXP_W-1:0];
      mant_full = {
        x[BV_FP32_FRAC_W+:BV_FP32_EXP_W] != {BV_FP32_EXP_W{1'b0}},
        x[0+:BV_FP32_FRAC_W],
        {(FW - BV_FP32_FRAC_W) {1'b0}}
      };
    end
    mant_raw = mant_full[FW-:MW];

    // Class
    is_zero = (exp_field == {XW{1'b0}}) && frac_zero;
    is_inf = exp_ones && frac_zero;
    is_nan = exp_ones && !frac_zero;
    is_snan = is_nan && !quiet_bit;

    // Subnormals are normalized here, so the recurrence always sees a leading one
    lead_zeros = MW[6:0];
    for (i = 0; i < MW; i = i + 1) begin
      if (mant_raw[i]) begin
        lead_zeros = MW[6:0] - 7'd1 - i[6:0];
      end
    end
    mant = mant_raw << lead_zeros;
    exponent = ((exp_field == {XW{1'b0}}) ? {{(FDIV_EXP_W - 1) {1'b0}}, 1'b1} :
        {{(FDIV_EXP_W - XW) {1'b0}}, exp_field}) - bias - {{(FDIV_EXP_W - 7) {1'b0}}, lead_zeros};
  end

endmodule
