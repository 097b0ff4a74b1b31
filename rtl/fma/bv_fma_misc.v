// Min/max, sign injection, classify, merge and compares of one element
module bv_fma_misc #(
    parameter integer CW = 64,
    parameter integer HAS_H = 1,
    parameter integer HAS_S = 1,
    parameter integer HAS_D = 1
) (
    a,
    b,
    fmt,
    kind,
    mode,
    sel,
    a_zero,
    a_inf,
    a_nan,
    a_snan,
    a_sub,
    b_zero,
    b_nan,
    b_snan,
    misc_res,
    misc_nv,
    misc_cmp
);

  // Shared constants, most of which this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_fma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [CW-1:0] a;
  input wire [CW-1:0] b;
  input wire [FMA_FMT_W-1:0] fmt;
  input wire [FMA_KIND_W-1:0] kind;
  input wire [FMA_MODE_W-1:0] mode;
  input wire sel;
  input wire a_zero;
  input wire a_inf;
  input wire a_nan;
  input wire a_snan;
  input wire a_sub;
  input wire b_zero;
  input wire b_nan;
  input wire b_snan;
  output reg [CW-1:0] misc_res;
  output reg misc_nv;
  output reg misc_cmp;

  wire [BV_FP64_W-1:0] aw = {{(BV_FP64_W - CW) {1'b0}}, a};
  wire [BV_FP64_W-1:0] bw = {{(BV_FP64_W - CW) {1'b0}}, b};

  reg sa;
  reg sb;
  reg [BV_FP64_W-2:0] mag_a;
  reg [BV_FP64_W-2:0] mag_b;
  reg [63:0] canon_nan;
  reg [63:0] sign_bit;
  reg lt_ab;
  reg lt_ba;
  reg both_zero;
  reg any_nan;
  reg any_snan;
  reg feq;
  reg flt;
  reg fgt;
  reg new_sign;
  // Formed at 64 bits, only the slot width leaves
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] res_w;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [9:0] class_bits;

  always @(*) begin
    sa = 1'b0;
    sb = 1'b0;
    mag_a = 63'd0;
    mag_b = 63'd0;
    canon_nan = 64'd0;
    sign_bit = 64'd0;

    // Sign and magnitude per format
    case (fmt)
      FMA_FMT_H: begin
        if (HAS_H != 0) begin
          sa = aw[BV_FP16_W-1];
          sb = bw[BV_FP16_W-1];
          mag_a = {{(BV_FP64_W - BV_FP16_W) {1'b0}}, aw[BV_FP16_W-2:0]};
          mag_b = {{(BV_FP64_W - BV_FP16_W) {1'b0}}, bw[BV_FP16_W-2:0]};
          canon_nan = FMA_QNAN_H;
          sign_bit = FMA_SIGN_H;
        end
      end
      FMA_FMT_S: begin
        if (HAS_S != 0) begin
          sa = aw[BV_FP32_W-1];
          sb = bw[BV_FP32_W-1];
          mag_a = {{(BV_FP64_W - BV_FP32_W) {1'b0}}, aw[BV_FP32_W-2:0]};
          mag_b = {{(BV_FP64_W - BV_FP32_W) {1'b0}}, bw[BV_FP32_W-2:0]};
          canon_nan = FMA_QNAN_S;
          sign_bit = FMA_SIGN_S;
        end
      end
      FMA_FMT_D: begin
        if (HAS_D != 0) begin
          sa = aw[BV_FP64_W-1];
          sb = bw[BV_FP64_W-1];
          mag_a = aw[BV_FP64_W-2:0];
          mag_b = bw[BV_FP64_W-2:0];
          canon_nan = FMA_QNAN_D;
          sign_bit = FMA_SIGN_D;
        end
      end
      default: ;
    endcase

    // Ordering with -0 below +0
    if (sa != sb) begin
      lt_ab = sa;
      lt_ba = sb;
    end else if (sa) begin
      lt_ab = mag_a > mag_b;
      lt_ba = mag_b > mag_a;
    end else begin
      lt_ab = mag_a < mag_b;
      lt_ba = mag_b < mag_a;
    end
    both_zero = a_zero & b_zero;
    any_nan = a_nan | b_nan;
    any_snan = a_snan | b_snan;
    feq = ~any_nan & ((sa == sb && mag_a == mag_b) | both_zero);
    flt = ~any_nan & lt_ab & ~both_zero;
    fgt = ~any_nan & lt_ba & ~both_zero;

    // Class mask
    class_bits = 10'd0;
    class_bits[0] = sa & a_inf;
    class_bits[1] = sa & ~a_inf & ~a_nan & ~a_zero & ~a_sub;
    class_bits[2] = sa & a_sub;
    class_bits[3] = sa & a_zero;
    class_bits[4] = ~sa & a_zero;
    class_bits[5] = ~sa & a_sub;
    class_bits[6] = ~sa & ~a_inf & ~a_nan & ~a_zero & ~a_sub;
    class_bits[7] = ~sa & a_inf;
    class_bits[8] = a_snan;
    class_bits[9] = a_nan & ~a_snan;

    res_w = 64'd0;
    misc_nv = 1'b0;
    misc_cmp = 1'b0;
    new_sign = sb;
    case (kind)
      FMA_KIND_MINMAX: begin
        misc_nv = any_snan;
        if (a_nan & b_nan) begin
          res_w = canon_nan;
        end else if (a_nan) begin
          res_w = bw;
        end else if (b_nan) begin
          res_w = aw;
        end else if (lt_ab ^ (mode == FMA_MODE_MAX)) begin
          res_w = aw;
        end else begin
          res_w = bw;
        end
      end
      FMA_KIND_SGNJ: begin
        case (mode)
          FMA_MODE_SGNJN: new_sign = ~sb;
          FMA_MODE_SGNJX: new_sign = sa ^ sb;
          default: new_sign = sb;
        endcase
        res_w = {1'b0, mag_a} | (new_sign ? sign_bit : 64'd0);
      end
      FMA_KIND_CLASS: begin
        res_w = {54'd0, class_bits};
      end
      FMA_KIND_MERGE: begin
        res_w = sel ? bw : aw;
      end
      FMA_KIND_CMP: begin
        case (mode)
          FMA_MODE_EQ: begin
            misc_cmp = feq;
            misc_nv  = any_snan;
          end
          FMA_MODE_NE: begin
            misc_cmp = ~feq;
            misc_nv  = any_snan;
          end
          FMA_MODE_LT: begin
            misc_cmp = flt;
            misc_nv  = any_nan;
          end
          FMA_MODE_LE: begin
            misc_cmp = flt | feq;
            misc_nv  = any_nan;
          end
          FMA_MODE_GT: begin
            misc_cmp = fgt;
            misc_nv  = any_nan;
          end
          default: begin
            misc_cmp = fgt | feq;
            misc_nv  = any_nan;
          end
        endcase
      end
      default: ;
    endcase
    misc_res = res_w[CW-1:0];
  end

endmodule
