// Instruction decode into micro-op fields and operand descriptors
//
// One combinational pass maps an instruction word to its unit, operation, micro-op
// flags and, for each of vd, vs1 and vs2, the element width, EMUL and range kind that
// bv_disp_group turns into alignment, overlap and slice-set results. Everything that
// makes an encoding illegal without looking at register groups is collected here.
module bv_disp_decode (
    dec_insn,
    dec_rs1,
    dec_req_frm,
    dec_vstart,
    cfg_vill,
    cfg_sew,
    cfg_lmul,
    cfg_vl,
    dec_cfg,
    dec_cfg_ok,
    dec_mem,
    dec_xd,
    dec_bad,
    dec_noop,
    dec_noop_result,
    dec_unit,
    dec_op,
    dec_sew,
    dec_vd_wide,
    dec_vs2_wide,
    dec_vs1_en,
    dec_vs2_en,
    dec_vd_rd,
    dec_vd_wr,
    dec_masked,
    dec_scalar_en,
    dec_scalar,
    dec_frm,
    dec_mop,
    dec_umop,
    dec_nf,
    dec_eew,
    dec_uvl,
    dec_uvstart,
    dec_vd_kind,
    dec_vs1_kind,
    dec_vs2_kind,
    dec_vd_u,
    dec_vs1_u,
    dec_vs2_u,
    dec_vd_emul,
    dec_vs1_emul,
    dec_vs2_emul,
    dec_vd_ewb,
    dec_vs1_ewb,
    dec_vs2_ewb,
    dec_vd_fields,
    dec_ovl_none1,
    dec_ovl_none2,
    dec_v0_check
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  `include "bv_disp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The vd field is checked by bv_disp_group
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BV_INSN_W-1:0] dec_insn;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BV_XLEN-1:0] dec_rs1;
  input wire [BV_RM_W-1:0] dec_req_frm;
  input wire [BV_VSTART_W-1:0] dec_vstart;
  input wire cfg_vill;
  input wire [BV_SEW_W-1:0] cfg_sew;
  input wire [BV_LMUL_W-1:0] cfg_lmul;
  input wire [BV_VL_W-1:0] cfg_vl;
  output reg dec_cfg;
  output wire dec_cfg_ok;
  output reg dec_mem;
  output reg dec_xd;
  output reg dec_bad;
  output reg dec_noop;
  output reg [BV_XLEN-1:0] dec_noop_result;
  output reg [BV_UNIT_W-1:0] dec_unit;
  output reg [BV_UOP_OP_W-1:0] dec_op;
  output reg [BV_SEW_W-1:0] dec_sew;
  output reg dec_vd_wide;
  output reg dec_vs2_wide;
  output reg dec_vs1_en;
  output reg dec_vs2_en;
  output reg dec_vd_rd;
  output reg dec_vd_wr;
  output reg dec_masked;
  output reg dec_scalar_en;
  output reg [BV_XLEN-1:0] dec_scalar;
  output reg [BV_RM_W-1:0] dec_frm;
  output reg [BV_UOP_MOP_W-1:0] dec_mop;
  output reg [BV_UOP_UMOP_W-1:0] dec_umop;
  output reg [BV_UOP_NF_W-1:0] dec_nf;
  output reg [BV_SEW_W-1:0] dec_eew;
  output reg [BV_VL_W-1:0] dec_uvl;
  output reg [BV_VSTART_W-1:0] dec_uvstart;
  output reg [BV_RANGE_W-1:0] dec_vd_kind;
  output reg [BV_RANGE_W-1:0] dec_vs1_kind;
  output reg [BV_RANGE_W-1:0] dec_vs2_kind;
  output reg [BV_DESC_U_W-1:0] dec_vd_u;
  output reg [BV_DESC_U_W-1:0] dec_vs1_u;
  output reg [BV_DESC_U_W-1:0] dec_vs2_u;
  output reg signed [BV_DESC_EMUL_W-1:0] dec_vd_emul;
  output reg signed [BV_DESC_EMUL_W-1:0] dec_vs1_emul;
  output reg signed [BV_DESC_EMUL_W-1:0] dec_vs2_emul;
  output reg [BV_DESC_EWB_W-1:0] dec_vd_ewb;
  output reg [BV_DESC_EWB_W-1:0] dec_vs1_ewb;
  output reg [BV_DESC_EWB_W-1:0] dec_vs2_ewb;
  output reg [BV_DESC_FIELDS_W-1:0] dec_vd_fields;
  output reg dec_ovl_none1;
  output reg dec_ovl_none2;
  output reg dec_v0_check;

  // Units present in bv_top; enabling one is a one-line change. The dispatch testbench
  // defines BV_DISP_ALL_UNITS to check the decode of every class before its unit exists.
`ifdef BV_DISP_ALL_UNITS
  localparam integer BV_DISP_ALL = 1;
`else
  localparam integer BV_DISP_ALL = 0;
`endif
  localparam integer BV_DISP_HAS_IALU = BV_DISP_ALL | 1;
  localparam integer BV_DISP_HAS_IMUL = BV_DISP_ALL | 1;
  localparam integer BV_DISP_HAS_FMA = BV_DISP_ALL | 1;
  localparam integer BV_DISP_HAS_FDIV = BV_DISP_ALL | 1;
  localparam integer BV_DISP_HAS_DOT = BV_DISP_ALL | 1;
  localparam integer BV_DISP_HAS_PERM = BV_DISP_ALL | 1;
  localparam integer BV_DISP_HAS_PERM_SLIDE = BV_DISP_ALL | 1;
  localparam integer BV_DISP_HAS_PERM_GATHER = BV_DISP_ALL | 1;
  localparam integer BV_DISP_HAS_PERM_COMPRESS = BV_DISP_ALL | 1;
  localparam integer BV_DISP_HAS_PERM_FRED = BV_DISP_ALL | 1;
  localparam integer BV_DISP_HAS_LSU = BV_DISP_ALL | 1;
  localparam integer BV_DISP_HAS_LSU_STRIDE = BV_DISP_ALL | 1;
  localparam integer BV_DISP_HAS_LSU_INDEX = BV_DISP_ALL | 1;
  localparam integer BV_DISP_HAS_LSU_SEGMENT = BV_DISP_ALL | 1;
  localparam integer BV_DISP_HAS_LSU_FF = BV_DISP_ALL | 1;

  // Major opcodes and OP-V operand forms
  localparam [BV_INSN_OPCODE_W-1:0] OPC_LOAD_FP = 7'h07;
  localparam [BV_INSN_OPCODE_W-1:0] OPC_STORE_FP = 7'h27;
  localparam [BV_INSN_OPCODE_W-1:0] OPC_OP_V = 7'h57;
  localparam [BV_INSN_OPCODE_W-1:0] OPC_CUSTOM2 = 7'h5b;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_IVV = 3'd0;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_FVV = 3'd1;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_MVV = 3'd2;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_IVI = 3'd3;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_IVX = 3'd4;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_FVF = 3'd5;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_MVX = 3'd6;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_CFG = 3'd7;

  // Custom-2 encodings
  localparam [BV_INSN_FUNCT6_W-1:0] F6_TRV4 = 6'b000000;
  localparam [BV_INSN_FUNCT6_W-1:0] F6_DOT4 = 6'b000001;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_DOT_IEEE = 3'b001;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_DOT_BF16 = 3'b010;

  // Width field of loads and stores
  localparam [BV_INSN_FUNCT3_W-1:0] F3_MEM_8 = 3'b000;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_MEM_16 = 3'b101;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_MEM_32 = 3'b110;
  localparam [BV_INSN_FUNCT3_W-1:0] F3_MEM_64 = 3'b111;

  localparam [BV_UOP_NF_W-1:0] NF_ONE = {BV_UOP_NF_W{1'b0}};
  localparam signed [BV_DESC_EMUL_W-1:0] EMUL_ONE = 0;
  localparam [BV_DESC_EWB_W-1:0] EWB_BYTE = BV_DISP_BYTE_BITS_LOG2[BV_DESC_EWB_W-1:0];
  localparam [BV_SEW_W-1:0] DOT_ADJ = BV_DISP_DOT_TERMS_LOG2[BV_SEW_W-1:0];

  // Instruction fields
  wire [BV_INSN_OPCODE_W-1:0] opcode = dec_insn[BV_INSN_OPCODE_LSB+:BV_INSN_OPCODE_W];
  wire [BV_INSN_FUNCT3_W-1:0] funct3 = dec_insn[BV_INSN_FUNCT3_LSB+:BV_INSN_FUNCT3_W];
  wire [BV_INSN_FUNCT6_W-1:0] funct6 = dec_insn[BV_INSN_FUNCT6_LSB+:BV_INSN_FUNCT6_W];
  wire vm = dec_insn[BV_INSN_VM_BIT];
  wire [BV_VREG_IDX_W-1:0] field_vs2 = dec_insn[BV_INSN_VS2_LSB+:BV_VREG_IDX_W];
  wire [BV_UOP_NF_W-1:0] field_nf = dec_insn[BV_INSN_NF_LSB+:BV_UOP_NF_W];
  wire field_mew = dec_insn[BV_INSN_MEW_BIT];
  wire [BV_UOP_MOP_W-1:0] field_mop = dec_insn[BV_INSN_MOP_LSB+:BV_UOP_MOP_W];
  wire [BV_XLEN-1:0] simm5 = {
    {(BV_XLEN - BV_INSN_IMM5_W) {dec_insn[BV_INSN_VS1_LSB+BV_INSN_IMM5_W-1]}},
    dec_insn[BV_INSN_VS1_LSB+:BV_INSN_IMM5_W]
  };

  wire mem_store = (opcode == OPC_STORE_FP);
  wire form_v = (funct3 == F3_IVV) || (funct3 == F3_MVV) || (funct3 == F3_FVV);
  wire form_x = (funct3 == F3_IVX) || (funct3 == F3_MVX) || (funct3 == F3_FVF);
  wire form_i = (funct3 == F3_IVI);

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

  // EMUL = (EEW / SEW) x LMUL as log2, with ADJ more for a vfdot4 source
  function signed [BV_DESC_EMUL_W-1:0] emul_log2;
    input [BV_DESC_U_W-1:0] ew;
    input [BV_SEW_W-1:0] sew;
    input [BV_LMUL_W-1:0] lmul;
    input [BV_SEW_W-1:0] adj;
    begin
      emul_log2 = $signed({{(BV_DESC_EMUL_W - BV_DESC_U_W) {1'b0}}, ew}) -
          $signed({{(BV_DESC_EMUL_W - BV_SEW_W) {1'b0}}, sew}) +
          $signed({{(BV_DESC_EMUL_W - BV_LMUL_W) {lmul[BV_LMUL_W-1]}}, lmul}) +
          $signed({{(BV_DESC_EMUL_W - BV_SEW_W) {1'b0}}, adj});
    end
  endfunction

  function [BV_VL_W-1:0] whole_len;
    input [BV_UOP_NF_W-1:0] nregs_m1;
    input [BV_SEW_W-1:0] ew;
    begin
      whole_len = ({{(BV_VL_W - BV_UOP_NF_W) {1'b0}}, nregs_m1} + 1'b1) << (BV_VLENB_LOG2[BV_DESC_U_W-1:0] - {1'b0, ew});
    end
  endfunction

  // OP-V arithmetic forms
  wire [BV_DISP_DEC_W-1:0] int_dec;
  wire [BV_DISP_DEC_W-1:0] fp_dec;

  bv_disp_decode_int u_int (
      .dec_insn   (dec_insn),
      .dec_rs1    (dec_rs1),
      .dec_vstart (dec_vstart),
      .cfg_vill   (cfg_vill),
      .cfg_sew    (cfg_sew),
      .cfg_vl     (cfg_vl),
      .int_dec_out(int_dec)
  );

  bv_disp_decode_fp u_fp (
      .dec_insn  (dec_insn),
      .dec_rs1   (dec_rs1),
      .dec_vstart(dec_vstart),
      .cfg_sew   (cfg_sew),
      .cfg_vl    (cfg_vl),
      .fp_dec_out(fp_dec)
  );

  // Configuration forms; vsetvl needs bits 30:25 clear
  wire cfg_known = !dec_insn[BV_INSN_VSETVL_BIT] || dec_insn[BV_INSN_VSETIVLI_BIT]
      || (dec_insn[BV_INSN_VSETIVLI_BIT-1:BV_INSN_VM_BIT] == 0);

  assign dec_cfg_ok = (opcode == OPC_OP_V) && (funct3 == F3_CFG) && cfg_known;

  // Working variables
  reg known;
  reg need_vtype;
  reg need_vstart0;
  reg uses_rm;
  reg fp_fail;
  reg wide_fail;
  reg always_issue;
  reg noop_first;
  reg scalar_move;
  reg dot4;
  reg [BV_DESC_U_W-1:0] vd_ew;
  reg [BV_DESC_U_W-1:0] vs1_ew;
  reg [BV_DESC_U_W-1:0] vs2_ew;
  reg [BV_SEW_W-1:0] src_adj;
  reg [BV_LMUL_W-1:0] whole_log;
  reg [BV_VL_W-1:0] chk_vl;
  reg [BV_VSTART_W-1:0] chk_vstart;
  reg unit_ok;
  reg [BV_SEW_W-1:0] mem_ew;
  reg mem_whole;
  reg mem_mask;
  reg mem_ff;
  reg mem_index;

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
    dot4 = 1'b0;
    vd_ew = {1'b0, cfg_sew};
    vs1_ew = {1'b0, cfg_sew};
    vs2_ew = {1'b0, cfg_sew};
    src_adj = {BV_SEW_W{1'b0}};
    whole_log = {BV_LMUL_W{1'b0}};
    mem_ew = BV_SEW_8;
    mem_whole = 1'b0;
    mem_mask = 1'b0;
    mem_ff = 1'b0;
    mem_index = 1'b0;

    dec_cfg = 1'b0;
    dec_mem = 1'b0;
    dec_xd = 1'b0;
    dec_unit = BV_UNIT_IALU;
    dec_op = {BV_UOP_OP_W{1'b0}};
    dec_sew = cfg_sew;
    dec_vd_wide = 1'b0;
    dec_vs2_wide = 1'b0;
    dec_vs1_en = form_v;
    dec_vs2_en = 1'b1;
    dec_vd_rd = 1'b0;
    dec_vd_wr = 1'b1;
    dec_masked = !vm;
    dec_scalar_en = form_x || form_i;
    dec_scalar = form_i ? simm5 : dec_rs1;
    dec_frm = dec_req_frm;
    dec_mop = BV_MOP_UNIT;
    dec_umop = BV_UMOP_NORMAL;
    dec_nf = NF_ONE;
    dec_eew = BV_SEW_8;
    dec_uvl = cfg_vl;
    dec_uvstart = dec_vstart;
    dec_vd_kind = BV_RANGE_GROUP;
    dec_vs1_kind = BV_RANGE_GROUP;
    dec_vs2_kind = BV_RANGE_GROUP;
    dec_vd_fields = {{(BV_DESC_FIELDS_W - 1) {1'b0}}, 1'b1};
    dec_ovl_none1 = 1'b0;
    dec_ovl_none2 = 1'b0;
    dec_v0_check = !vm;

    case (opcode)
      // Arithmetic and configuration
      OPC_OP_V: begin
        case (funct3)
          F3_CFG: begin
            known = cfg_known;
            dec_cfg = 1'b1;
            need_vtype = 1'b0;
            dec_vd_wr = 1'b0;
            dec_vs2_en = 1'b0;
            dec_scalar_en = 1'b0;
            dec_masked = 1'b0;
            dec_v0_check = 1'b0;
          end

          default: begin
            {known,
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
             dec_v0_check} = (funct3 == F3_FVV || funct3 == F3_FVF) ? fp_dec : int_dec;
          end
        endcase
      end

      // Vector loads and stores
      OPC_LOAD_FP, OPC_STORE_FP: begin
        dec_mem = 1'b1;
        dec_unit = mem_store ? BV_UNIT_ST : BV_UNIT_LD;
        dec_op = {BV_UOP_OP_W{1'b0}};
        dec_vd_rd = mem_store;
        dec_vd_wr = !mem_store;
        dec_vs1_en = 1'b0;
        dec_vs2_en = 1'b0;
        dec_scalar_en = 1'b0;
        dec_scalar = dec_rs1;
        dec_v0_check = !vm && !mem_store;
        dec_mop = field_mop;
        dec_nf = field_nf;
        case (funct3)
          F3_MEM_8:  mem_ew = BV_SEW_8;
          F3_MEM_16: mem_ew = BV_SEW_16;
          F3_MEM_32: mem_ew = BV_SEW_32;
          default:   mem_ew = BV_SEW_64;
        endcase
        dec_eew = mem_ew;
        known = (funct3 == F3_MEM_8 || funct3 == F3_MEM_16 || funct3 == F3_MEM_32
            || funct3 == F3_MEM_64) && !field_mew;
        mem_index = (field_mop == BV_MOP_INDEX_UNORD) || (field_mop == BV_MOP_INDEX_ORD);
        if (field_mop == BV_MOP_UNIT) begin
          dec_umop = field_vs2;
          mem_whole = (field_vs2 == BV_UMOP_WHOLE);
          mem_mask = (field_vs2 == BV_UMOP_MASK);
          mem_ff = (field_vs2 == BV_UMOP_FF) && !mem_store;
          if (!(field_vs2 == BV_UMOP_NORMAL || mem_whole || mem_mask || mem_ff)) known = 1'b0;
        end
        if (mem_whole) begin
          // NFIELDS of 1, 2, 4 or 8, so nf + 1 is a power of two
          if (!vm || ((field_nf & (field_nf + 1'b1)) != NF_ONE)) known = 1'b0;
          if (mem_store && mem_ew != BV_SEW_8) known = 1'b0;
          need_vtype = 1'b0;
          dec_sew = cfg_vill ? BV_SEW_8 : cfg_sew;
          vd_ew = {1'b0, mem_ew};
          whole_log = whole_log2(field_nf);
          dec_vd_kind = BV_RANGE_WHOLE;
          dec_uvl = whole_len(field_nf, mem_ew);
        end else if (mem_mask) begin
          if (!vm || field_nf != NF_ONE || mem_ew != BV_SEW_8) known = 1'b0;
          vd_ew = BV_DISP_U_8;
          dec_vd_kind = BV_RANGE_MASKLS;
          dec_uvl = (cfg_vl >> BV_DISP_BYTE_BITS_LOG2)
              + {{(BV_VL_W - 1) {1'b0}}, |cfg_vl[BV_DISP_BYTE_BITS_LOG2-1:0]};
        end else if (mem_index) begin
          vs2_ew = {1'b0, mem_ew};
          dec_vs2_en = 1'b1;
          dec_vd_fields = {1'b0, field_nf} + 4'd1;
          dec_ovl_none2 = (field_nf != NF_ONE) && !mem_store;
        end else begin
          vd_ew = {1'b0, mem_ew};
          dec_vd_fields = {1'b0, field_nf} + 4'd1;
        end
      end

      // Custom-2: vftrv4 and vfdot4
      OPC_CUSTOM2: begin
        dec_unit = BV_UNIT_DOT;
        dec_frm = BV_RM_RNE;
        dec_ovl_none1 = 1'b1;
        dec_v0_check = 1'b0;
        if (funct6 == F6_TRV4 && funct3 == F3_DOT_IEEE) begin
          known = vm && (cfg_sew == BV_SEW_32)
              && (cfg_vl[BV_DISP_DOT_TERMS_LOG2-1:0] == {BV_DISP_DOT_TERMS_LOG2{1'b0}})
              && (dec_vstart[BV_DISP_DOT_TERMS_LOG2-1:0] == {BV_DISP_DOT_TERMS_LOG2{1'b0}});
          dec_op = BV_DOT_TRV4;
          dec_vs1_kind = BV_RANGE_REG;
        end else if (funct6 == F6_DOT4 && funct3 == F3_DOT_IEEE) begin
          known = vm && (cfg_sew == BV_SEW_32 || cfg_sew == BV_SEW_16);
          fp_fail = !fp_ok({1'b0, cfg_sew});
          dec_op = BV_DOT_DOT4;
          dot4 = 1'b1;
        end else if (funct6 == F6_DOT4 && funct3 == F3_DOT_BF16) begin
          known = vm && (cfg_sew == BV_SEW_16);
          fp_fail = (BV_HAS_FP16 == 0);
          dec_op = BV_DOT_DOT4_BF16;
          dot4 = 1'b1;
        end
        if (dot4) begin
          vd_ew = BV_DISP_U_32;
          src_adj = DOT_ADJ;
          dec_ovl_none2 = 1'b1;
        end
      end

      default: known = 1'b0;
    endcase

    // Unit availability
    if (dec_cfg) unit_ok = 1'b1;
    else
      case (dec_unit)
        BV_UNIT_IALU: unit_ok = (BV_DISP_HAS_IALU != 0);
        BV_UNIT_IMUL: unit_ok = (BV_DISP_HAS_IMUL != 0);
        BV_UNIT_FMA:  unit_ok = (BV_DISP_HAS_FMA != 0);
        BV_UNIT_FDIV: unit_ok = (BV_DISP_HAS_FDIV != 0);
        BV_UNIT_DOT:  unit_ok = (BV_DISP_HAS_DOT != 0) && (BV_HAS_DOT != 0);
        BV_UNIT_PERM: begin
          unit_ok = (BV_DISP_HAS_PERM != 0);
          if (dec_op <= BV_PERM_FSLIDE1DOWN && BV_DISP_HAS_PERM_SLIDE == 0) unit_ok = 1'b0;
          if (dec_op >= BV_PERM_RGATHER && dec_op <= BV_PERM_RGATHEREI16
              && BV_DISP_HAS_PERM_GATHER == 0)
            unit_ok = 1'b0;
          if (dec_op == BV_PERM_COMPRESS && BV_DISP_HAS_PERM_COMPRESS == 0) unit_ok = 1'b0;
          if (dec_op >= BV_PERM_FREDUSUM && dec_op <= BV_PERM_FWREDOSUM
              && BV_DISP_HAS_PERM_FRED == 0)
            unit_ok = 1'b0;
        end
        default: begin
          unit_ok = (BV_DISP_HAS_LSU != 0);
          if (field_mop == BV_MOP_STRIDE && BV_DISP_HAS_LSU_STRIDE == 0) unit_ok = 1'b0;
          if (mem_index && BV_DISP_HAS_LSU_INDEX == 0) unit_ok = 1'b0;
          if (!mem_whole && field_nf != 3'd0 && BV_DISP_HAS_LSU_SEGMENT == 0) unit_ok = 1'b0;
          if (mem_ff && BV_DISP_HAS_LSU_FF == 0) unit_ok = 1'b0;
        end
      endcase

    // Issue or answer at once
    // A scalar move runs on element 0 but only while vstart < vl
    chk_vl = scalar_move ? cfg_vl : dec_uvl;
    chk_vstart = scalar_move ? dec_vstart : dec_uvstart;
    dec_noop = !dec_cfg && !always_issue && ({1'b0, chk_vstart} >= chk_vl);
    dec_noop_result = {BV_XLEN{noop_first}};

    // Verdict without register groups
    dec_bad = !known || !unit_ok || (need_vtype && cfg_vill) || fp_fail || wide_fail
        || (uses_rm && dec_req_frm > BV_RM_RMM) || (need_vstart0 && dec_vstart != {BV_VSTART_W{1'b0}});

    // Operand descriptors
    dec_vd_u = vd_ew;
    dec_vs1_u = vs1_ew + {1'b0, src_adj};
    dec_vs2_u = vs2_ew + {1'b0, src_adj};
    dec_vd_emul = emul_log2(vd_ew, cfg_sew, cfg_lmul, {BV_SEW_W{1'b0}});
    dec_vs1_emul = emul_log2(vs1_ew, cfg_sew, cfg_lmul, src_adj);
    dec_vs2_emul = emul_log2(vs2_ew, cfg_sew, cfg_lmul, src_adj);
    if (dec_vd_kind == BV_RANGE_WHOLE) dec_vd_emul = $signed({2'b00, whole_log});
    if (dec_vs2_kind == BV_RANGE_WHOLE) dec_vs2_emul = $signed({2'b00, whole_log});
    if (dec_vd_kind >= BV_RANGE_MASK) dec_vd_emul = EMUL_ONE;
    if (dec_vs1_kind >= BV_RANGE_MASK) dec_vs1_emul = EMUL_ONE;
    if (dec_vs2_kind >= BV_RANGE_MASK) dec_vs2_emul = EMUL_ONE;
    if (vd_ew > BV_DISP_U_64 || vs1_ew > BV_DISP_U_64 || vs2_ew > BV_DISP_U_64) wide_fail = 1'b1;
    if (wide_fail) dec_bad = 1'b1;
    dec_vd_ewb  = (dec_vd_kind == BV_RANGE_MASK) ? BV_DISP_EWB_MASK : vd_ew + EWB_BYTE;
    dec_vs1_ewb = (dec_vs1_kind == BV_RANGE_MASK) ? BV_DISP_EWB_MASK : vs1_ew + EWB_BYTE;
    dec_vs2_ewb = (dec_vs2_kind == BV_RANGE_MASK) ? BV_DISP_EWB_MASK : vs2_ew + EWB_BYTE;
  end

endmodule
