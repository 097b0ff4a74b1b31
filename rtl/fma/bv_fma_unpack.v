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

  localparam integer XW = BV_FP64_EXP_W;
  localparam integer FW = BV_FP64_FRAC_W;

  reg [XW-1:0] exp_field;
  reg [FW-1:0] frac_field;
  reg exp_ones;
  reg exp_zero;
  reg frac_zero;
  reg quiet_bit;
  reg signed [EXW-1:0] bias;
  // Narrow slots keep only the top of the FP64-sized significand
  /* verilator lint_off UNUSEDSIGNAL */
  reg [FW:0] mant_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg fmt_ok;
  wire [BV_FP64_W-1:0] xw = {{(BV_FP64_W - CW) {1'b0}}, x};

  always @(*) begin
    exp_field = {XW{1'b0}};
    frac_field = {FW{1'b0}};
    sign = 1'b0;
    bias = 0;
    exp_ones = 1'b0;
    quiet_bit = 1'b0;
    fmt_ok = 1'b0;
    mant_full = {(FW + 1) {1'b0}};

    // Field extraction per format
    case (fmt)
      FMA_FMT_H: begin
        if (HAS_H != 0) begin
          fmt_ok = 1'b1;
          sign = xw[BV_FP16_W-1];
          exp_field = {{(XW - BV_FP16_EXP_W) {1'b0}}, xw[BV_FP16_FRAC_W+:BV_FP16_EXP_W]};
          frac_field = {xw[0+:BV_FP16_FRAC_W], {(FW - BV_FP16_FRAC_W) {1'b0}}};
          exp_ones = &xw[BV_FP16_FRAC_W+:BV_FP16_EXP_W];
          quiet_bit = xw[BV_FP16_FRAC_W-1];
          bias = BV_FP16_BIAS[EXW-1:0];
        end
      end
      FMA_FMT_S: begin
        if (HAS_S != 0) begin
          fmt_ok = 1'b1;
          sign = xw[BV_FP32_W-1];
          exp_field = {{(XW - BV_FP32_EXP_W) {1'b0}}, xw[BV_FP32_FRAC_W+:BV_FP32_EXP_W]};
          frac_field = {xw[0+:BV_FP32_FRAC_W], {(FW - BV_FP32_FRAC_W) {1'b0}}};
          exp_ones = &xw[BV_FP32_FRAC_W+:BV_FP32_EXP_W];
          quiet_bit = xw[BV_FP32_FRAC_W-1];
          bias = BV_FP32_BIAS[EXW-1:0];
        end
      end
      FMA_FMT_D: begin
        if (HAS_D != 0) begin
          fmt_ok = 1'b1;
          sign = xw[BV_FP64_W-1];
          exp_field = xw[FW+:XW];
          frac_field = xw[0+:FW];
          exp_ones = &xw[FW+:XW];
          quiet_bit = xw[FW-1];
          bias = BV_FP64_BIAS[EXW-1:0];
        end
      end
      default: ;
    endcase

    exp_zero = (exp_field == {XW{1'b0}});
    frac_zero = (frac_field == {FW{1'b0}});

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
      exponent = $signed({{(EXW - XW) {1'b0}}, exp_field}) - bias;
    end
    mant_full = {~exp_zero, frac_field};
    mant = mant_full[FW-:MW];
  end

endmodule
