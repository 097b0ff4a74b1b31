// Micro-op to lane control and operand routing
module bv_fma_decode (
    op,
    sew,
    vd_wide,
    vs2_wide,
    frm,
    ctl,
    src_a_vs2,
    src_b,
    src_c,
    lw,
    vs1_narrow,
    vs2_narrow,
    narrow_out,
    is_cmp,
    is_merge
);

  // Shared constants, most of which this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_fma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BV_UOP_OP_W-1:0] op;
  input wire [BV_SEW_W-1:0] sew;
  input wire vd_wide;
  input wire vs2_wide;
  input wire [BV_RM_W-1:0] frm;
  output reg [FMA_CTL_W-1:0] ctl;
  output reg src_a_vs2;
  output reg [FMA_SRC_W-1:0] src_b;
  output reg [FMA_SRC_W-1:0] src_c;
  output wire [FMA_FMT_W-1:0] lw;
  output wire vs1_narrow;
  output wire vs2_narrow;
  output wire narrow_out;
  output wire is_cmp;
  output wire is_merge;

  localparam [FMA_SRC_W-1:0] SRC_VS1 = 2'd0;
  localparam [FMA_SRC_W-1:0] SRC_VS2 = 2'd1;
  localparam [FMA_SRC_W-1:0] SRC_VD = 2'd2;

  wire wide_op = vd_wide | vs2_wide;
  wire [FMA_FMT_W-1:0] sew_wide = sew + 2'd1;
  wire [FMA_FMT_W-1:0] fmt_vd = vd_wide ? sew_wide : sew;
  wire [FMA_FMT_W-1:0] fmt_vs2 = vs2_wide ? sew_wide : sew;

  assign lw = wide_op ? sew_wide : sew;
  assign vs1_narrow = wide_op;
  assign vs2_narrow = wide_op & ~vs2_wide;
  assign narrow_out = vs2_wide & ~vd_wide;
  assign is_cmp = (op >= BV_FMA_FEQ) && (op <= BV_FMA_FGE);
  assign is_merge = (op == BV_FMA_MERGE);

  reg [FMA_KIND_W-1:0] kind;
  reg [FMA_MODE_W-1:0] mode;
  reg [FMA_FMT_W-1:0] fmt_ab;
  reg [FMA_FMT_W-1:0] fmt_c;
  reg [FMA_FMT_W-1:0] fmt_r;
  reg [BV_RM_W-1:0] rm;
  reg rod;
  reg use_prod;
  reg use_add;
  reg b_one;
  reg neg_prod;
  reg neg_add;
  reg int_signed;

  always @(*) begin
    kind = FMA_KIND_ARITH;
    mode = 3'd0;
    fmt_ab = sew;
    fmt_c = sew;
    fmt_r = fmt_vd;
    rm = frm;
    rod = 1'b0;
    use_prod = 1'b1;
    use_add = 1'b1;
    b_one = 1'b0;
    neg_prod = 1'b0;
    neg_add = 1'b0;
    int_signed = 1'b0;
    src_a_vs2 = 1'b1;
    src_b = SRC_VS1;
    src_c = SRC_VD;

    case (op)
      // Add forms multiply by one. The wide forms take vs2 as the addend, because a
      // subnormal addend narrower than the result has its leading one far below its
      // exponent, and the slot would then drop a product placed under it to sticky.
      BV_FMA_ADD, BV_FMA_SUB, BV_FMA_RSUB: begin
        b_one = 1'b1;
        if (vs2_wide) begin
          src_a_vs2 = 1'b0;
          src_c = SRC_VS2;
          fmt_c = fmt_vs2;
          neg_prod = (op == BV_FMA_SUB);
        end else begin
          fmt_ab = fmt_vs2;
          src_c = SRC_VS1;
          neg_add = (op == BV_FMA_SUB);
          neg_prod = (op == BV_FMA_RSUB);
        end
      end
      BV_FMA_MUL: begin
        use_add = 1'b0;
      end
      BV_FMA_MACC, BV_FMA_NMACC, BV_FMA_MSAC, BV_FMA_NMSAC: begin
        src_a_vs2 = 1'b0;
        src_b = SRC_VS2;
        fmt_c = fmt_vd;
        neg_prod = (op == BV_FMA_NMACC) | (op == BV_FMA_NMSAC);
        neg_add = (op == BV_FMA_NMACC) | (op == BV_FMA_MSAC);
      end
      BV_FMA_MADD, BV_FMA_NMADD, BV_FMA_MSUB, BV_FMA_NMSUB: begin
        src_a_vs2 = 1'b0;
        src_b = SRC_VD;
        src_c = SRC_VS2;
        neg_prod = (op == BV_FMA_NMADD) | (op == BV_FMA_NMSUB);
        neg_add = (op == BV_FMA_NMADD) | (op == BV_FMA_MSUB);
      end
      BV_FMA_MIN, BV_FMA_MAX: begin
        kind = FMA_KIND_MINMAX;
        mode = (op == BV_FMA_MAX) ? FMA_MODE_MAX : FMA_MODE_MIN;
      end
      BV_FMA_SGNJ: begin
        kind = FMA_KIND_SGNJ;
        mode = FMA_MODE_SGNJ;
      end
      BV_FMA_SGNJN: begin
        kind = FMA_KIND_SGNJ;
        mode = FMA_MODE_SGNJN;
      end
      BV_FMA_SGNJX: begin
        kind = FMA_KIND_SGNJ;
        mode = FMA_MODE_SGNJX;
      end
      BV_FMA_CLASS: begin
        kind = FMA_KIND_CLASS;
      end
      BV_FMA_MERGE: begin
        kind = FMA_KIND_MERGE;
      end
      BV_FMA_FEQ: begin
        kind = FMA_KIND_CMP;
        mode = FMA_MODE_EQ;
      end
      BV_FMA_FNE: begin
        kind = FMA_KIND_CMP;
        mode = FMA_MODE_NE;
      end
      BV_FMA_FLT: begin
        kind = FMA_KIND_CMP;
        mode = FMA_MODE_LT;
      end
      BV_FMA_FLE: begin
        kind = FMA_KIND_CMP;
        mode = FMA_MODE_LE;
      end
      BV_FMA_FGT: begin
        kind = FMA_KIND_CMP;
        mode = FMA_MODE_GT;
      end
      BV_FMA_FGE: begin
        kind = FMA_KIND_CMP;
        mode = FMA_MODE_GE;
      end
      // Conversions take their source as the addend
      BV_FMA_CVT_XU_F, BV_FMA_CVT_X_F, BV_FMA_CVT_RTZ_XU_F, BV_FMA_CVT_RTZ_X_F: begin
        kind = FMA_KIND_F2I;
        use_prod = 1'b0;
        src_c = SRC_VS2;
        fmt_c = fmt_vs2;
        int_signed = (op == BV_FMA_CVT_X_F) | (op == BV_FMA_CVT_RTZ_X_F);
        if (op == BV_FMA_CVT_RTZ_XU_F || op == BV_FMA_CVT_RTZ_X_F) begin
          rm = BV_RM_RTZ;
        end
      end
      BV_FMA_CVT_F_XU, BV_FMA_CVT_F_X: begin
        kind = FMA_KIND_I2F;
        use_prod = 1'b0;
        src_c = SRC_VS2;
        fmt_c = fmt_vs2;
        int_signed = (op == BV_FMA_CVT_F_X);
      end
      BV_FMA_CVT_F_F, BV_FMA_CVT_ROD_F_F: begin
        use_prod = 1'b0;
        src_c = SRC_VS2;
        fmt_c = fmt_vs2;
        if (op == BV_FMA_CVT_ROD_F_F) begin
          rod = 1'b1;
          rm  = BV_RM_RTZ;
        end
      end
      default: ;
    endcase

    ctl = 24'd0;
    ctl[FMA_CTL_KIND_LSB+:FMA_KIND_W] = kind;
    ctl[FMA_CTL_MODE_LSB+:FMA_MODE_W] = mode;
    ctl[FMA_CTL_FMT_AB_LSB+:FMA_FMT_W] = fmt_ab;
    ctl[FMA_CTL_FMT_C_LSB+:FMA_FMT_W] = fmt_c;
    ctl[FMA_CTL_FMT_R_LSB+:FMA_FMT_W] = fmt_r;
    ctl[FMA_CTL_RM_LSB+:BV_RM_W] = rm;
    ctl[FMA_CTL_ROD_BIT] = rod;
    ctl[FMA_CTL_USE_PROD_BIT] = use_prod;
    ctl[FMA_CTL_USE_ADD_BIT] = use_add;
    ctl[FMA_CTL_B_ONE_BIT] = b_one;
    ctl[FMA_CTL_NEG_PROD_BIT] = neg_prod;
    ctl[FMA_CTL_NEG_ADD_BIT] = neg_add;
    ctl[FMA_CTL_SIGNED_BIT] = int_signed;
    ctl[FMA_CTL_LW_LSB+:FMA_FMT_W] = lw;
  end

endmodule
