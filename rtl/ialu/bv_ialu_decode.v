// Micro-op decode into the lane control word and the operand routing
module bv_ialu_decode (
    op,
    sew,
    vd_wide,
    vs2_wide,
    vm,
    vxrm,
    ctl,
    lw,
    ratio_a,
    ratio_b,
    sgn_a,
    sgn_b,
    narrow_out,
    mask_dst,
    v0_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  `include "bv_ialu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BV_UOP_OP_W-1:0] op;
  input wire [BV_SEW_W-1:0] sew;
  input wire vd_wide;
  input wire vs2_wide;
  input wire vm;
  input wire [BV_VXRM_W-1:0] vxrm;
  output reg [IALU_CTL_W-1:0] ctl;
  output reg [BV_SEW_W-1:0] lw;
  output reg [IALU_RATIO_W-1:0] ratio_a;
  output reg ratio_b;
  output reg sgn_a;
  output reg sgn_b;
  output reg narrow_out;
  output reg mask_dst;
  output reg v0_data;

  reg [IALU_CLS_W-1:0] cls;
  reg [IALU_SUB_W-1:0] sub;
  reg [IALU_CIN_W-1:0] cin;
  reg sgn;
  reg inv;
  reg swap;
  reg rnd;
  reg clip;
  reg all;

  always @(*) begin
    cls = IALU_CLS_ADD;
    sub = 3'd0;
    cin = IALU_CIN_ZERO;
    sgn = 1'b0;
    inv = 1'b0;
    swap = 1'b0;
    rnd = 1'b0;
    clip = 1'b0;
    all = 1'b0;
    ratio_a = 2'd0;
    narrow_out = 1'b0;
    mask_dst = 1'b0;
    v0_data = 1'b0;

    case (op)
      BV_IALU_SUB: begin
        inv = 1'b1;
        cin = IALU_CIN_ONE;
      end
      BV_IALU_RSUB: begin
        inv  = 1'b1;
        swap = 1'b1;
        cin  = IALU_CIN_ONE;
      end
      BV_IALU_MINU, BV_IALU_MIN, BV_IALU_MAXU, BV_IALU_MAX: begin
        cls = IALU_CLS_MINMAX;
        sub = (op == BV_IALU_MAXU || op == BV_IALU_MAX) ? IALU_SUB_MAX : IALU_SUB_MIN;
        sgn = (op == BV_IALU_MIN || op == BV_IALU_MAX);
        inv = 1'b1;
        cin = IALU_CIN_ONE;
      end
      BV_IALU_AND, BV_IALU_OR, BV_IALU_XOR: begin
        cls = IALU_CLS_LOGIC;
        sub = (op == BV_IALU_AND) ? IALU_SUB_AND : (op == BV_IALU_OR) ? IALU_SUB_OR : IALU_SUB_XOR;
      end
      BV_IALU_ADC: begin
        cin = IALU_CIN_V0;
        v0_data = 1'b1;
      end
      BV_IALU_SBC: begin
        inv = 1'b1;
        cin = IALU_CIN_NOT_V0;
        v0_data = 1'b1;
      end
      BV_IALU_MADC: begin
        cls = IALU_CLS_CARRY;
        cin = vm ? IALU_CIN_ZERO : IALU_CIN_V0;
        mask_dst = 1'b1;
        v0_data = 1'b1;
      end
      BV_IALU_MSBC: begin
        cls = IALU_CLS_CARRY;
        inv = 1'b1;
        cin = vm ? IALU_CIN_ONE : IALU_CIN_NOT_V0;
        mask_dst = 1'b1;
        v0_data = 1'b1;
      end
      BV_IALU_MERGE: begin
        cls = IALU_CLS_MERGE;
        all = vm;
        v0_data = 1'b1;
      end
      BV_IALU_SEQ, BV_IALU_SNE, BV_IALU_SLTU, BV_IALU_SLT,
        BV_IALU_SLEU, BV_IALU_SLE, BV_IALU_SGTU, BV_IALU_SGT: begin
        cls = IALU_CLS_CMP;
        inv = 1'b1;
        cin = IALU_CIN_ONE;
        mask_dst = 1'b1;
        sgn = (op == BV_IALU_SLT || op == BV_IALU_SLE || op == BV_IALU_SGT);
        case (op)
          BV_IALU_SEQ: sub = IALU_SUB_EQ;
          BV_IALU_SNE: sub = IALU_SUB_NE;
          BV_IALU_SLTU, BV_IALU_SLT: sub = IALU_SUB_LT;
          BV_IALU_SLEU, BV_IALU_SLE: sub = IALU_SUB_LE;
          default: sub = IALU_SUB_GT;
        endcase
      end
      BV_IALU_SADDU, BV_IALU_SADD: begin
        cls = IALU_CLS_SAT;
        sgn = (op == BV_IALU_SADD);
      end
      BV_IALU_SSUBU, BV_IALU_SSUB: begin
        cls = IALU_CLS_SAT;
        sgn = (op == BV_IALU_SSUB);
        inv = 1'b1;
        cin = IALU_CIN_ONE;
      end
      BV_IALU_SLL: cls = IALU_CLS_SHIFT;
      BV_IALU_SRL, BV_IALU_SRA: begin
        cls = IALU_CLS_SHIFT;
        sub = IALU_SUB_RIGHT;
        sgn = (op == BV_IALU_SRA);
      end
      BV_IALU_SSRL, BV_IALU_SSRA: begin
        cls = IALU_CLS_SSHIFT;
        sub = IALU_SUB_RIGHT;
        sgn = (op == BV_IALU_SSRA);
        rnd = 1'b1;
      end
      BV_IALU_NSRL, BV_IALU_NSRA, BV_IALU_NCLIPU, BV_IALU_NCLIP: begin
        cls = IALU_CLS_NARROW;
        sub = IALU_SUB_RIGHT;
        sgn = (op == BV_IALU_NSRA || op == BV_IALU_NCLIP);
        clip = (op == BV_IALU_NCLIPU || op == BV_IALU_NCLIP);
        rnd = clip;
        narrow_out = 1'b1;
      end
      BV_IALU_WADDU, BV_IALU_WADD: sgn = (op == BV_IALU_WADD);
      BV_IALU_WSUBU, BV_IALU_WSUB: begin
        sgn = (op == BV_IALU_WSUB);
        inv = 1'b1;
        cin = IALU_CIN_ONE;
      end
      BV_IALU_AADDU, BV_IALU_AADD, BV_IALU_ASUBU, BV_IALU_ASUB: begin
        cls = IALU_CLS_AVG;
        sgn = (op == BV_IALU_AADD || op == BV_IALU_ASUB);
        inv = (op == BV_IALU_ASUBU || op == BV_IALU_ASUB);
        cin = inv ? IALU_CIN_ONE : IALU_CIN_ZERO;
        rnd = 1'b1;
      end
      BV_IALU_ZEXT2, BV_IALU_SEXT2: begin
        cls = IALU_CLS_MOVE;
        ratio_a = 2'd1;
        sgn = (op == BV_IALU_SEXT2);
      end
      BV_IALU_ZEXT4, BV_IALU_SEXT4: begin
        cls = IALU_CLS_MOVE;
        ratio_a = 2'd2;
        sgn = (op == BV_IALU_SEXT4);
      end
      BV_IALU_ZEXT8, BV_IALU_SEXT8: begin
        cls = IALU_CLS_MOVE;
        ratio_a = 2'd3;
        sgn = (op == BV_IALU_SEXT8);
      end
      BV_IALU_MVNR: cls = IALU_CLS_MOVE;
      default: ;
    endcase

    // Widening reads single-width sources a half slice a step
    lw = (vd_wide | vs2_wide) ? sew + 2'd1 : sew;
    ratio_b = vd_wide | vs2_wide;
    if (vd_wide && !vs2_wide) ratio_a = 2'd1;
    sgn_a = sgn;
    sgn_b = sgn;

    ctl = {IALU_CTL_W{1'b0}};
    ctl[IALU_CTL_CLS_LSB+:IALU_CLS_W] = cls;
    ctl[IALU_CTL_SUB_LSB+:IALU_SUB_W] = sub;
    ctl[IALU_CTL_CIN_LSB+:IALU_CIN_W] = cin;
    ctl[IALU_CTL_LW_LSB+:BV_SEW_W] = lw;
    ctl[IALU_CTL_VXRM_LSB+:BV_VXRM_W] = vxrm;
    ctl[IALU_CTL_SGN_BIT] = sgn;
    ctl[IALU_CTL_INV_BIT] = inv;
    ctl[IALU_CTL_SWAP_BIT] = swap;
    ctl[IALU_CTL_RND_BIT] = rnd;
    ctl[IALU_CTL_CLIP_BIT] = clip;
    ctl[IALU_CTL_ALL_BIT] = all;
  end

endmodule
