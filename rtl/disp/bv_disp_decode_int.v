// Decode of the integer, mask and permutation forms of OP-V (OPIVV/X/I, OPMVV/X)
module bv_disp_decode_int (
    dec_insn,
    dec_rs1,
    dec_vstart,
    cfg_vill,
    cfg_sew,
    cfg_vl,
    int_dec_out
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
  input wire cfg_vill;
  input wire [BV_SEW_W-1:0] cfg_sew;
  input wire [BV_VL_W-1:0] cfg_vl;
  output wire [BV_DISP_DEC_W-1:0] int_dec_out;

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
  wire [BV_XLEN-1:0] uimm5 = {
    {(BV_XLEN - BV_INSN_IMM5_W) {1'b0}}, dec_insn[BV_INSN_VS1_LSB+:BV_INSN_IMM5_W]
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

  // log2 of a whole-register count, given as the count minus one (0, 1, 3 or 7)
  function [BV_LMUL_W-1:0] whole_log2;
    input [BV_UOP_NF_W-1:0] nregs_m1;
    integer b;
    begin
      whole_log2 = {BV_LMUL_W{1'b0}};
      for (b = 0; b < BV_UOP_NF_W; b = b + 1)
      whole_log2 = whole_log2 + {{(BV_LMUL_W - 1) {1'b0}}, nregs_m1[b]};
    end
  endfunction

  function [BV_VL_W-1:0] whole_len;
    input [BV_UOP_NF_W-1:0] nregs_m1;
    input [BV_SEW_W-1:0] ew;
    begin
      whole_len = ({{(BV_VL_W - BV_UOP_NF_W) {1'b0}}, nregs_m1} + 1'b1) << (BV_VLENB_LOG2[BV_DESC_U_W-1:0] - {1'b0, ew});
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

    case (funct3)
      F3_IVV, F3_IVX, F3_IVI: begin
        case (funct6)
          6'b000000: begin
            known  = 1'b1;
            dec_op = BV_IALU_ADD;
          end
          6'b000010: begin
            known  = !form_i;
            dec_op = BV_IALU_SUB;
          end
          6'b000011: begin
            known  = !form_v;
            dec_op = BV_IALU_RSUB;
          end
          6'b000100, 6'b000101, 6'b000110, 6'b000111: begin
            known  = !form_i;
            dec_op = BV_IALU_MINU + {{(BV_UOP_OP_W - 2) {1'b0}}, funct6[1:0]};
          end
          6'b001001, 6'b001010, 6'b001011: begin
            known  = 1'b1;
            dec_op = BV_IALU_AND + {{(BV_UOP_OP_W - 2) {1'b0}}, funct6[1:0]} - 1'b1;
          end
          6'b001100: begin
            known = 1'b1;
            dec_unit = BV_UNIT_PERM;
            dec_op = BV_PERM_RGATHER;
            dec_scalar = form_i ? uimm5 : dec_rs1;
            dec_vs2_kind = BV_RANGE_ALL;
            dec_ovl_none1 = 1'b1;
            dec_ovl_none2 = 1'b1;
          end
          6'b001110: begin
            known = 1'b1;
            dec_unit = BV_UNIT_PERM;
            if (form_v) begin
              dec_op = BV_PERM_RGATHEREI16;
              vs1_ew = BV_DISP_U_16;
              dec_vs2_kind = BV_RANGE_ALL;
              dec_ovl_none1 = 1'b1;
            end else begin
              dec_op = BV_PERM_SLIDEUP;
              dec_scalar = form_i ? uimm5 : dec_rs1;
              dec_vs2_kind = BV_RANGE_PREFIX;
            end
            dec_ovl_none2 = 1'b1;
          end
          6'b001111: begin
            known = !form_v;
            dec_unit = BV_UNIT_PERM;
            dec_op = BV_PERM_SLIDEDOWN;
            dec_scalar = form_i ? uimm5 : dec_rs1;
            dec_vs2_kind = BV_RANGE_ALL;
          end
          6'b010000: begin
            known  = !vm;
            dec_op = BV_IALU_ADC;
          end
          6'b010001: begin
            known = 1'b1;
            dec_op = BV_IALU_MADC;
            dec_vd_kind = BV_RANGE_MASK;
            dec_vd_rd = 1'b1;
            dec_v0_check = 1'b0;
          end
          6'b010010: begin
            known  = !vm && !form_i;
            dec_op = BV_IALU_SBC;
          end
          6'b010011: begin
            known = !form_i;
            dec_op = BV_IALU_MSBC;
            dec_vd_kind = BV_RANGE_MASK;
            dec_vd_rd = 1'b1;
            dec_v0_check = 1'b0;
          end
          6'b010111: begin
            known = !vm || (field_vs2 == {BV_VREG_IDX_W{1'b0}});
            dec_op = BV_IALU_MERGE;
            dec_vs2_en = !vm;
          end
          6'b011000, 6'b011001, 6'b011100, 6'b011101: begin
            known = 1'b1;
            case (funct6[2:0])
              3'b000:  dec_op = BV_IALU_SEQ;
              3'b001:  dec_op = BV_IALU_SNE;
              3'b100:  dec_op = BV_IALU_SLEU;
              default: dec_op = BV_IALU_SLE;
            endcase
            dec_vd_kind = BV_RANGE_MASK;
            dec_vd_rd = 1'b1;
            dec_v0_check = 1'b0;
          end
          6'b011010, 6'b011011: begin
            known = !form_i;
            dec_op = BV_IALU_SLTU + {{(BV_UOP_OP_W - 1) {1'b0}}, funct6[0]};
            dec_vd_kind = BV_RANGE_MASK;
            dec_vd_rd = 1'b1;
            dec_v0_check = 1'b0;
          end
          6'b011110, 6'b011111: begin
            known = !form_v;
            dec_op = BV_IALU_SGTU + {{(BV_UOP_OP_W - 1) {1'b0}}, funct6[0]};
            dec_vd_kind = BV_RANGE_MASK;
            dec_vd_rd = 1'b1;
            dec_v0_check = 1'b0;
          end
          6'b100000, 6'b100001: begin
            known  = 1'b1;
            dec_op = BV_IALU_SADDU + {{(BV_UOP_OP_W - 1) {1'b0}}, funct6[0]};
          end
          6'b100010, 6'b100011: begin
            known  = !form_i;
            dec_op = BV_IALU_SSUBU + {{(BV_UOP_OP_W - 1) {1'b0}}, funct6[0]};
          end
          6'b100101: begin
            known = 1'b1;
            dec_op = BV_IALU_SLL;
            dec_scalar = form_i ? uimm5 : dec_rs1;
          end
          6'b100111: begin
            if (form_i) begin
              // vmv<nr>r.v copies whole registers and ignores vtype
              known = vm && (field_vs1 == 5'd0 || field_vs1 == 5'd1 ||
                               field_vs1 == 5'd3 || field_vs1 == 5'd7);
              need_vtype = 1'b0;
              dec_op = BV_IALU_MVNR;
              dec_sew = cfg_vill ? BV_SEW_8 : cfg_sew;
              vd_ew = {1'b0, dec_sew};
              vs2_ew = {1'b0, dec_sew};
              whole_log = whole_log2(field_vs1[BV_UOP_NF_W-1:0]);
              dec_vd_kind = BV_RANGE_WHOLE;
              dec_vs2_kind = BV_RANGE_WHOLE;
              dec_uvl = whole_len(field_vs1[BV_UOP_NF_W-1:0], dec_sew);
              dec_scalar_en = 1'b0;
            end else begin
              known = 1'b1;
              dec_unit = BV_UNIT_IMUL;
              dec_op = BV_IMUL_SMUL;
            end
          end
          6'b101000, 6'b101001, 6'b101010, 6'b101011: begin
            known = 1'b1;
            dec_op = BV_IALU_SRL + {{(BV_UOP_OP_W - 2) {1'b0}}, funct6[1:0]};
            dec_scalar = form_i ? uimm5 : dec_rs1;
          end
          6'b101100, 6'b101101, 6'b101110, 6'b101111: begin
            known = 1'b1;
            dec_op = BV_IALU_NSRL + {{(BV_UOP_OP_W - 2) {1'b0}}, funct6[1:0]};
            dec_scalar = form_i ? uimm5 : dec_rs1;
            dec_vs2_wide = 1'b1;
            vs2_ew = sew_p1;
          end
          6'b110000, 6'b110001: begin
            known = form_v;
            dec_unit = BV_UNIT_PERM;
            dec_op = BV_PERM_WREDSUMU + {{(BV_UOP_OP_W - 1) {1'b0}}, funct6[0]};
            need_vstart0 = 1'b1;
            vd_ew = sew_p1;
            vs1_ew = sew_p1;
            dec_vd_kind = BV_RANGE_ELEM0;
            dec_vs1_kind = BV_RANGE_ELEM0;
            dec_v0_check = 1'b0;
          end
          default: known = 1'b0;
        endcase
      end

      F3_MVV, F3_MVX: begin
        case (funct6)
          6'b000000, 6'b000001, 6'b000010, 6'b000011,
            6'b000100, 6'b000101, 6'b000110, 6'b000111: begin
            known = form_v;
            dec_unit = BV_UNIT_PERM;
            dec_op = BV_PERM_REDSUM + {{(BV_UOP_OP_W - 3) {1'b0}}, funct6[2:0]};
            need_vstart0 = 1'b1;
            dec_vd_kind = BV_RANGE_ELEM0;
            dec_vs1_kind = BV_RANGE_ELEM0;
            dec_v0_check = 1'b0;
          end
          6'b001000, 6'b001001, 6'b001010, 6'b001011: begin
            known  = 1'b1;
            dec_op = BV_IALU_AADDU + {{(BV_UOP_OP_W - 2) {1'b0}}, funct6[1:0]};
          end
          6'b001110, 6'b001111: begin
            known = form_x;
            dec_unit = BV_UNIT_PERM;
            dec_op = BV_PERM_SLIDE1UP + {{(BV_UOP_OP_W - 1) {1'b0}}, funct6[0]};
            dec_vs2_kind = funct6[0] ? BV_RANGE_GROUP : BV_RANGE_PREFIX;
            dec_ovl_none2 = !funct6[0];
          end
          6'b010000: begin
            dec_unit = BV_UNIT_PERM;
            dec_v0_check = 1'b0;
            if (form_v) begin
              dec_vs1_en = 1'b0;
              dec_vd_wr = 1'b0;
              dec_xd = 1'b1;
              dec_vs2_kind = BV_RANGE_MASK;
              case (field_vs1)
                5'b00000: begin
                  known = vm;
                  dec_op = BV_PERM_MV_X_S;
                  dec_vs2_kind = BV_RANGE_ELEM0;
                  always_issue = 1'b1;
                  dec_uvl = BV_DISP_VL_ONE;
                  dec_uvstart = {BV_VSTART_W{1'b0}};
                end
                5'b10000: begin
                  known = 1'b1;
                  dec_op = BV_PERM_CPOP;
                  need_vstart0 = 1'b1;
                end
                5'b10001: begin
                  known = 1'b1;
                  dec_op = BV_PERM_FIRST;
                  need_vstart0 = 1'b1;
                  noop_first = 1'b1;
                end
                default: known = 1'b0;
              endcase
            end else begin
              known = vm && (field_vs2 == {BV_VREG_IDX_W{1'b0}});
              dec_op = BV_PERM_MV_S_X;
              scalar_move = 1'b1;
              dec_vs2_en = 1'b0;
              dec_vd_kind = BV_RANGE_ELEM0;
              dec_uvl = BV_DISP_VL_ONE;
              dec_uvstart = {BV_VSTART_W{1'b0}};
            end
          end
          6'b010010: begin
            known = form_v && (field_vs1[4:3] == 2'b00) && (field_vs1[2:1] != 2'b00);
            dec_vs1_en = 1'b0;
            dec_op = BV_IALU_ZEXT2 + {{(BV_UOP_OP_W - 1) {1'b0}}, field_vs1[0]};
            case (field_vs1[2:1])
              2'b01: begin
                dec_op = BV_IALU_ZEXT8 + {{(BV_UOP_OP_W - 1) {1'b0}}, field_vs1[0]};
                vs2_ew = {1'b0, cfg_sew} - 3'd3;
                wide_fail = (cfg_sew != BV_SEW_64);
              end
              2'b10: begin
                dec_op = BV_IALU_ZEXT4 + {{(BV_UOP_OP_W - 1) {1'b0}}, field_vs1[0]};
                vs2_ew = {1'b0, cfg_sew} - 3'd2;
                wide_fail = (cfg_sew < BV_SEW_32);
              end
              default: begin
                vs2_ew = {1'b0, cfg_sew} - 3'd1;
                wide_fail = (cfg_sew == BV_SEW_8);
              end
            endcase
          end
          6'b010100: begin
            dec_unit = BV_UNIT_PERM;
            dec_vs1_en = 1'b0;
            dec_vs2_kind = BV_RANGE_MASK;
            dec_ovl_none2 = 1'b1;
            case (field_vs1)
              5'b00001, 5'b00010, 5'b00011: begin
                known = form_v;
                dec_op = (field_vs1[1:0] == 2'b01) ? BV_PERM_MSBF
                      : (field_vs1[1:0] == 2'b11) ? BV_PERM_MSIF : BV_PERM_MSOF;
                need_vstart0 = 1'b1;
                dec_vd_kind = BV_RANGE_MASK;
                dec_vd_rd = 1'b1;
              end
              5'b10000: begin
                known = form_v;
                dec_op = BV_PERM_IOTA;
                need_vstart0 = 1'b1;
              end
              5'b10001: begin
                known = form_v && (field_vs2 == {BV_VREG_IDX_W{1'b0}});
                dec_op = BV_PERM_ID;
                dec_vs2_en = 1'b0;
                dec_ovl_none2 = 1'b0;
              end
              default: known = 1'b0;
            endcase
          end
          6'b010111: begin
            known = form_v && vm;
            dec_unit = BV_UNIT_PERM;
            dec_op = BV_PERM_COMPRESS;
            need_vstart0 = 1'b1;
            dec_vs1_kind = BV_RANGE_MASK;
            dec_ovl_none1 = 1'b1;
            dec_ovl_none2 = 1'b1;
          end
          6'b011000, 6'b011001, 6'b011010, 6'b011011,
            6'b011100, 6'b011101, 6'b011110, 6'b011111: begin
            known = form_v && vm;
            dec_unit = BV_UNIT_PERM;
            dec_op = BV_PERM_MANDN + {{(BV_UOP_OP_W - 3) {1'b0}}, funct6[2:0]};
            dec_vd_kind = BV_RANGE_MASK;
            dec_vs1_kind = BV_RANGE_MASK;
            dec_vs2_kind = BV_RANGE_MASK;
            dec_vd_rd = 1'b1;
          end
          6'b100000, 6'b100001, 6'b100010, 6'b100011: begin
            known = 1'b1;
            dec_unit = BV_UNIT_IMUL;
            dec_op = BV_IMUL_DIVU + {{(BV_UOP_OP_W - 2) {1'b0}}, funct6[1:0]};
          end
          6'b100100: begin
            known = 1'b1;
            dec_unit = BV_UNIT_IMUL;
            dec_op = BV_IMUL_MULHU;
          end
          6'b100101: begin
            known = 1'b1;
            dec_unit = BV_UNIT_IMUL;
            dec_op = BV_IMUL_MUL;
          end
          6'b100110: begin
            known = 1'b1;
            dec_unit = BV_UNIT_IMUL;
            dec_op = BV_IMUL_MULHSU;
          end
          6'b100111: begin
            known = 1'b1;
            dec_unit = BV_UNIT_IMUL;
            dec_op = BV_IMUL_MULH;
          end
          6'b101001, 6'b101011, 6'b101101, 6'b101111: begin
            known = 1'b1;
            dec_unit = BV_UNIT_IMUL;
            dec_vd_rd = 1'b1;
            case (funct6[2:1])
              2'b00:   dec_op = BV_IMUL_MADD;
              2'b01:   dec_op = BV_IMUL_NMSUB;
              2'b10:   dec_op = BV_IMUL_MACC;
              default: dec_op = BV_IMUL_NMSAC;
            endcase
          end
          6'b110000, 6'b110001, 6'b110010, 6'b110011,
            6'b110100, 6'b110101, 6'b110110, 6'b110111: begin
            known = 1'b1;
            dec_op = BV_IALU_WADDU + {{(BV_UOP_OP_W - 2) {1'b0}}, funct6[1:0]};
            dec_vd_wide = 1'b1;
            dec_vs2_wide = funct6[2];
            vd_ew = sew_p1;
            vs2_ew = funct6[2] ? sew_p1 : {1'b0, cfg_sew};
            wide_fail = (cfg_sew == BV_SEW_64);
          end
          6'b111000, 6'b111010, 6'b111011: begin
            known = 1'b1;
            dec_unit = BV_UNIT_IMUL;
            dec_op = (funct6[1:0] == 2'b00) ? BV_IMUL_WMULU
                  : (funct6[1:0] == 2'b10) ? BV_IMUL_WMULSU : BV_IMUL_WMUL;
            dec_vd_wide = 1'b1;
            vd_ew = sew_p1;
            wide_fail = (cfg_sew == BV_SEW_64);
          end
          6'b111100, 6'b111101, 6'b111110, 6'b111111: begin
            known = form_x || (funct6[1:0] != 2'b10);
            dec_unit = BV_UNIT_IMUL;
            dec_op = BV_IMUL_WMACCU + {{(BV_UOP_OP_W - 2) {1'b0}}, funct6[1:0]};
            if (funct6[1:0] == 2'b10) dec_op = BV_IMUL_WMACCUS;
            if (funct6[1:0] == 2'b11) dec_op = BV_IMUL_WMACCSU;
            dec_vd_wide = 1'b1;
            dec_vd_rd = 1'b1;
            vd_ew = sew_p1;
            wide_fail = (cfg_sew == BV_SEW_64);
          end
          default: known = 1'b0;
        endcase
      end
      default: known = 1'b0;
    endcase
  end

  assign int_dec_out = {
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
