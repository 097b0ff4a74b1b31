// Field split and class of one floating-point operand
module bv_fma_unpack #(
    parameter integer CW = 64,
    parameter integer MW = 53,
    parameter integer EXW = 14,
    parameter integer HAS_H = 1,
    parameter integer HAS_S = 1,
    parameter integer HAS_D = 1
) (
    x,
    fmt,
    sign,
    exponent,
    mant,
    is_zero,
    is_inf,
    is_nan,
    is_snan,
    is_sub
);

  // Shared constants, most of which this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_fma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [CW-1:0] x;
  input wire [FMA_FMT_W-1:0] fmt;
  output reg sign;
  output reg signed [EXW-1:0] exponent;
  output reg [MW-1:0] mant;
  output reg is_zero;
  output reg is_inf;
  output reg is_nan;
  output reg is_snan;
  output reg is_sub;

  reg [10:0] exp_field;
  reg [51:0] frac_field;
  reg exp_ones;
  reg exp_zero;
  reg frac_zero;
  reg quiet_bit;
  reg signed [EXW-1:0] bias;
  // Narrow slots keep only the top of the FP64-sized significand
  /* verilator lint_off UNUSEDSIGNAL */
  reg [52:0] mant_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg fmt_ok;
  wire [63:0] xw = {{(64 - CW) {1'b0}}, x};

  always @(*) begin
    exp_field = 11'd0;
    frac_field = 52'd0;
    sign = 1'b0;
    bias = 0;
    exp_ones = 1'b0;
    quiet_bit = 1'b0;
    fmt_ok = 1'b0;
    mant_full = 53'd0;

    // Field extraction per format
    case (fmt)
      FMA_FMT_H: begin
        if (HAS_H != 0) begin
          fmt_ok = 1'b1;
          sign = xw[15];
          exp_field = {6'd0, xw[14:10]};
          frac_field = {xw[9:0], 42'd0};
          exp_ones = &xw[14:10];
          quiet_bit = xw[9];
          bias = 15;
        end
      end
      FMA_FMT_S: begin
        if (HAS_S != 0) begin
          fmt_ok = 1'b1;
          sign = xw[31];
          exp_field = {3'd0, xw[30:23]};
          frac_field = {xw[22:0], 29'd0};
          exp_ones = &xw[30:23];
          quiet_bit = xw[22];
          bias = 127;
        end
      end
      FMA_FMT_D: begin
        if (HAS_D != 0) begin
          fmt_ok = 1'b1;
          sign = xw[63];
          exp_field = xw[62:52];
          frac_field = xw[51:0];
          exp_ones = &xw[62:52];
          quiet_bit = xw[51];
          bias = 1023;
        end
      end
      default: ;
    endcase

    exp_zero = (exp_field == 11'd0);
    frac_zero = (frac_field == 52'd0);

    // Classes
    is_zero = fmt_ok & exp_zero & frac_zero;
    is_sub = fmt_ok & exp_zero & ~frac_zero;
    is_inf = fmt_ok & exp_ones & frac_zero;
    is_nan = fmt_ok & exp_ones & ~frac_zero;
    is_snan = is_nan & ~quiet_bit;

    // Subnormals keep emin and an unnormalized significand
    if (exp_zero) begin
      exponent = 1 - bias;
    end else begin
      exponent = $signed({{(EXW - 11) {1'b0}}, exp_field}) - bias;
    end
    mant_full = {~exp_zero, frac_field};
    mant = mant_full[52-:MW];
  end

endmodule
