// Rounding, packing, integer saturation and special results
module bv_fma_round #(
    parameter integer CW = 64,
    parameter integer SW = 162,
    parameter integer EXW = 14,
    parameter integer HAS_H = 1,
    parameter integer HAS_S = 1,
    parameter integer HAS_D = 1
) (
    norm,
    eoff,
    is_zero,
    sign,
    zero_sign,
    to_int,
    int_signed,
    fmt,
    rm,
    rod,
    res_nan,
    res_inf,
    inf_sign,
    nv_in,
    res,
    flags
);

  // Shared constants, most of which this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_fma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [SW-1:0] norm;
  input wire [EXW-1:0] eoff;
  input wire is_zero;
  input wire sign;
  input wire zero_sign;
  input wire to_int;
  input wire int_signed;
  input wire [FMA_FMT_W-1:0] fmt;
  input wire [BV_RM_W-1:0] rm;
  input wire rod;
  input wire res_nan;
  input wire res_inf;
  input wire inf_sign;
  input wire nv_in;
  output reg [CW-1:0] res;
  output reg [BV_FFLAGS_W-1:0] flags;

  localparam integer NW = SW + 64;
  localparam integer PH = BV_FP16_FRAC_W + 1;
  localparam integer PS = BV_FP32_FRAC_W + 1;
  localparam integer PD = BV_FP64_FRAC_W + 1;

  // Results are formed at 64 bits and only the slot width leaves
  /* verilator lint_off UNUSEDSIGNAL */

  wire [NW-1:0] np = {norm, 64'd0};

  function automatic round_up;
    input [BV_RM_W-1:0] rmode;
    input s;
    input lsb;
    input g;
    input st;
    begin
      case (rmode)
        BV_RM_RNE: round_up = g & (st | lsb);
        BV_RM_RDN: round_up = s & (g | st);
        BV_RM_RUP: round_up = ~s & (g | st);
        BV_RM_RMM: round_up = g;
        default:   round_up = 1'b0;
      endcase
    end
  endfunction

  function automatic [CW-1:0] inf_word;
    input [FMA_FMT_W-1:0] f;
    input s;
    reg [63:0] w;
    begin
      case (f)
        FMA_FMT_H: w = FMA_INF_H | (s ? FMA_SIGN_H : 64'd0);
        FMA_FMT_S: w = FMA_INF_S | (s ? FMA_SIGN_S : 64'd0);
        default:   w = FMA_INF_D | (s ? FMA_SIGN_D : 64'd0);
      endcase
      inf_word = w[CW-1:0];
    end
  endfunction

  reg [63:0] mant;
  reg guard;
  reg sticky;
  reg [63:0] mant2;
  reg guard2;
  reg sticky2;
  reg [63:0] ones_p;
  reg [64:0] mant_r;
  reg inc;
  reg inexact;
  reg carry;
  reg lead;
  reg [EXW:0] biased;
  reg [EXW:0] exp_max;
  reg [63:0] frac;
  reg tiny;
  reg overflow;
  reg ovf_inf;
  reg [63:0] fp_res;
  reg [63:0] canon_nan;
  reg [63:0] inf_val;
  reg [63:0] max_val;
  reg [63:0] int_max_s;
  reg [63:0] int_min_s;
  reg [63:0] int_max_u;
  reg [63:0] int_res;
  reg [63:0] int_mag;
  reg [63:0] int_half;
  reg int_carry;
  reg int_nv;
  reg [BV_FFLAGS_W-1:0] int_flags;
  integer pw;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    mant = 64'd0;
    guard = 1'b0;
    sticky = 1'b0;
    mant2 = 64'd0;
    guard2 = 1'b0;
    sticky2 = 1'b0;
    pw = 1;
    exp_max = 0;
    canon_nan = 64'd0;
    int_max_u = 64'd0;

    // Significand, guard and sticky at the result precision
    if (to_int) begin
      case (fmt)
        FMA_FMT_B: begin
          pw = 8;
          mant = {56'd0, np[NW-1-:8]};
          guard = np[NW-9];
          sticky = |np[NW-10:0];
          int_max_u = 64'hff;
        end
        FMA_FMT_H: begin
          pw = 16;
          mant = {48'd0, np[NW-1-:16]};
          guard = np[NW-17];
          sticky = |np[NW-18:0];
          int_max_u = 64'hffff;
        end
        FMA_FMT_S: begin
          if (CW >= 32) begin
            pw = 32;
            mant = {32'd0, np[NW-1-:32]};
            guard = np[NW-33];
            sticky = |np[NW-34:0];
            int_max_u = 64'hffff_ffff;
          end
        end
        default: begin
          if (CW >= 64) begin
            pw = 64;
            mant = np[NW-1-:64];
            guard = np[NW-65];
            sticky = |np[NW-66:0];
            int_max_u = {64{1'b1}};
          end
        end
      endcase
    end else begin
      case (fmt)
        FMA_FMT_H: begin
          if (HAS_H != 0) begin
            pw = PH;
            mant = {{(64 - PH) {1'b0}}, np[NW-1-:PH]};
            guard = np[NW-1-PH];
            sticky = |np[NW-2-PH:0];
            mant2 = {{(64 - PH) {1'b0}}, np[NW-2-:PH]};
            guard2 = np[NW-2-PH];
            sticky2 = |np[NW-3-PH:0];
            exp_max = (1 << BV_FP16_EXP_W) - 1;
            canon_nan = FMA_QNAN_H;
          end
        end
        FMA_FMT_S: begin
          if (HAS_S != 0) begin
            pw = PS;
            mant = {{(64 - PS) {1'b0}}, np[NW-1-:PS]};
            guard = np[NW-1-PS];
            sticky = |np[NW-2-PS:0];
            mant2 = {{(64 - PS) {1'b0}}, np[NW-2-:PS]};
            guard2 = np[NW-2-PS];
            sticky2 = |np[NW-3-PS:0];
            exp_max = (1 << BV_FP32_EXP_W) - 1;
            canon_nan = FMA_QNAN_S;
          end
        end
        default: begin
          if (HAS_D != 0) begin
            pw = PD;
            mant = {{(64 - PD) {1'b0}}, np[NW-1-:PD]};
            guard = np[NW-1-PD];
            sticky = |np[NW-2-PD:0];
            mant2 = {{(64 - PD) {1'b0}}, np[NW-2-:PD]};
            guard2 = np[NW-2-PD];
            sticky2 = |np[NW-3-PD:0];
            exp_max = (1 << BV_FP64_EXP_W) - 1;
            canon_nan = FMA_QNAN_D;
          end
        end
      endcase
    end

    // Increment
    inexact = guard | sticky;
    inc = round_up(rm, sign, mant[0], guard, sticky);
    mant_r = {1'b0, mant} + {64'd0, inc};
    carry = mant_r[pw];
    lead = mant_r[pw-1];

    // Float result
    biased = {1'b0, eoff} + (carry ? 2 : {{EXW{1'b0}}, lead});
    ones_p = ~({64{1'b1}} << pw);
    tiny = ~np[NW-1] & ~(((mant2 & ones_p) == ones_p) & round_up(rm, sign, 1'b1, guard2, sticky2));
    overflow = (biased >= exp_max);
    ovf_inf = (rm == BV_RM_RNE) | (rm == BV_RM_RMM) | ((rm == BV_RM_RDN) & sign) |
        ((rm == BV_RM_RUP) & ~sign);
    frac = carry ? 64'd0 : (mant_r[63:0] & (ones_p >> 1));
    if (rod) begin
      frac[0] = frac[0] | inexact;
    end
    inf_val = 64'd0;
    max_val = 64'd0;
    fp_res  = 64'd0;
    case (fmt)
      FMA_FMT_H: begin
        inf_val = FMA_INF_H | (sign ? FMA_SIGN_H : 64'd0);
        max_val = inf_val - 64'd1;
        fp_res = {
          {(BV_FP64_W - BV_FP16_W) {1'b0}},
          sign,
          biased[BV_FP16_EXP_W-1:0],
          frac[BV_FP16_FRAC_W-1:0]
        };
      end
      FMA_FMT_S: begin
        inf_val = FMA_INF_S | (sign ? FMA_SIGN_S : 64'd0);
        max_val = inf_val - 64'd1;
        fp_res = {
          {(BV_FP64_W - BV_FP32_W) {1'b0}},
          sign,
          biased[BV_FP32_EXP_W-1:0],
          frac[BV_FP32_FRAC_W-1:0]
        };
      end
      default: begin
        inf_val = FMA_INF_D | (sign ? FMA_SIGN_D : 64'd0);
        max_val = inf_val - 64'd1;
        fp_res  = {sign, biased[BV_FP64_EXP_W-1:0], frac[BV_FP64_FRAC_W-1:0]};
      end
    endcase

    // Integer result
    int_mag = mant_r[63:0];
    int_carry = carry;
    int_half = 64'd1 << (pw - 1);
    int_max_s = int_max_u >> 1;
    int_min_s = int_max_u & ~int_max_s;
    int_nv = 1'b0;
    int_res = sign ? (~int_mag + 64'd1) & int_max_u : int_mag;
    if (res_nan) begin
      int_nv  = 1'b1;
      int_res = int_signed ? int_max_s : int_max_u;
    end else if (res_inf || eoff != 0) begin
      int_nv  = 1'b1;
      int_res = sign ? (int_signed ? int_min_s : 64'd0) : (int_signed ? int_max_s : int_max_u);
    end else if (!int_signed) begin
      if (sign && (int_mag != 0 || int_carry)) begin
        int_nv  = 1'b1;
        int_res = 64'd0;
      end else if (int_carry) begin
        int_nv  = 1'b1;
        int_res = int_max_u;
      end
    end else begin
      if (!sign && (int_carry || int_mag >= int_half)) begin
        int_nv  = 1'b1;
        int_res = int_max_s;
      end else if (sign && (int_carry || int_mag > int_half)) begin
        int_nv  = 1'b1;
        int_res = int_min_s;
      end
    end
    int_flags = 5'd0;
    int_flags[BV_FLAG_NV] = int_nv | nv_in;
    int_flags[BV_FLAG_NX] = ~int_nv & ~nv_in & inexact;

    // Select
    flags = 5'd0;
    if (to_int) begin
      res   = int_res[CW-1:0];
      flags = int_flags;
    end else if (res_nan) begin
      res = canon_nan[CW-1:0];
      flags[BV_FLAG_NV] = nv_in;
    end else if (res_inf) begin
      res = inf_word(fmt, inf_sign);
      flags[BV_FLAG_NV] = nv_in;
    end else if (is_zero) begin
      res = inf_word(fmt, zero_sign) & ~inf_word(fmt, 1'b0);
    end else if (overflow) begin
      res = ovf_inf ? inf_val[CW-1:0] : max_val[CW-1:0];
      flags[BV_FLAG_OF] = 1'b1;
      flags[BV_FLAG_NX] = 1'b1;
    end else begin
      res = fp_res[CW-1:0];
      flags[BV_FLAG_NX] = inexact;
      flags[BV_FLAG_UF] = tiny & inexact;
    end
  end

endmodule
