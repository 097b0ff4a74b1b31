// One multi-format fused multiply-add slot
//
// Operands of any format up to CW bits are unpacked to a common significand
// width, multiplied in stages 1 and 2 while the addend is aligned against the
// product, summed in stage 3, normalized in stage 4 and rounded to the result
// format in stage 5. Conversions enter as an addend with no product and the
// simple operations (min/max, sign injection, class, merge, compares) are
// computed in stage 1 and delayed to keep one fixed latency.
module bv_fma_slot #(
    parameter integer CW = 64,
    parameter integer HAS_H = 1,
    parameter integer HAS_S = 1,
    parameter integer HAS_D = 1
) (
    clk,
    rst_n,
    slot_a_s0,
    slot_b_s0,
    slot_c_s0,
    slot_ctl_s0,
    slot_act_s0,
    slot_sel_s0,
    slot_res_s5,
    slot_flags_s5,
    slot_cmp_s5
);

  // Shared constants, most of which this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_fma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [CW-1:0] slot_a_s0;
  input wire [CW-1:0] slot_b_s0;
  input wire [CW-1:0] slot_c_s0;
  input wire [FMA_CTL_W-1:0] slot_ctl_s0;
  input wire slot_act_s0;
  input wire slot_sel_s0;
  output reg [CW-1:0] slot_res_s5;
  output reg [BV_FFLAGS_W-1:0] slot_flags_s5;
  output reg slot_cmp_s5;

  localparam integer MW = (HAS_D != 0) ? BV_FP64_FRAC_W + 1 :
      ((HAS_S != 0) ? BV_FP32_FRAC_W + 1 : BV_FP16_FRAC_W + 1);
  localparam integer AW = CW;
  localparam integer EXW = (CW == 64) ? 14 : 12;
  localparam integer FW = 3 * MW + 2;
  localparam integer SW = FW + 3;
  localparam integer SHW = $clog2(SW + AW + 1);
  localparam signed [EXW-1:0] INT_TOP = AW[EXW-1:0] - 1'b1;
  localparam integer PROD_BIAS_I = MW + 3;
  localparam signed [EXW-1:0] PROD_BIAS = PROD_BIAS_I[EXW-1:0];
  localparam signed [EXW-1:0] SHIFT_MAX = SW[EXW-1:0] + AW[EXW-1:0];
  localparam integer EMIN_H = 1 - BV_FP16_BIAS;
  localparam integer EMIN_S = 1 - BV_FP32_BIAS;
  localparam integer EMIN_D = 1 - BV_FP64_BIAS;

  // Control fields
  wire [FMA_KIND_W-1:0] kind = slot_ctl_s0[FMA_CTL_KIND_LSB+:FMA_KIND_W];
  wire [FMA_MODE_W-1:0] mode = slot_ctl_s0[FMA_CTL_MODE_LSB+:FMA_MODE_W];
  wire [FMA_FMT_W-1:0] fmt_ab = slot_ctl_s0[FMA_CTL_FMT_AB_LSB+:FMA_FMT_W];
  wire [FMA_FMT_W-1:0] fmt_c = slot_ctl_s0[FMA_CTL_FMT_C_LSB+:FMA_FMT_W];
  wire [FMA_FMT_W-1:0] fmt_r = slot_ctl_s0[FMA_CTL_FMT_R_LSB+:FMA_FMT_W];
  wire [BV_RM_W-1:0] rm = slot_ctl_s0[FMA_CTL_RM_LSB+:BV_RM_W];
  wire rod = slot_ctl_s0[FMA_CTL_ROD_BIT];
  wire use_prod = slot_ctl_s0[FMA_CTL_USE_PROD_BIT];
  wire use_add = slot_ctl_s0[FMA_CTL_USE_ADD_BIT];
  wire b_one = slot_ctl_s0[FMA_CTL_B_ONE_BIT];
  wire neg_prod = slot_ctl_s0[FMA_CTL_NEG_PROD_BIT];
  wire neg_add = slot_ctl_s0[FMA_CTL_NEG_ADD_BIT];
  wire int_signed = slot_ctl_s0[FMA_CTL_SIGNED_BIT];
  wire is_i2f = (kind == FMA_KIND_I2F);
  wire is_f2i = (kind == FMA_KIND_F2I);
  wire is_misc = (kind != FMA_KIND_ARITH) & ~is_i2f & ~is_f2i;

  // Unpack. Only the first operand's subnormal flag is used (classify)
  /* verilator lint_off UNUSEDSIGNAL */
  wire b_sub_unused;
  wire c_sub_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  wire a_sign;
  wire signed [EXW-1:0] a_exp;
  wire [MW-1:0] a_mant;
  wire a_zero;
  wire a_inf;
  wire a_nan;
  wire a_snan;
  wire a_sub;
  wire b_sign_raw;
  wire signed [EXW-1:0] b_exp_raw;
  wire [MW-1:0] b_mant_raw;
  wire b_zero_raw;
  wire b_inf_raw;
  wire b_nan_raw;
  wire b_snan_raw;
  wire c_sign;
  wire signed [EXW-1:0] c_exp;
  wire [MW-1:0] c_mant;
  wire c_zero;
  wire c_inf;
  wire c_nan;
  wire c_snan;

  bv_fma_unpack #(
      .CW(CW),
      .MW(MW),
      .EXW(EXW),
      .HAS_H(HAS_H),
      .HAS_S(HAS_S),
      .HAS_D(HAS_D)
  ) u_unpack_a (
      .x(slot_a_s0),
      .fmt(fmt_ab),
      .sign(a_sign),
      .exponent(a_exp),
      .mant(a_mant),
      .is_zero(a_zero),
      .is_inf(a_inf),
      .is_nan(a_nan),
      .is_snan(a_snan),
      .is_sub(a_sub)
  );

  bv_fma_unpack #(
      .CW(CW),
      .MW(MW),
      .EXW(EXW),
      .HAS_H(HAS_H),
      .HAS_S(HAS_S),
      .HAS_D(HAS_D)
  ) u_unpack_b (
      .x(slot_b_s0),
      .fmt(fmt_ab),
      .sign(b_sign_raw),
      .exponent(b_exp_raw),
      .mant(b_mant_raw),
      .is_zero(b_zero_raw),
      .is_inf(b_inf_raw),
      .is_nan(b_nan_raw),
      .is_snan(b_snan_raw),
      .is_sub(b_sub_unused)
  );

  bv_fma_unpack #(
      .CW(CW),
      .MW(MW),
      .EXW(EXW),
      .HAS_H(HAS_H),
      .HAS_S(HAS_S),
      .HAS_D(HAS_D)
  ) u_unpack_c (
      .x(slot_c_s0),
      .fmt(fmt_c),
      .sign(c_sign),
      .exponent(c_exp),
      .mant(c_mant),
      .is_zero(c_zero),
      .is_inf(c_inf),
      .is_nan(c_nan),
      .is_snan(c_snan),
      .is_sub(c_sub_unused)
  );

  // The add forms multiply by exactly one
  wire b_sign = b_one ? 1'b0 : b_sign_raw;
  wire signed [EXW-1:0] b_exp = b_one ? {EXW{1'b0}} : b_exp_raw;
  wire [MW-1:0] b_mant = b_one ? {1'b1, {(MW - 1) {1'b0}}} : b_mant_raw;
  wire b_zero = ~b_one & b_zero_raw;
  wire b_inf = ~b_one & b_inf_raw;
  wire b_nan = ~b_one & b_nan_raw;
  wire b_snan = ~b_one & b_snan_raw;

  // Integer source of a conversion
  reg [63:0] int_val;
  reg int_neg;
  reg [63:0] int_abs;
  wire [63:0] c_wide = {{(64 - CW) {1'b0}}, slot_c_s0};

  always @(*) begin
    case (fmt_c)
      FMA_FMT_B: int_val = {{56{int_signed & c_wide[7]}}, c_wide[7:0]};
      FMA_FMT_H: int_val = {{48{int_signed & c_wide[15]}}, c_wide[15:0]};
      FMA_FMT_S: int_val = {{32{int_signed & c_wide[31]}}, c_wide[31:0]};
      default:   int_val = c_wide;
    endcase
    int_neg = int_signed & int_val[63];
    int_abs = int_neg ? (~int_val + 64'd1) : int_val;
  end

  // Signs, exponents and alignment
  wire sign_prod_raw = a_sign ^ b_sign ^ neg_prod;
  wire sign_add_raw = (is_i2f ? int_neg : c_sign) ^ neg_add;
  wire sign_prod = use_prod ? sign_prod_raw : sign_add_raw;
  wire sign_add = use_add ? sign_add_raw : sign_prod_raw;
  wire prod_zero = ~use_prod | a_zero | b_zero;
  wire add_zero = ~use_add | (is_i2f ? (int_abs == 64'd0) : c_zero);
  wire [AW-1:0] add_mant = is_i2f ? int_abs[AW-1:0] : {c_mant, {(AW - MW) {1'b0}}};
  wire signed [EXW-1:0] add_exp = is_i2f ? INT_TOP : c_exp;
  wire signed [EXW-1:0] prod_top = a_exp + b_exp + PROD_BIAS;
  wire signed [EXW-1:0] shift_raw = prod_top - add_exp;

  reg frame_add;
  reg [SHW-1:0] shift;
  reg kill_prod;
  reg prod_sticky;
  reg kill_add;
  reg signed [EXW-1:0] limit;

  always @(*) begin
    kill_prod = 1'b0;
    prod_sticky = 1'b0;
    kill_add = add_zero;
    shift = {SHW{1'b0}};
    if (prod_zero) begin
      frame_add = 1'b1;
      kill_prod = 1'b1;
    end else if (add_zero) begin
      frame_add = 1'b0;
    end else if (shift_raw < 0) begin
      frame_add   = 1'b1;
      prod_sticky = 1'b1;
    end else begin
      frame_add = 1'b0;
      if (shift_raw >= SHIFT_MAX) begin
        shift = SHIFT_MAX[SHW-1:0];
      end else begin
        shift = shift_raw[SHW-1:0];
      end
    end

    // Smallest exponent of the result
    if (is_f2i) begin
      case (fmt_r)
        FMA_FMT_B: limit = 7;
        FMA_FMT_H: limit = 15;
        FMA_FMT_S: limit = 31;
        default:   limit = 63;
      endcase
    end else begin
      case (fmt_r)
        FMA_FMT_H: limit = EMIN_H[EXW-1:0];
        FMA_FMT_S: limit = EMIN_S[EXW-1:0];
        default:   limit = EMIN_D[EXW-1:0];
      endcase
    end
  end

  // Both candidates for the frame top are taken down to the limit ahead of the
  // choice between them, which waits on the alignment compare.
  wire signed [EXW:0] room_add = add_exp - limit;
  wire signed [EXW:0] room_prod = prod_top - limit;
  wire signed [EXW:0] room = frame_add ? room_add : room_prod;

  // Special operands
  wire nan_ab = use_prod & (a_nan | b_nan);
  wire nan_c = use_add & ~is_i2f & c_nan;
  wire snan_any = (use_prod & (a_snan | b_snan)) | (nan_c & c_snan);
  wire prod_inf = use_prod & ~nan_ab & (a_inf | b_inf);
  wire prod_invalid = prod_inf & (a_zero | b_zero);
  wire add_inf = use_add & ~is_i2f & c_inf;
  wire inf_clash = prod_inf & ~prod_invalid & add_inf & ~nan_c & (sign_prod != sign_add);
  wire nv_arith = snan_any | prod_invalid | inf_clash;
  wire res_nan = nan_ab | nan_c | prod_invalid | inf_clash;
  wire res_inf = ~res_nan & (prod_inf | add_inf);
  wire inf_sign = prod_inf ? sign_prod : sign_add;
  wire zero_sign = (prod_zero & add_zero & (sign_prod == sign_add)) ? sign_prod : (rm == BV_RM_RDN);

  // Simple operations
  wire [CW-1:0] misc_res;
  wire misc_nv;
  wire misc_cmp;

  bv_fma_misc #(
      .CW(CW),
      .HAS_H(HAS_H),
      .HAS_S(HAS_S),
      .HAS_D(HAS_D)
  ) u_misc (
      .a(slot_a_s0),
      .b(slot_b_s0),
      .fmt(fmt_ab),
      .kind(kind),
      .mode(mode),
      .sel(slot_sel_s0),
      .a_zero(a_zero),
      .a_inf(a_inf),
      .a_nan(a_nan),
      .a_snan(a_snan),
      .a_sub(a_sub),
      .b_zero(b_zero_raw),
      .b_nan(b_nan_raw),
      .b_snan(b_snan_raw),
      .misc_res(misc_res),
      .misc_nv(misc_nv),
      .misc_cmp(misc_cmp)
  );

  // Stage 1
  wire [2*MW-1:0] prod_s1;
  reg sign_prod_s1;
  reg sign_add_s1;
  reg [AW-1:0] add_mant_s1;
  reg [SHW-1:0] shift_s1;
  reg kill_prod_s1;
  reg prod_sticky_s1;
  reg kill_add_s1;
  reg signed [EXW:0] room_s1;
  reg res_nan_s1;
  reg res_inf_s1;
  reg inf_sign_s1;
  reg nv_s1;
  reg zero_sign_s1;
  reg is_misc_s1;
  reg is_f2i_s1;
  reg int_signed_s1;
  reg [FMA_FMT_W-1:0] fmt_r_s1;
  reg [BV_RM_W-1:0] rm_s1;
  reg rod_s1;
  reg act_s1;
  reg [CW-1:0] misc_res_s1;
  reg misc_nv_s1;
  reg misc_cmp_s1;

  bv_fma_mul #(
      .MW(MW)
  ) u_mul (
      .clk(clk),
      .mul_a_s0(a_mant),
      .mul_b_s0(b_mant),
      .mul_prod_s1(prod_s1)
  );

  always @(posedge clk) begin
    sign_prod_s1 <= sign_prod;
    sign_add_s1 <= sign_add;
    add_mant_s1 <= add_mant;
    shift_s1 <= shift;
    kill_prod_s1 <= kill_prod;
    prod_sticky_s1 <= prod_sticky;
    kill_add_s1 <= kill_add;
    room_s1 <= room;
    res_nan_s1 <= is_f2i ? c_nan : res_nan;
    res_inf_s1 <= is_f2i ? c_inf : res_inf;
    inf_sign_s1 <= inf_sign;
    nv_s1 <= is_f2i ? 1'b0 : nv_arith;
    zero_sign_s1 <= zero_sign;
    is_misc_s1 <= is_misc;
    is_f2i_s1 <= is_f2i;
    int_signed_s1 <= int_signed;
    fmt_r_s1 <= fmt_r;
    rm_s1 <= rm;
    rod_s1 <= rod;
    misc_res_s1 <= misc_res;
    misc_nv_s1 <= misc_nv;
    misc_cmp_s1 <= misc_cmp;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_s1 <= 1'b0;
    end else begin
      act_s1 <= slot_act_s0;
    end
  end

  // Stage 2
  wire [SW-1:0] aligned;

  bv_fma_align #(
      .AW (AW),
      .SW (SW),
      .SHW(SHW)
  ) u_align (
      .mc(add_mant_s1),
      .sh(shift_s1),
      .aligned(aligned)
  );

  // Three bits below the product keep a guard and a round bit above the addend sticky
  // even when a subnormal multiplicand puts the product's top bit MW - 1 places down.
  wire [SW-1:0] prod_frame = {{(SW - 2 * MW - 3) {1'b0}}, prod_s1, 3'b000};

  reg [SW-1:0] prod_s2;
  reg [SW-1:0] add_s2;
  reg sign_prod_s2;
  reg sign_add_s2;
  reg signed [EXW:0] room_s2;
  reg [FMA_SPEC_W-1:0] spec_s2;
  reg [BV_RM_W-1:0] rm_s2;
  reg [FMA_FMT_W-1:0] fmt_r_s2;
  reg [CW-1:0] misc_res_s2;
  reg misc_nv_s2;
  reg misc_cmp_s2;
  reg act_s2;

  always @(posedge clk) begin
    prod_s2 <= kill_prod_s1 ? {SW{1'b0}} : (prod_sticky_s1 ? {{(SW - 1) {1'b0}}, 1'b1} : prod_frame);
    add_s2 <= kill_add_s1 ? {SW{1'b0}} : aligned;
    sign_prod_s2 <= sign_prod_s1;
    sign_add_s2 <= sign_add_s1;
    room_s2 <= room_s1;
    spec_s2[FMA_SPEC_NAN_BIT] <= res_nan_s1;
    spec_s2[FMA_SPEC_INF_BIT] <= res_inf_s1;
    spec_s2[FMA_SPEC_INF_SIGN_BIT] <= inf_sign_s1;
    spec_s2[FMA_SPEC_NV_BIT] <= nv_s1;
    spec_s2[FMA_SPEC_ZERO_SIGN_BIT] <= zero_sign_s1;
    spec_s2[FMA_SPEC_MISC_BIT] <= is_misc_s1;
    spec_s2[FMA_SPEC_TO_INT_BIT] <= is_f2i_s1;
    spec_s2[FMA_SPEC_INT_SIGNED_BIT] <= int_signed_s1;
    spec_s2[FMA_SPEC_ROD_BIT] <= rod_s1;
    rm_s2 <= rm_s1;
    fmt_r_s2 <= fmt_r_s1;
    misc_res_s2 <= misc_res_s1;
    misc_nv_s2 <= misc_nv_s1;
    misc_cmp_s2 <= misc_cmp_s1;
  end

  // Stage 3
  wire [SW-1:0] sum_mag;
  wire sum_sign;

  bv_fma_add #(
      .SW(SW)
  ) u_add (
      .prod(prod_s2),
      .addend(add_s2),
      .sign_prod(sign_prod_s2),
      .sign_add(sign_add_s2),
      .mag(sum_mag),
      .sign(sum_sign)
  );

  reg [SW-1:0] mag_s3;
  reg sign_s3;
  reg signed [EXW:0] room_s3;
  reg [FMA_SPEC_W-1:0] spec_s3;
  reg [BV_RM_W-1:0] rm_s3;
  reg [FMA_FMT_W-1:0] fmt_r_s3;
  reg [CW-1:0] misc_res_s3;
  reg misc_nv_s3;
  reg misc_cmp_s3;
  reg act_s3;

  always @(posedge clk) begin
    mag_s3 <= sum_mag;
    sign_s3 <= sum_sign;
    room_s3 <= room_s2;
    spec_s3 <= spec_s2;
    rm_s3 <= rm_s2;
    fmt_r_s3 <= fmt_r_s2;
    misc_res_s3 <= misc_res_s2;
    misc_nv_s3 <= misc_nv_s2;
    misc_cmp_s3 <= misc_cmp_s2;
  end

  // Stage 4
  wire [SW-1:0] norm;
  wire [EXW-1:0] eoff;
  wire norm_zero;

  bv_fma_norm #(
      .SW (SW),
      .EXW(EXW)
  ) u_norm (
      .mag(mag_s3),
      .room(room_s3),
      .norm(norm),
      .eoff(eoff),
      .is_zero(norm_zero)
  );

  reg [SW-1:0] norm_s4;
  reg [EXW-1:0] eoff_s4;
  reg zero_s4;
  reg sign_s4;
  reg [FMA_SPEC_W-1:0] spec_s4;
  reg [BV_RM_W-1:0] rm_s4;
  reg [FMA_FMT_W-1:0] fmt_r_s4;
  reg [CW-1:0] misc_res_s4;
  reg misc_nv_s4;
  reg misc_cmp_s4;
  reg act_s4;

  always @(posedge clk) begin
    norm_s4 <= norm;
    eoff_s4 <= eoff;
    zero_s4 <= norm_zero;
    sign_s4 <= sign_s3;
    spec_s4 <= spec_s3;
    rm_s4 <= rm_s3;
    fmt_r_s4 <= fmt_r_s3;
    misc_res_s4 <= misc_res_s3;
    misc_nv_s4 <= misc_nv_s3;
    misc_cmp_s4 <= misc_cmp_s3;
  end

  // Stage 5
  wire [CW-1:0] round_res;
  wire [BV_FFLAGS_W-1:0] round_flags;

  bv_fma_round #(
      .CW(CW),
      .SW(SW),
      .EXW(EXW),
      .HAS_H(HAS_H),
      .HAS_S(HAS_S),
      .HAS_D(HAS_D)
  ) u_round (
      .norm(norm_s4),
      .eoff(eoff_s4),
      .is_zero(zero_s4),
      .sign(sign_s4),
      .zero_sign(spec_s4[FMA_SPEC_ZERO_SIGN_BIT]),
      .to_int(spec_s4[FMA_SPEC_TO_INT_BIT]),
      .int_signed(spec_s4[FMA_SPEC_INT_SIGNED_BIT]),
      .fmt(fmt_r_s4),
      .rm(rm_s4),
      .rod(spec_s4[FMA_SPEC_ROD_BIT]),
      .res_nan(spec_s4[FMA_SPEC_NAN_BIT]),
      .res_inf(spec_s4[FMA_SPEC_INF_BIT]),
      .inf_sign(spec_s4[FMA_SPEC_INF_SIGN_BIT]),
      .nv_in(spec_s4[FMA_SPEC_NV_BIT]),
      .res(round_res),
      .flags(round_flags)
  );

  wire [BV_FFLAGS_W-1:0] misc_flags = {misc_nv_s4, {(BV_FFLAGS_W - 1) {1'b0}}};

  always @(posedge clk) begin
    slot_res_s5 <= spec_s4[FMA_SPEC_MISC_BIT] ? misc_res_s4 : round_res;
    slot_cmp_s5 <= misc_cmp_s4;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_s2 <= 1'b0;
      act_s3 <= 1'b0;
      act_s4 <= 1'b0;
      slot_flags_s5 <= {BV_FFLAGS_W{1'b0}};
    end else begin
      act_s2 <= act_s1;
      act_s3 <= act_s2;
      act_s4 <= act_s3;
      slot_flags_s5 <= act_s4 ? (spec_s4[FMA_SPEC_MISC_BIT] ? misc_flags : round_flags) :
          {BV_FFLAGS_W{1'b0}};
    end
  end

endmodule
