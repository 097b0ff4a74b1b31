// Radix-2 divide and square-root recurrence for one element at a time
//
// After unpacking and normalizing, one result bit is retired a cycle with a full-width
// trial subtraction that division and square root share. Two more cycles denormalize a
// tiny quotient, round, pack and raise the flags.
module bv_fdiv_core #(
    parameter integer MW = 53,
    parameter integer HAS_FP64 = 1,
    parameter integer HAS_FP16 = 1
) (
    clk,
    rst_n,
    core_start,
    core_fmt,
    core_sqrt,
    core_rm,
    core_a,
    core_b,
    core_busy,
    core_done,
    core_res,
    core_flags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_fdiv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire core_start;
  input wire [BV_SEW_W-1:0] core_fmt;
  input wire core_sqrt;
  input wire [BV_RM_W-1:0] core_rm;
  input wire [BV_LANE_W-1:0] core_a;
  input wire [BV_LANE_W-1:0] core_b;
  output wire core_busy;
  output reg core_done;
  output reg [BV_LANE_W-1:0] core_res;
  output reg [BV_FFLAGS_W-1:0] core_flags;

  localparam integer RW = MW + 4;
  localparam integer QW = MW + 1;
  localparam [6:0] SH_MAX = MW[6:0] + 7'd2;
  localparam integer XW = BV_FP64_EXP_W;
  localparam integer FW = BV_FP64_FRAC_W;
  localparam integer PD = BV_FP64_FRAC_W + 1;
  localparam integer PS = BV_FP32_FRAC_W + 1;
  localparam integer PH = BV_FP16_FRAC_W + 1;
  localparam integer EMAX_D = (1 << BV_FP64_EXP_W) - 1;
  localparam integer EMAX_S = (1 << BV_FP32_EXP_W) - 1;
  localparam integer EMAX_H = (1 << BV_FP16_EXP_W) - 1;
  localparam [FW-1:0] QUIET_D = {1'b1, {(FW - 1) {1'b0}}};
  // Quotient and its round bit at FP64 precision
  localparam integer WIDE = PD + 1;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_UNPACK = 3'd1;
  localparam [2:0] ST_SETUP = 3'd2;
  localparam [2:0] ST_ITER = 3'd3;
  localparam [2:0] ST_SHIFT = 3'd4;
  localparam [2:0] ST_ROUND = 3'd5;

  reg [2:0] state;
  reg [BV_SEW_W-1:0] fmt_q;
  reg sqrt_q;
  reg [BV_RM_W-1:0] rm_q;
  reg [BV_LANE_W-1:0] a_q;
  reg [BV_LANE_W-1:0] b_q;

  assign core_busy = (state != ST_IDLE);

  wire is_d = (HAS_FP64 != 0) && (fmt_q == BV_SEW_64);
  wire is_h = (HAS_FP16 != 0) && (fmt_q == BV_SEW_16);

  // Format constants
  reg [5:0] fmt_p;
  reg [FDIV_EXP_W-1:0] fmt_bias;
  reg [FDIV_EXP_W-1:0] fmt_emax;
  reg [FW-1:0] fmt_frac;
  always @(*) begin
    if (is_d) begin
      fmt_p = PD[5:0];
      fmt_bias = BV_FP64_BIAS[FDIV_EXP_W-1:0];
      fmt_emax = EMAX_D[FDIV_EXP_W-1:0];
    end else if (is_h) begin
      fmt_p = PH[5:0];
      fmt_bias = BV_FP16_BIAS[FDIV_EXP_W-1:0];
      fmt_emax = EMAX_H[FDIV_EXP_W-1:0];
    end else begin
      fmt_p = PS[5:0];
      fmt_bias = BV_FP32_BIAS[FDIV_EXP_W-1:0];
      fmt_emax = EMAX_S[FDIV_EXP_W-1:0];
    end
    fmt_frac = ~({FW{1'b1}} << (fmt_p - 6'd1));
  end

  function automatic [BV_LANE_W-1:0] pack;
    input d;
    input h;
    input sign;
    input [XW-1:0] exp_field;
    input [FW-1:0] frac;
    begin
      if (d) begin
        pack = {sign, exp_field, frac};
      end else if (h) begin
        pack = {
          {(BV_LANE_W - BV_FP16_W) {1'b0}},
          sign,
          exp_field[BV_FP16_EXP_W-1:0],
          frac[BV_FP16_FRAC_W-1:0]
        };
      end else begin
        pack = {
          {(BV_LANE_W - BV_FP32_W) {1'b0}},
          sign,
          exp_field[BV_FP32_EXP_W-1:0],
          frac[BV_FP32_FRAC_W-1:0]
        };
      end
    end
  endfunction

  function automatic round_up;
    input lsb;
    input round_bit;
    input sticky;
    input sign;
    input [BV_RM_W-1:0] rm;
    begin
      case (rm)
        BV_RM_RNE: round_up = round_bit & (sticky | lsb);
        BV_RM_RDN: round_up = sign & (round_bit | sticky);
        BV_RM_RUP: round_up = ~sign & (round_bit | sticky);
        BV_RM_RMM: round_up = round_bit;
        default:   round_up = 1'b0;
      endcase
    end
  endfunction

  // Unpack
  wire ua_sign;
  wire ua_zero;
  wire ua_inf;
  wire ua_nan;
  wire ua_snan;
  wire [FDIV_EXP_W-1:0] ua_exp;
  wire [MW-1:0] ua_mant;
  wire ub_sign;
  wire ub_zero;
  wire ub_inf;
  wire ub_nan;
  wire ub_snan;
  wire [FDIV_EXP_W-1:0] ub_exp;
  wire [MW-1:0] ub_mant;

  bv_fdiv_unpack #(
      .MW(MW),
      .HAS_FP64(HAS_FP64),
      .HAS_FP16(HAS_FP16)
  ) u_unpack_a (
      .fmt(fmt_q),
      .x(a_q),
      .sign(ua_sign),
      .is_zero(ua_zero),
      .is_inf(ua_inf),
      .is_nan(ua_nan),
      .is_snan(ua_snan),
      .exponent(ua_exp),
      .mant(ua_mant)
  );

  bv_fdiv_unpack #(
      .MW(MW),
      .HAS_FP64(HAS_FP64),
      .HAS_FP16(HAS_FP16)
  ) u_unpack_b (
      .fmt(fmt_q),
      .x(b_q),
      .sign(ub_sign),
      .is_zero(ub_zero),
      .is_inf(ub_inf),
      .is_nan(ub_nan),
      .is_snan(ub_snan),
      .exponent(ub_exp),
      .mant(ub_mant)
  );

  reg sa;
  reg sb;
  reg a_zero;
  reg a_inf;
  reg a_nan;
  reg a_snan;
  reg b_zero;
  reg b_inf;
  reg b_nan;
  reg b_snan;
  reg [FDIV_EXP_W-1:0] ea;
  reg [FDIV_EXP_W-1:0] eb;
  reg [MW-1:0] ma;
  reg [MW-1:0] mb;

  // Special operands and result exponent
  reg sp_hit;
  reg sp_nv;
  reg sp_dz;
  reg [1:0] sp_kind;
  reg sp_sign;
  reg [BV_LANE_W-1:0] sp_res;
  reg res_sign;
  reg shift_dividend;
  reg [FDIV_EXP_W-1:0] res_exp;
  reg [FDIV_EXP_W-1:0] shift_full;
  reg [6:0] shift_amt;

  localparam [1:0] SP_NAN = 2'd0;
  localparam [1:0] SP_INF = 2'd1;
  localparam [1:0] SP_ZERO = 2'd2;

  always @(*) begin
    sp_hit  = 1'b0;
    sp_nv   = 1'b0;
    sp_dz   = 1'b0;
    sp_kind = SP_NAN;
    sp_sign = 1'b0;
    if (sqrt_q) begin
      res_sign = 1'b0;
      sp_nv = a_snan | (sa & ~a_zero & ~a_nan);
      if (a_nan || (sa && !a_zero)) begin
        sp_hit = 1'b1;
      end else if (a_zero) begin
        sp_hit  = 1'b1;
        sp_kind = SP_ZERO;
        sp_sign = sa;
      end else if (a_inf) begin
        sp_hit  = 1'b1;
        sp_kind = SP_INF;
      end
    end else begin
      res_sign = sa ^ sb;
      sp_sign = res_sign;
      sp_nv = a_snan | b_snan | (a_zero & b_zero) | (a_inf & b_inf);
      if (a_nan || b_nan || (a_zero && b_zero) || (a_inf && b_inf)) begin
        sp_hit = 1'b1;
      end else if (a_inf || b_zero) begin
        sp_hit  = 1'b1;
        sp_kind = SP_INF;
        sp_dz   = b_zero & ~a_inf;
      end else if (a_zero || b_inf) begin
        sp_hit  = 1'b1;
        sp_kind = SP_ZERO;
      end
    end
    case (sp_kind)
      SP_INF:  sp_res = pack(is_d, is_h, sp_sign, {XW{1'b1}}, {FW{1'b0}});
      SP_ZERO: sp_res = pack(is_d, is_h, sp_sign, {XW{1'b0}}, {FW{1'b0}});
      default: sp_res = pack(is_d, is_h, 1'b0, {XW{1'b1}}, QUIET_D >> (PD[5:0] - fmt_p));
    endcase

    // Quotient in [1, 2) after a dividend shift, root exponent halved
    shift_dividend = (ma < mb);
    if (sqrt_q) begin
      res_exp = {ea[13], ea[13:1]} + fmt_bias;
    end else begin
      res_exp = ea - eb - {13'd0, shift_dividend} + fmt_bias;
    end
    shift_full = 14'd1 - res_exp;
    if (!res_exp[13] && res_exp != 14'd0) begin
      shift_amt = 7'd0;
    end else if (shift_full > {7'd0, SH_MAX}) begin
      shift_amt = SH_MAX;
    end else begin
      shift_amt = shift_full[6:0];
    end
  end

  // Recurrence
  reg [RW-1:0] rem;
  reg [MW:0] divisor;
  reg [MW:0] radicand;
  reg [QW-1:0] quot;
  reg [5:0] count;
  reg sign_q;
  reg [FDIV_EXP_W-1:0] exp_q;
  reg [6:0] shift_q;

  wire [RW-1:0] rem_shifted = sqrt_q ? {rem[RW-3:0], radicand[MW-:2]} : rem;
  wire [RW-1:0] trial_sub = sqrt_q ? {{(RW - QW - 2) {1'b0}}, quot, 2'b01} :
      {{(RW - MW - 1) {1'b0}}, divisor};
  wire [RW:0] trial = {1'b0, rem_shifted} - {1'b0, trial_sub};
  wire digit = ~trial[RW];
  wire [RW-1:0] rem_kept = digit ? trial[RW-1:0] : rem_shifted;
  wire [RW-1:0] rem_next = sqrt_q ? rem_kept : {rem_kept[RW-2:0], 1'b0};

  // Denormalize and round
  reg [QW-1:0] quot_shifted;
  reg sticky_q;
  reg [WIDE-1:0] quot_wide;
  reg [WIDE-1:0] lost_mask;
  reg [QW-1:0] sig;
  reg [WIDE-1:0] sig_wide;
  reg inc;
  reg inexact;
  reg tiny;
  reg overflow;
  reg [FDIV_EXP_W-1:0] exp_final;
  reg [FW-1:0] frac;
  reg max_finite;

  always @(*) begin
    quot_wide = {WIDE{1'b0}};
    quot_wide[QW-1:0] = quot;
    lost_mask = ~({WIDE{1'b1}} << shift_q);

    inc = round_up(quot_shifted[1], quot_shifted[0], sticky_q, sign_q, rm_q);
    sig = {1'b0, quot_shifted[QW-1:1]} + {{(QW - 1) {1'b0}}, inc};
    sig_wide = {WIDE{1'b0}};
    sig_wide[QW-1:0] = sig;
    inexact = quot_shifted[0] | sticky_q;
    if (shift_q != 7'd0) begin
      exp_final = {13'd0, sig_wide[fmt_p-6'd1]};
    end else begin
      exp_final = exp_q + {13'd0, sig_wide[fmt_p]};
    end
    overflow = !exp_final[13] && (exp_final >= fmt_emax);
    // Tininess is taken before rounding, which equals the after-rounding rule here:
    // a quotient of two p-bit significands never lies within one rounding step
    // below 2^emin, and a square root is never tiny.
    tiny = (shift_q != 7'd0);
    frac = sig_wide[FW-1:0] & fmt_frac;
    max_finite = (rm_q == BV_RM_RTZ) || (rm_q == BV_RM_RDN && !sign_q) ||
        (rm_q == BV_RM_RUP && sign_q);
  end

  // Control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      core_done <= 1'b0;
      count <= 6'd0;
    end else begin
      core_done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (core_start) begin
            state <= ST_UNPACK;
          end
        end
        ST_UNPACK: state <= ST_SETUP;
        ST_SETUP: begin
          count <= fmt_p;
          if (sp_hit) begin
            state <= ST_IDLE;
            core_done <= 1'b1;
          end else begin
            state <= ST_ITER;
          end
        end
        ST_ITER: begin
          count <= count - 6'd1;
          if (count == 6'd0) begin
            state <= ST_SHIFT;
          end
        end
        ST_SHIFT:  state <= ST_ROUND;
        default: begin
          state <= ST_IDLE;
          core_done <= 1'b1;
        end
      endcase
    end
  end

  // Datapath
  always @(posedge clk) begin
    case (state)
      ST_IDLE: begin
        if (core_start) begin
          fmt_q <= core_fmt;
          sqrt_q <= core_sqrt;
          rm_q <= core_rm;
          a_q <= core_a;
          b_q <= core_b;
        end
      end
      ST_UNPACK: begin
        sa <= ua_sign;
        sb <= ub_sign;
        a_zero <= ua_zero;
        a_inf <= ua_inf;
        a_nan <= ua_nan;
        a_snan <= ua_snan;
        b_zero <= ub_zero;
        b_inf <= ub_inf;
        b_nan <= ub_nan;
        b_snan <= ub_snan;
        ea <= ua_exp;
        eb <= ub_exp;
        ma <= ua_mant;
        mb <= ub_mant;
      end
      ST_SETUP: begin
        sign_q <= res_sign;
        exp_q <= res_exp;
        shift_q <= shift_amt;
        quot <= {QW{1'b0}};
        divisor <= {1'b0, mb};
        if (sqrt_q) begin
          rem <= {RW{1'b0}};
          radicand <= ea[0] ? {ma, 1'b0} : {1'b0, ma};
        end else begin
          rem <= {{(RW - MW - 1) {1'b0}}, shift_dividend ? {ma, 1'b0} : {1'b0, ma}};
          radicand <= {(MW + 1) {1'b0}};
        end
        if (sp_hit) begin
          core_res   <= sp_res;
          core_flags <= {sp_nv, sp_dz, 3'd0};
        end
      end
      ST_ITER: begin
        rem <= rem_next;
        radicand <= {radicand[MW-2:0], 2'b00};
        quot <= {quot[QW-2:0], digit};
      end
      ST_SHIFT: begin
        quot_shifted <= quot >> shift_q;
        sticky_q <= (rem != {RW{1'b0}}) | ((quot_wide & lost_mask) != {WIDE{1'b0}});
      end
      default: begin
        if (overflow) begin
          core_res <= max_finite ? pack(is_d, is_h, sign_q, fmt_emax[XW-1:0] - 1'b1, {FW{1'b1}}) :
              pack(is_d, is_h, sign_q, {XW{1'b1}}, {FW{1'b0}});
        end else begin
          core_res <= pack(is_d, is_h, sign_q, exp_final[XW-1:0], frac);
        end
        core_flags <= {2'b00, overflow, tiny & inexact, inexact | overflow};
      end
    endcase
  end

endmodule
