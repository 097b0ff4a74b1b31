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

  reg [10:0] exp_field;
  reg [FDIV_EXP_W-1:0] bias;
  reg exp_ones;
  reg frac_zero;
  reg quiet_bit;
  // The significand is left-aligned in FP64 width, narrow formats leave zeros below
  /* verilator lint_off UNUSEDSIGNAL */
  reg [52:0] mant_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MW-1:0] mant_raw;
  reg [6:0] lead_zeros;

  always @(*) begin
    // Field split
    if (is_d) begin
      sign = x[63];
      exp_field = x[62:52];
      exp_ones = &x[62:52];
      frac_zero = (x[51:0] == 52'd0);
      quiet_bit = x[51];
      bias = 14'd1023;
      mant_full = {x[62:52] != 11'd0, x[51:0]};
    end else if (is_h) begin
      sign = x[15];
      exp_field = {6'd0, x[14:10]};
      exp_ones = &x[14:10];
      frac_zero = (x[9:0] == 10'd0);
      quiet_bit = x[9];
      bias = 14'd15;
      mant_full = {x[14:10] != 5'd0, x[9:0], 42'd0};
    end else begin
      sign = x[31];
      exp_field = {3'd0, x[30:23]};
      exp_ones = &x[30:23];
      frac_zero = (x[22:0] == 23'd0);
      quiet_bit = x[22];
      bias = 14'd127;
      mant_full = {x[30:23] != 8'd0, x[22:0], 29'd0};
    end
    mant_raw = mant_full[52-:MW];

    // Class
    is_zero = (exp_field == 11'd0) && frac_zero;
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
    exponent = ((exp_field == 11'd0) ? 14'd1 : {3'd0, exp_field}) - bias - {7'd0, lead_zeros};
  end

endmodule
