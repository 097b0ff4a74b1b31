// Decode of the floating-point forms of OP-V (OPFVV, OPFVF)
module bv_disp_decode_fp (
    dec_insn,
    dec_rs1,
    dec_vstart,
    cfg_sew,
    cfg_vl,
    fp_dec_out
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  `include "bv_disp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Only the OP-V fields are decoded here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BV_INSN_W-1:0] dec_insn;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BV_XLEN-1:0] dec_rs1;
  input wire [BV_VSTART_W-1:0] dec_vstart;
  input wire [BV_SEW_W-1:0] cfg_sew;
  input wire [BV_VL_W-1:0] cfg_vl;
  output wire [BV_DISP_DEC_W-1:0] fp_dec_out;

  localparam [BV_INSN_FUNCT3_W-1:0] F3_IVV = 3'd0;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_FVV = 3'd1;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_MVV = 3'd2;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_IVI = 3'd3;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_IVX = 3'd4;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_FVF = 3'd5;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_MVX = 3'd6;

  // Instruction fields
  wire [BV_INSN_FUNCT3_W-1:0] funct3 = dec_insn[BV_INSN_FUNCT3_LSB+:BV_INSN_FUNCT3_W];
  wire [BV_INSN_FUNCT6_W-1:0] funct6 = dec_insn[BV_INSN_FUNCT6_LSB+:BV_INSN_FUNCT6_W];
  wire vm = dec_insn[BV_INSN_VM_BIT];
  wire [BV_VREG_IDX_W-1:0] field_vs1 = dec_insn[BV_INSN_VS1_LSB+:BV_VREG_IDX_W];
  wire [BV_VREG_IDX_W-1:0] field_vs2 = dec_insn[BV_INSN_VS2_LSB+:BV_VREG_IDX_W];
  wire [BV_XLEN-1:0] simm5 = {
    {(BV_XLEN - BV_INSN_IMM5_W) {dec_insn[BV_INSN_VS1_LSB+BV_INSN_IMM5_W-1]}},
    dec_insn[BV_INSN_VS1_LSB+:BV_INSN_IMM5_W]
  };
  wire form_v = (funct3 == F3_IVV) || (funct3 == F3_MVV) || (funct3 == F3_FVV);
  wire form_x = (funct3 == F3_IVX) || (funct3 == F3_MVX) || (funct3 == F3_FVF);
  wire form_i = (funct3 == F3_IVI);
  wire [BV_DESC_U_W-1:0] sew_p1 = {1'b0, cfg_sew} + 1'b1;

  // Class decode
  reg known;
  reg need_vtype;
  reg need_vstart0;
  reg uses_rm;
  reg fp_fail;
  reg wide_fail;
  reg always_issue;
  reg noop_first;
  reg scalar_move;
  reg [BV_UNIT_W-1:0] dec_unit;
  reg [BV_UOP_OP_W-1:0] dec_op;
  reg [BV_SEW_W-1:0] dec_sew;
  reg dec_vd_wide;
  reg dec_vs2_wide;
  reg dec_vs1_en;
  reg dec_vs2_en;
  reg dec_vd_rd;
  reg dec_vd_wr;
  reg dec_scalar_en;
  reg dec_xd;
  reg [BV_XLEN-1:0] dec_scalar;
  reg [BV_VL_W-1:0] dec_uvl;
  reg [BV_VSTART_W-1:0] dec_uvstart;
  reg [BV_DESC_U_W-1:0] vd_ew;
  reg [BV_DESC_U_W-1:0] vs1_ew;
  reg [BV_DESC_U_W-1:0] vs2_ew;
  reg [BV_RANGE_W-1:0] dec_vd_kind;
  reg [BV_RANGE_W-1:0] dec_vs1_kind;
  reg [BV_RANGE_W-1:0] dec_vs2_kind;
  reg [BV_LMUL_W-1:0] whole_log;
  reg dec_ovl_none1;
  reg dec_ovl_none2;
  reg dec_v0_check;

  function fp_ok;
    input [BV_DESC_U_W-1:0] ew;
    begin
      case (ew)
        BV_DISP_U_16: fp_ok = (BV_HAS_FP16 != 0);
        BV_DISP_U_32: fp_ok = 1'b1;
        BV_DISP_U_64: fp_ok = (BV_HAS_FP64 != 0);
        default: fp_ok = 1'b0;
      endcase
    end
  endfunction

  // Integer side of a conversion. The trimmed builds drop the 64-bit and 16-bit
  // lane slots together with FP64 and FP16, so those integer widths go too.
  function int_ok;
    input [BV_DESC_U_W-1:0] ew;
    begin
      case (ew)
        BV_DISP_U_16: int_ok = (BV_HAS_FP16 != 0);
        BV_DISP_U_64: int_ok = (BV_HAS_FP64 != 0);
        default: int_ok = 1'b1;
      endcase
    end
  endfunction

  always @* begin
    // Defaults: an unmasked single-width vector operation at SEW
    known = 1'b0;
    need_vtype = 1'b1;
    need_vstart0 = 1'b0;
    uses_rm = 1'b0;
    fp_fail = 1'b0;
    wide_fail = 1'b0;
    always_issue = 1'b0;
    noop_first = 1'b0;
    scalar_move = 1'b0;
    dec_unit = BV_UNIT_IALU;
    dec_op = {BV_UOP_OP_W{1'b0}};
    dec_sew = cfg_sew;
    dec_vd_wide = 1'b0;
    dec_vs2_wide = 1'b0;
    dec_vs1_en = form_v;
    dec_vs2_en = 1'b1;
    dec_vd_rd = 1'b0;
    dec_vd_wr = 1'b1;
    dec_scalar_en = form_x || form_i;
    dec_xd = 1'b0;
    dec_scalar = form_i ? simm5 : dec_rs1;
    dec_uvl = cfg_vl;
    dec_uvstart = dec_vstart;
    vd_ew = {1'b0, cfg_sew};
    vs1_ew = {1'b0, cfg_sew};
    vs2_ew = {1'b0, cfg_sew};
    dec_vd_kind = BV_RANGE_GROUP;
    dec_vs1_kind = BV_RANGE_GROUP;
    dec_vs2_kind = BV_RANGE_GROUP;
    whole_log = {BV_LMUL_W{1'b0}};
    dec_ovl_none1 = 1'b0;
    dec_ovl_none2 = 1'b0;
    dec_v0_check = !vm;

    // OPFVV and OPFVF
    dec_unit = BV_UNIT_FMA;
    fp_fail = !fp_ok({1'b0, cfg_sew});
    uses_rm = 1'b1;
    case (funct6)
      6'b000000: begin
        known  = 1'b1;
        dec_op = BV_FMA_ADD;
      end
      6'b000010: begin
        known  = 1'b1;
        dec_op = BV_FMA_SUB;
      end
      6'b000100: begin
        known  = 1'b1;
        dec_op = BV_FMA_MIN;
      end
      6'b000110: begin
        known  = 1'b1;
        dec_op = BV_FMA_MAX;
      end
      6'b000001, 6'b000011, 6'b000101, 6'b000111: begin
        known = form_v;
        dec_unit = BV_UNIT_PERM;
        dec_op = (funct6[2:1] == 2'b00) ? BV_PERM_FREDUSUM
                : (funct6[2:1] == 2'b01) ? BV_PERM_FREDOSUM
                : (funct6[2:1] == 2'b10) ? BV_PERM_FREDMIN : BV_PERM_FREDMAX;
        need_vstart0 = 1'b1;
        dec_vd_kind = BV_RANGE_ELEM0;
        dec_vs1_kind = BV_RANGE_ELEM0;
        dec_v0_check = 1'b0;
      end
      6'b001000, 6'b001001, 6'b001010: begin
        known  = 1'b1;
        dec_op = BV_FMA_SGNJ + {{(BV_UOP_OP_W - 2) {1'b0}}, funct6[1:0]};
      end
      6'b001110, 6'b001111: begin
        known = form_x;
        dec_unit = BV_UNIT_PERM;
        dec_op = BV_PERM_FSLIDE1UP + {{(BV_UOP_OP_W - 1) {1'b0}}, funct6[0]};
        dec_vs2_kind = funct6[0] ? BV_RANGE_GROUP : BV_RANGE_PREFIX;
        dec_ovl_none2 = !funct6[0];
      end
      6'b010000: begin
        dec_unit = BV_UNIT_PERM;
        dec_v0_check = 1'b0;
        if (form_v) begin
          known = vm && (field_vs1 == {BV_VREG_IDX_W{1'b0}});
          dec_op = BV_PERM_FMV_F_S;
          dec_vd_wr = 1'b0;
          dec_xd = 1'b1;
          dec_vs2_kind = BV_RANGE_ELEM0;
          always_issue = 1'b1;
          dec_uvl = BV_DISP_VL_ONE;
          dec_uvstart = {BV_VSTART_W{1'b0}};
        end else begin
          known = vm && (field_vs2 == {BV_VREG_IDX_W{1'b0}});
          dec_op = BV_PERM_FMV_S_F;
          scalar_move = 1'b1;
          dec_vs2_en = 1'b0;
          dec_vd_kind = BV_RANGE_ELEM0;
          dec_uvl = BV_DISP_VL_ONE;
          dec_uvstart = {BV_VSTART_W{1'b0}};
        end
      end
      6'b010010: begin
        // Conversions, sub-opcode in the vs1 field
        known = form_v;
        dec_vs1_en = 1'b0;
        case (field_vs1)
          5'b00000: dec_op = BV_FMA_CVT_XU_F;
          5'b00001: dec_op = BV_FMA_CVT_X_F;
          5'b00010: dec_op = BV_FMA_CVT_F_XU;
          5'b00011: dec_op = BV_FMA_CVT_F_X;
          5'b00110: dec_op = BV_FMA_CVT_RTZ_XU_F;
          5'b00111: dec_op = BV_FMA_CVT_RTZ_X_F;
          5'b01000, 5'b01110: dec_op = field_vs1[2] ? BV_FMA_CVT_RTZ_XU_F : BV_FMA_CVT_XU_F;
          5'b01001, 5'b01111: dec_op = field_vs1[2] ? BV_FMA_CVT_RTZ_X_F : BV_FMA_CVT_X_F;
          5'b01010: dec_op = BV_FMA_CVT_F_XU;
          5'b01011: dec_op = BV_FMA_CVT_F_X;
          5'b01100: dec_op = BV_FMA_CVT_F_F;
          5'b10000, 5'b10110: dec_op = field_vs1[2] ? BV_FMA_CVT_RTZ_XU_F : BV_FMA_CVT_XU_F;
          5'b10001, 5'b10111: dec_op = field_vs1[2] ? BV_FMA_CVT_RTZ_X_F : BV_FMA_CVT_X_F;
          5'b10010: dec_op = BV_FMA_CVT_F_XU;
          5'b10011: dec_op = BV_FMA_CVT_F_X;
          5'b10100: dec_op = BV_FMA_CVT_F_F;
          5'b10101: dec_op = BV_FMA_CVT_ROD_F_F;
          default: known = 1'b0;
        endcase
        case (field_vs1[4:3])
          2'b01: begin
            // Widening: the FP side is the source, the destination or both
            dec_vd_wide = 1'b1;
            vd_ew = sew_p1;
            wide_fail = (cfg_sew == BV_SEW_64);
            case (field_vs1[2:0])
              3'b010, 3'b011: fp_fail = !fp_ok(sew_p1) || !int_ok({1'b0, cfg_sew});
              3'b100: fp_fail = !fp_ok({1'b0, cfg_sew}) || !fp_ok(sew_p1);
              default: fp_fail = !fp_ok({1'b0, cfg_sew}) || !int_ok(sew_p1);
            endcase
          end
          2'b10: begin
            dec_vs2_wide = 1'b1;
            vs2_ew = sew_p1;
            wide_fail = (cfg_sew == BV_SEW_64);
            case (field_vs1[2:0])
              3'b010, 3'b011: fp_fail = !fp_ok({1'b0, cfg_sew}) || !int_ok(sew_p1);
              3'b100, 3'b101: fp_fail = !fp_ok({1'b0, cfg_sew}) || !fp_ok(sew_p1);
              default: fp_fail = !fp_ok(sew_p1) || !int_ok({1'b0, cfg_sew});
            endcase
          end
          default: ;
        endcase
      end
      6'b010011: begin
        known = form_v && (field_vs1 == 5'b00000 || field_vs1 == 5'b10000);
        dec_vs1_en = 1'b0;
        if (field_vs1[4]) begin
          dec_op = BV_FMA_CLASS;
        end else begin
          dec_unit = BV_UNIT_FDIV;
          dec_op   = BV_FDIV_SQRT;
        end
      end
      6'b010111: begin
        known = form_x && (!vm || field_vs2 == {BV_VREG_IDX_W{1'b0}});
        dec_op = BV_FMA_MERGE;
        dec_vs2_en = !vm;
      end
      6'b011000, 6'b011001, 6'b011011, 6'b011100: begin
        known = 1'b1;
        dec_vd_kind = BV_RANGE_MASK;
        dec_vd_rd = 1'b1;
        dec_v0_check = 1'b0;
        case (funct6[2:0])
          3'b000:  dec_op = BV_FMA_FEQ;
          3'b001:  dec_op = BV_FMA_FLE;
          3'b011:  dec_op = BV_FMA_FLT;
          default: dec_op = BV_FMA_FNE;
        endcase
      end
      6'b011101, 6'b011111: begin
        known = form_x;
        dec_op = funct6[1] ? BV_FMA_FGE : BV_FMA_FGT;
        dec_vd_kind = BV_RANGE_MASK;
        dec_vd_rd = 1'b1;
        dec_v0_check = 1'b0;
      end
      6'b100000, 6'b100001: begin
        known = form_x || !funct6[0];
        dec_unit = BV_UNIT_FDIV;
        dec_op = funct6[0] ? BV_FDIV_RDIV : BV_FDIV_DIV;
      end
      6'b100100: begin
        known  = 1'b1;
        dec_op = BV_FMA_MUL;
      end
      6'b100111: begin
        known  = form_x;
        dec_op = BV_FMA_RSUB;
      end
      6'b101000, 6'b101001, 6'b101010, 6'b101011, 6'b101100, 6'b101101, 6'b101110, 6'b101111: begin
        known = 1'b1;
        dec_vd_rd = 1'b1;
        case (funct6[2:0])
          3'b000:  dec_op = BV_FMA_MADD;
          3'b001:  dec_op = BV_FMA_NMADD;
          3'b010:  dec_op = BV_FMA_MSUB;
          3'b011:  dec_op = BV_FMA_NMSUB;
          3'b100:  dec_op = BV_FMA_MACC;
          3'b101:  dec_op = BV_FMA_NMACC;
          3'b110:  dec_op = BV_FMA_MSAC;
          default: dec_op = BV_FMA_NMSAC;
        endcase
      end
      6'b110000, 6'b110010, 6'b110100, 6'b110110: begin
        known = 1'b1;
        dec_op = funct6[1] ? BV_FMA_SUB : BV_FMA_ADD;
        dec_vd_wide = 1'b1;
        dec_vs2_wide = funct6[2];
        vd_ew = sew_p1;
        vs2_ew = funct6[2] ? sew_p1 : {1'b0, cfg_sew};
        wide_fail = (cfg_sew == BV_SEW_64);
        fp_fail = !fp_ok({1'b0, cfg_sew}) || !fp_ok(sew_p1);
      end
      6'b110001, 6'b110011: begin
        known = form_v;
        dec_unit = BV_UNIT_PERM;
        dec_op = funct6[1] ? BV_PERM_FWREDOSUM : BV_PERM_FWREDUSUM;
        need_vstart0 = 1'b1;
        vd_ew = sew_p1;
        vs1_ew = sew_p1;
        dec_vd_kind = BV_RANGE_ELEM0;
        dec_vs1_kind = BV_RANGE_ELEM0;
        dec_v0_check = 1'b0;
        wide_fail = (cfg_sew == BV_SEW_64);
        fp_fail = !fp_ok({1'b0, cfg_sew}) || !fp_ok(sew_p1);
      end
      6'b111000: begin
        known = 1'b1;
        dec_op = BV_FMA_MUL;
        dec_vd_wide = 1'b1;
        vd_ew = sew_p1;
        wide_fail = (cfg_sew == BV_SEW_64);
        fp_fail = !fp_ok({1'b0, cfg_sew}) || !fp_ok(sew_p1);
      end
      6'b111100, 6'b111101, 6'b111110, 6'b111111: begin
        known = 1'b1;
        case (funct6[1:0])
          2'b00:   dec_op = BV_FMA_MACC;
          2'b01:   dec_op = BV_FMA_NMACC;
          2'b10:   dec_op = BV_FMA_MSAC;
          default: dec_op = BV_FMA_NMSAC;
        endcase
        dec_vd_wide = 1'b1;
        dec_vd_rd = 1'b1;
        vd_ew = sew_p1;
        wide_fail = (cfg_sew == BV_SEW_64);
        fp_fail = !fp_ok({1'b0, cfg_sew}) || !fp_ok(sew_p1);
      end
      default: known = 1'b0;
    endcase
  end

  assign fp_dec_out = {
    known,
    need_vtype,
    need_vstart0,
    uses_rm,
    fp_fail,
    wide_fail,
    always_issue,
    noop_first,
    scalar_move,
    dec_unit,
    dec_op,
    dec_sew,
    dec_vd_wide,
    dec_vs2_wide,
    dec_vs1_en,
    dec_vs2_en,
    dec_vd_rd,
    dec_vd_wr,
    dec_scalar_en,
    dec_xd,
    dec_scalar,
    dec_uvl,
    dec_uvstart,
    vd_ew,
    vs1_ew,
    vs2_ew,
    dec_vd_kind,
    dec_vs1_kind,
    dec_vs2_kind,
    whole_log,
    dec_ovl_none1,
    dec_ovl_none2,
    dec_v0_check
  };

endmodule
