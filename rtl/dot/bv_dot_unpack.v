// Dot-product operand unpack: FP32, FP16 or BF16 to sign, exponent and 24-bit significand
module bv_dot_unpack (
    unp_elem,
    unp_fmt,
    unp_sign,
    unp_exp,
    unp_sig,
    unp_zero,
    unp_inf,
    unp_nan,
    unp_snan
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_dot_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [DOT_ELEM_W-1:0] unp_elem;
  input wire [DOT_FMT_W-1:0] unp_fmt;
  output wire unp_sign;
  output signed [DOT_EXP_W-1:0] unp_exp;
  output wire [DOT_SIG_W-1:0] unp_sig;
  output wire unp_zero;
  output wire unp_inf;
  output wire unp_nan;
  output wire unp_snan;

  // Field split, fraction left-justified to 23 bits
  wire is_fp16 = (BV_HAS_FP16 != 0) && (unp_fmt == DOT_FMT_FP16);
  wire is_bf16 = (BV_HAS_FP16 != 0) && (unp_fmt == DOT_FMT_BF16);

  reg sign;
  reg [7:0] bexp;
  reg [22:0] frac;
  reg exp_max;
  reg signed [DOT_EXP_W-1:0] bias;

  always @(*) begin
    if (is_fp16) begin
      sign = unp_elem[15];
      bexp = {3'd0, unp_elem[14:10]};
      frac = {unp_elem[9:0], 13'd0};
      exp_max = &unp_elem[14:10];
      bias = 10'sd15;
    end else if (is_bf16) begin
      sign = unp_elem[15];
      bexp = unp_elem[14:7];
      frac = {unp_elem[6:0], 16'd0};
      exp_max = &unp_elem[14:7];
      bias = 10'sd127;
    end else begin
      sign = unp_elem[31];
      bexp = unp_elem[30:23];
      frac = unp_elem[22:0];
      exp_max = &unp_elem[30:23];
      bias = 10'sd127;
    end
  end

  // Subnormal normalization
  function automatic [4:0] lead_zeros23;
    input [22:0] value;
    integer k;
    reg found;
    begin
      lead_zeros23 = 5'd23;
      found = 1'b0;
      for (k = 22; k >= 0; k = k - 1) begin
        if (value[k] && !found) begin
          lead_zeros23 = 5'd22 - k[4:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  wire exp_zero = (bexp == 8'd0);
  wire [4:0] lz = lead_zeros23(frac);
  wire [DOT_SIG_W-1:0] sub_sig = {1'b0, frac} << (lz + 5'd1);

  assign unp_sign = sign;
  assign unp_zero = exp_zero && (frac == 23'd0);
  assign unp_inf  = exp_max && (frac == 23'd0);
  assign unp_nan  = exp_max && (frac != 23'd0);
  assign unp_snan = unp_nan && !frac[22];
  assign unp_sig  = exp_zero ? sub_sig : {1'b1, frac};
  assign unp_exp  = exp_zero ? -bias - $signed({5'd0, lz}) : $signed({2'd0, bexp}) - bias;

endmodule
