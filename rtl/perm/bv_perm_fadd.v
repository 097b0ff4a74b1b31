// Pipelined FP adder of the reduction trees, five stages
//
// Both operands are in one source format and the sum is rounded once to the
// destination format, which is the same or twice as wide. A node that is empty
// (no element behind it) contributes nothing, so one full operand passes exactly,
// converted to the destination format. Stages: unpack and compare, align, add,
// normalize, round and pack.
module bv_perm_fadd #(
    parameter integer HAS_D = 1,
    parameter integer TAG_W = 1
) (
    clk,
    rst_n,
    add_valid_s0,
    add_a_s0,
    add_a_full_s0,
    add_b_s0,
    add_b_full_s0,
    add_src_fmt_s0,
    add_dst_fmt_s0,
    add_rm_s0,
    add_tag_s0,
    add_valid_s5,
    add_res_s5,
    add_full_s5,
    add_flags_s5,
    add_tag_s5
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DW = (HAS_D != 0) ? 64 : 32;
  localparam integer MW = (HAS_D != 0) ? 53 : 24;
  localparam integer EW = 13;
  localparam integer SW = MW + 4;
  localparam integer LZ_W = 6;
  localparam integer UNPACK_W = 4 + 1 + EW + MW;
  localparam integer SHIFT_MAX_I = MW + 2;
  localparam integer SUM_TOP_I = SW - 1;
  localparam [EW:0] SHIFT_MAX = SHIFT_MAX_I[EW:0];
  localparam signed [EW-1:0] SUM_BITS = SW[EW-1:0];
  localparam [LZ_W-1:0] SUM_TOP = SUM_TOP_I[LZ_W-1:0];

  localparam [1:0] FMT_H = BV_SEW_16;
  localparam [1:0] FMT_S = BV_SEW_32;

  input wire clk;
  input wire rst_n;

  input wire add_valid_s0;
  input wire [DW-1:0] add_a_s0;
  input wire add_a_full_s0;
  input wire [DW-1:0] add_b_s0;
  input wire add_b_full_s0;
  input wire [1:0] add_src_fmt_s0;
  input wire [1:0] add_dst_fmt_s0;
  input wire [BV_RM_W-1:0] add_rm_s0;
  input wire [TAG_W-1:0] add_tag_s0;

  output reg add_valid_s5;
  output reg [DW-1:0] add_res_s5;
  output reg add_full_s5;
  output reg [BV_FFLAGS_W-1:0] add_flags_s5;
  output reg [TAG_W-1:0] add_tag_s5;

  // Unpacked operand: snan, nan, inf, zero, sign, unbiased exponent, significand
  // with its leading bit at the top. Subnormals keep the minimum exponent and are
  // not normalized, which is safe because both operands share one format.
  function automatic [UNPACK_W-1:0] unpack;
    input [DW-1:0] x;
    input [1:0] fmt;
    reg [10:0] e;
    reg [51:0] f;
    reg [EW-1:0] bias;
    reg [10:0] emax;
    reg [EW-1:0] ex;
    reg [MW-1:0] m;
    reg s;
    reg quiet;
    begin
      e = 11'd0;
      f = 52'd0;
      s = 1'b0;
      quiet = 1'b0;
      case (fmt)
        FMT_H: begin
          s = x[15];
          e = {6'd0, x[14:10]};
          f = {x[9:0], 42'd0};
          bias = 13'd15;
          emax = 11'd31;
          quiet = x[9];
        end
        FMT_S: begin
          s = x[31];
          e = {3'd0, x[30:23]};
          f = {x[22:0], 29'd0};
          bias = 13'd127;
          emax = 11'd255;
          quiet = x[22];
        end
        default: begin
          s = x[DW-1];
          e = x[DW-2:DW-12];
          f = {x[DW-13:0], {(64 - DW) {1'b0}}};
          bias = 13'd1023;
          emax = 11'd2047;
          quiet = x[DW-13];
        end
      endcase
      ex = ((e == 11'd0) ? 13'd1 : {2'd0, e}) - bias;
      m = {e != 11'd0, f[51:52-(MW-1)]};
      unpack = {
        (e == emax) && (f != 52'd0) && !quiet,
        (e == emax) && (f != 52'd0),
        (e == emax) && (f == 52'd0),
        (e == 11'd0) && (f == 52'd0),
        s,
        ex,
        m
      };
    end
  endfunction

  // Biased exponent, with subnormals at 1
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [10:0] biased_exp;
    input [DW-1:0] x;
    input [1:0] fmt;
    reg [10:0] e;
    begin
      case (fmt)
        FMT_H:   e = {6'd0, x[14:10]};
        FMT_S:   e = {3'd0, x[30:23]};
        default: e = x[DW-2:DW-12];
      endcase
      biased_exp = (e == 11'd0) ? 11'd1 : e;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 1: unpack, specials, exponent difference and significand compare. Both
  // operands share one bias, so the difference is taken on the biased exponents.
  wire [DW-1:0] lone = add_a_full_s0 ? add_a_s0 : add_b_s0;
  wire [UNPACK_W-1:0] ua = unpack(lone, add_src_fmt_s0);
  wire [10:0] a_field = biased_exp(lone, add_src_fmt_s0);
  wire [10:0] b_field = biased_exp(add_b_s0, add_src_fmt_s0);
  wire [UNPACK_W-1:0] ub_raw = unpack(add_b_s0, add_src_fmt_s0);
  wire one_only = add_a_full_s0 ^ add_b_full_s0;

  // The missing operand of a lone value is a zero of its own sign
  wire [UNPACK_W-1:0] ub = one_only ? {4'b0001, ua[EW+MW], {(EW + MW) {1'b0}}} : ub_raw;

  wire a_snan = ua[UNPACK_W-1];
  wire a_nan = ua[UNPACK_W-2];
  wire a_inf = ua[UNPACK_W-3];
  wire a_zero = ua[UNPACK_W-4];
  wire a_sign = ua[EW+MW];
  wire [EW-1:0] a_exp = ua[MW+:EW];
  wire [MW-1:0] a_mant = ua[MW-1:0];
  wire b_snan = ub[UNPACK_W-1];
  wire b_nan = ub[UNPACK_W-2];
  wire b_inf = ub[UNPACK_W-3];
  wire b_zero = ub[UNPACK_W-4];
  wire b_sign = ub[EW+MW];
  wire [EW-1:0] b_exp = ub[MW+:EW];
  wire [MW-1:0] b_mant = ub[MW-1:0];

  reg valid_s1;
  reg full_s1;
  reg [TAG_W-1:0] tag_s1;
  reg [1:0] fmt_s1;
  reg [BV_RM_W-1:0] rm_s1;
  reg nan_s1;
  reg inf_s1;
  reg inf_sign_s1;
  reg nv_s1;
  reg a_sign_s1;
  reg b_sign_s1;
  reg a_zero_s1;
  reg b_zero_s1;
  reg [EW-1:0] a_exp_s1;
  reg [EW-1:0] b_exp_s1;
  reg [MW-1:0] a_mant_s1;
  reg [MW-1:0] b_mant_s1;
  reg signed [EW:0] diff_s1;
  reg mant_ge_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= add_valid_s0;
  end

  always @(posedge clk) begin
    full_s1 <= add_a_full_s0 | add_b_full_s0;
    tag_s1 <= add_tag_s0;
    fmt_s1 <= add_dst_fmt_s0;
    rm_s1 <= add_rm_s0;
    nan_s1 <= a_nan | b_nan | (a_inf & b_inf & (a_sign ^ b_sign));
    inf_s1 <= a_inf | b_inf;
    inf_sign_s1 <= a_inf ? a_sign : b_sign;
    nv_s1 <= a_snan | b_snan | (a_inf & b_inf & (a_sign ^ b_sign));
    a_sign_s1 <= a_sign;
    b_sign_s1 <= b_sign;
    a_zero_s1 <= a_zero;
    b_zero_s1 <= b_zero;
    a_exp_s1 <= a_exp;
    b_exp_s1 <= b_exp;
    a_mant_s1 <= a_mant;
    b_mant_s1 <= b_mant;
    diff_s1 <= $signed({3'd0, a_field}) - $signed({3'd0, b_field});
    mant_ge_s1 <= (a_mant >= b_mant);
  end

  // Stage 2: order by magnitude and align the smaller significand
  wire a_big = b_zero_s1 | (!a_zero_s1 && (diff_s1 > 0 || (diff_s1 == 0 && mant_ge_s1)));
  wire [EW:0] shift_raw = a_big ? diff_s1 : -diff_s1;
  wire [6:0] shift = (shift_raw > SHIFT_MAX) ? SHIFT_MAX[6:0] : shift_raw[6:0];
  wire [MW-1:0] small_mant = a_big ? b_mant_s1 : a_mant_s1;
  wire [2*MW+1:0] small_wide = {small_mant, {(MW + 2) {1'b0}}} >> shift;

  reg valid_s2;
  reg full_s2;
  reg [TAG_W-1:0] tag_s2;
  reg [1:0] fmt_s2;
  reg [BV_RM_W-1:0] rm_s2;
  reg nan_s2;
  reg inf_s2;
  reg inf_sign_s2;
  reg nv_s2;
  reg sign_s2;
  reg sub_s2;
  reg [EW-1:0] exp_s2;
  reg [MW-1:0] big_s2;
  reg [MW+1:0] small_s2;
  reg sticky_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= valid_s1;
  end

  always @(posedge clk) begin
    full_s2 <= full_s1;
    tag_s2 <= tag_s1;
    fmt_s2 <= fmt_s1;
    rm_s2 <= rm_s1;
    nan_s2 <= nan_s1;
    inf_s2 <= inf_s1;
    inf_sign_s2 <= inf_sign_s1;
    nv_s2 <= nv_s1;
    sign_s2 <= a_big ? a_sign_s1 : b_sign_s1;
    sub_s2 <= a_sign_s1 ^ b_sign_s1;
    exp_s2 <= a_big ? a_exp_s1 : b_exp_s1;
    big_s2 <= a_big ? a_mant_s1 : b_mant_s1;
    small_s2 <= small_wide[2*MW+1:MW];
    sticky_s2 <= |small_wide[MW-1:0];
  end

  // Stage 3: add or subtract, and the normalization limit of the destination
  reg signed [EW-1:0] emin_s2;
  always @(*) begin
    case (fmt_s2)
      FMT_H:   emin_s2 = -13'sd14;
      FMT_S:   emin_s2 = -13'sd126;
      default: emin_s2 = -13'sd1022;
    endcase
  end
  wire [SW-1:0] op_x = {1'b0, big_s2, 3'b000};
  wire [SW-1:0] op_y = {1'b0, small_s2, sticky_s2};
  wire signed [EW-1:0] limit = $signed(exp_s2) + 13'sd1 - emin_s2;

  // A marker bit stops the leading-zero count where the result turns subnormal
  wire [LZ_W-1:0] mark_pos = SUM_TOP - limit[LZ_W-1:0];
  wire [SW-1:0] limit_mark = (limit < SUM_BITS) ? ({{(SW - 1) {1'b0}}, 1'b1} << mark_pos) :
      {SW{1'b0}};

  reg valid_s3;
  reg full_s3;
  reg [TAG_W-1:0] tag_s3;
  reg [1:0] fmt_s3;
  reg [BV_RM_W-1:0] rm_s3;
  reg nan_s3;
  reg inf_s3;
  reg inf_sign_s3;
  reg nv_s3;
  reg sign_s3;
  reg sub_s3;
  reg [EW-1:0] exp_s3;
  reg [SW-1:0] sum_s3;
  reg [SW-1:0] mark_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2;
  end

  always @(posedge clk) begin
    full_s3 <= full_s2;
    tag_s3 <= tag_s2;
    fmt_s3 <= fmt_s2;
    rm_s3 <= rm_s2;
    nan_s3 <= nan_s2;
    inf_s3 <= inf_s2;
    inf_sign_s3 <= inf_sign_s2;
    nv_s3 <= nv_s2;
    sign_s3 <= sign_s2;
    sub_s3 <= sub_s2;
    exp_s3 <= exp_s2;
    sum_s3 <= sub_s2 ? op_x - op_y : op_x + op_y;
    mark_s3 <= limit_mark;
  end

  // Stage 4: normalize
  reg [LZ_W-1:0] lz;
  integer i;
  always @(*) begin
    lz = SW[LZ_W-1:0];
    for (i = 0; i < SW; i = i + 1) begin
      if (sum_s3[i] | mark_s3[i]) lz = SW[LZ_W-1:0] - 1'b1 - i[LZ_W-1:0];
    end
  end

  reg valid_s4;
  reg full_s4;
  reg [TAG_W-1:0] tag_s4;
  reg [1:0] fmt_s4;
  reg [BV_RM_W-1:0] rm_s4;
  reg nan_s4;
  reg inf_s4;
  reg inf_sign_s4;
  reg nv_s4;
  reg sign_s4;
  reg zero_s4;
  reg signed [EW-1:0] exp_s4;
  reg [SW-1:0] norm_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s4 <= 1'b0;
    else valid_s4 <= valid_s3;
  end

  always @(posedge clk) begin
    full_s4 <= full_s3;
    tag_s4 <= tag_s3;
    fmt_s4 <= fmt_s3;
    rm_s4 <= rm_s3;
    nan_s4 <= nan_s3;
    inf_s4 <= inf_s3;
    inf_sign_s4 <= inf_sign_s3;
    nv_s4 <= nv_s3;
    // An exact zero sum of opposite signs is -0 only when rounding down
    sign_s4 <= (sum_s3 == {SW{1'b0}} && sub_s3) ? (rm_s3 == BV_RM_RDN) : sign_s3;
    zero_s4 <= (sum_s3 == {SW{1'b0}});
    exp_s4 <= $signed(exp_s3) + 13'sd1 - $signed({{(EW - LZ_W) {1'b0}}, lz});
    norm_s4 <= sum_s3 << lz;
  end

  // Stage 5: round to the destination precision and pack
  reg [52:0] keep;
  reg round_bit;
  reg sticky;
  reg [EW-1:0] bias;
  reg signed [EW-1:0] emax;
  reg [5:0] prec;
  always @(*) begin
    keep = 53'd0;
    case (fmt_s4)
      FMT_H: begin
        keep = {42'd0, norm_s4[SW-1-:11]};
        round_bit = norm_s4[SW-12];
        sticky = |norm_s4[SW-13:0];
        bias = 13'd15;
        emax = 13'sd15;
        prec = 6'd11;
      end
      FMT_S: begin
        keep = {29'd0, norm_s4[SW-1-:24]};
        round_bit = norm_s4[SW-25];
        sticky = |norm_s4[SW-26:0];
        bias = 13'd127;
        emax = 13'sd127;
        prec = 6'd24;
      end
      default: begin
        keep = {{(53 - MW) {1'b0}}, norm_s4[SW-1-:MW]};
        round_bit = norm_s4[SW-1-MW];
        sticky = |norm_s4[SW-2-MW:0];
        bias = 13'd1023;
        emax = 13'sd1023;
        prec = 6'd53;
      end
    endcase
  end

  reg inc;
  always @(*) begin
    case (rm_s4)
      BV_RM_RNE: inc = round_bit & (sticky | keep[0]);
      BV_RM_RDN: inc = (round_bit | sticky) & sign_s4;
      BV_RM_RUP: inc = (round_bit | sticky) & ~sign_s4;
      BV_RM_RMM: inc = round_bit;
      default:   inc = 1'b0;
    endcase
  end

  wire [53:0] rounded = {1'b0, keep} + {53'd0, inc};
  wire carry = rounded[prec];
  wire lead = carry | rounded[prec-1];
  wire signed [EW-1:0] exp_r = exp_s4 + {{(EW - 1) {1'b0}}, carry};
  wire overflow = lead && (exp_r > emax);
  wire inexact = round_bit | sticky;
  // The packed formats take the low bits of the exponent and fraction
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EW-1:0] exp_field = lead ? exp_r + bias : {EW{1'b0}};
  wire [52:0] frac = carry ? (rounded[53:1]) : rounded[52:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire to_inf = (rm_s4 == BV_RM_RNE) || (rm_s4 == BV_RM_RMM) ||
      (rm_s4 == BV_RM_RDN && sign_s4) || (rm_s4 == BV_RM_RUP && !sign_s4);

  // Without FP64 the upper half is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] packed_res;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin
    case (fmt_s4)
      FMT_H: begin
        if (nan_s4) packed_res = 64'h7e00;
        else if (inf_s4) packed_res = {48'd0, inf_sign_s4, 15'h7c00};
        else if (overflow) packed_res = {48'd0, sign_s4, to_inf ? 15'h7c00 : 15'h7bff};
        else if (zero_s4) packed_res = {48'd0, sign_s4, 15'd0};
        else packed_res = {48'd0, sign_s4, exp_field[4:0], frac[9:0]};
      end
      FMT_S: begin
        if (nan_s4) packed_res = 64'h7fc0_0000;
        else if (inf_s4) packed_res = {32'd0, inf_sign_s4, 31'h7f80_0000};
        else if (overflow) packed_res = {32'd0, sign_s4, to_inf ? 31'h7f80_0000 : 31'h7f7f_ffff};
        else if (zero_s4) packed_res = {32'd0, sign_s4, 31'd0};
        else packed_res = {32'd0, sign_s4, exp_field[7:0], frac[22:0]};
      end
      default: begin
        if (nan_s4) packed_res = 64'h7ff8_0000_0000_0000;
        else if (inf_s4) packed_res = {inf_sign_s4, 63'h7ff0_0000_0000_0000};
        else if (overflow)
          packed_res = {sign_s4, to_inf ? 63'h7ff0_0000_0000_0000 : 63'h7fef_ffff_ffff_ffff};
        else if (zero_s4) packed_res = {sign_s4, 63'd0};
        else packed_res = {sign_s4, exp_field[10:0], frac[51:0]};
      end
    endcase
  end

  // A tiny sum of operands no wider than the result is exact, so UF never rises
  wire special = nan_s4 | inf_s4;
  wire [4:0] flags = {
    nv_s4, 1'b0, ~special & overflow, 1'b0, ~special & ~zero_s4 & (inexact | overflow)
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) add_valid_s5 <= 1'b0;
    else add_valid_s5 <= valid_s4;
  end

  always @(posedge clk) begin
    add_res_s5   <= packed_res[DW-1:0];
    add_full_s5  <= full_s4;
    add_flags_s5 <= (valid_s4 && full_s4) ? flags : 5'd0;
    add_tag_s5   <= tag_s4;
  end

endmodule
