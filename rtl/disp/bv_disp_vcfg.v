// vtype and vl registers with the vsetvl family rules
//
// The register holds vtype and vl and computes the result of the vsetvl-family
// instruction in decode, so the next instruction decodes with the new values.
// An unsupported vtype sets vill and vl to 0, and vl is min(AVL, VLMAX); with rs1 = x0
// the AVL is VLMAX (rd != x0) or the current vl (rd = x0).
module bv_disp_vcfg (
    clk,
    rst_n,
    dec_insn,
    dec_rd,
    dec_rs1,
    dec_rs2,
    cfg_set,
    cfg_trim,
    cfg_trim_vl,
    cfg_vill,
    cfg_sew,
    cfg_lmul,
    cfg_vl,
    cfg_vl_m1,
    cfg_vtype,
    cfg_new_vl,
    cfg_new_vtype
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BV_INSN_W-1:BV_INSN_VS1_LSB] dec_insn;
  input wire [BV_XREG_IDX_W-1:0] dec_rd;
  input wire [BV_XLEN-1:0] dec_rs1;
  input wire [BV_XLEN-1:0] dec_rs2;
  input wire cfg_set;
  input wire cfg_trim;
  input wire [BV_VSTART_W-1:0] cfg_trim_vl;
  output wire cfg_vill;
  output wire [BV_SEW_W-1:0] cfg_sew;
  output wire [BV_LMUL_W-1:0] cfg_lmul;
  output wire [BV_VL_W-1:0] cfg_vl;
  output wire [BV_VL_W-1:0] cfg_vl_m1;
  output wire [BV_XLEN-1:0] cfg_vtype;
  output wire [BV_VL_W-1:0] cfg_new_vl;
  output wire [BV_XLEN-1:0] cfg_new_vtype;

  localparam [BV_VL_W-1:0] VL_ONE = 1;
  localparam [BV_XLEN-1:0] VTYPE_ILL = {1'b1, {(BV_XLEN - 1) {1'b0}}};

  reg vcfg_vill_q;
  reg [BV_VTYPE_FIELD_W-1:0] vcfg_vtype_q;
  reg [BV_VL_W-1:0] vcfg_vl_q;
  reg [BV_VL_W-1:0] vcfg_vl_m1_q;

  // New vtype by form
  wire form_imm = dec_insn[BV_INSN_VSETVL_BIT] && dec_insn[BV_INSN_VSETIVLI_BIT];
  wire form_reg = dec_insn[BV_INSN_VSETVL_BIT];
  reg [BV_XLEN-1:0] new_raw;
  always @* begin
    if (!form_reg)
      new_raw = {
        {(BV_XLEN - BV_INSN_ZIMM11_W) {1'b0}}, dec_insn[BV_INSN_ZIMM_LSB+:BV_INSN_ZIMM11_W]
      };
    else if (form_imm)
      new_raw = {
        {(BV_XLEN - BV_INSN_ZIMM10_W) {1'b0}}, dec_insn[BV_INSN_ZIMM_LSB+:BV_INSN_ZIMM10_W]
      };
    else new_raw = dec_rs2;
  end

  // Legality of the new vtype
  wire [BV_VTYPE_VSEW_W-1:0] new_vsew = new_raw[BV_VTYPE_VSEW_LSB+:BV_VTYPE_VSEW_W];
  wire [BV_LMUL_W-1:0] new_vlmul = new_raw[BV_VTYPE_VLMUL_LSB+:BV_LMUL_W];
  // A fractional LMUL needs SEW <= LMUL x ELEN; vlmul 100 is reserved
  localparam integer SIGNED_W = BV_VTYPE_VSEW_W + 2;
  localparam signed [SIGNED_W-1:0] SEW_ELEN = {{(SIGNED_W - BV_SEW_W) {1'b0}}, BV_SEW_64};
  localparam [BV_LMUL_W-1:0] VLMUL_RESERVED = {1'b1, {(BV_LMUL_W - 1) {1'b0}}};
  localparam [BV_VTYPE_VSEW_W-1:0] VSEW_MAX = {{(BV_VTYPE_VSEW_W - BV_SEW_W) {1'b0}}, BV_SEW_64};
  wire signed [SIGNED_W-1:0] new_vsew_s = $signed(
      {{(SIGNED_W - BV_VTYPE_VSEW_W) {1'b0}}, new_vsew}
  );
  wire signed [SIGNED_W-1:0] new_lmul_s = $signed(
      {{(SIGNED_W - BV_LMUL_W) {new_vlmul[BV_LMUL_W-1]}}, new_vlmul}
  );
  wire new_frac_bad = (new_lmul_s < 0) && (new_vsew_s > SEW_ELEN + new_lmul_s);
  wire new_vill = (new_raw[BV_XLEN-1:BV_VTYPE_FIELD_W] != 0) || (new_vsew > VSEW_MAX)
      || (new_vlmul == VLMUL_RESERVED) || new_frac_bad;

  // VLMAX as a power of two, log2 = log2(VLEN/8) - vsew + lmul
  localparam integer VLMAX_LOG_W = 4;
  wire [VLMAX_LOG_W-1:0] vlmax_log = BV_VLENB_LOG2[VLMAX_LOG_W-1:0]
      - {{(VLMAX_LOG_W - BV_SEW_W) {1'b0}}, new_vsew[BV_SEW_W-1:0]}
      + {{(VLMAX_LOG_W - BV_LMUL_W) {new_vlmul[BV_LMUL_W-1]}}, new_vlmul};
  wire [BV_VL_W-1:0] new_vlmax = VL_ONE << vlmax_log;

  // AVL
  wire [BV_XREG_IDX_W-1:0] field_rs1 = dec_insn[BV_INSN_VS1_LSB+:BV_XREG_IDX_W];
  reg [BV_XLEN-1:0] new_avl;
  always @* begin
    if (form_imm) new_avl = {{(BV_XLEN - BV_XREG_IDX_W) {1'b0}}, field_rs1};
    else if (field_rs1 != 0) new_avl = dec_rs1;
    else if (dec_rd != 0) new_avl = {BV_XLEN{1'b1}};
    else new_avl = {{(BV_XLEN - BV_VL_W) {1'b0}}, vcfg_vl_q};
  end

  // vl = min(AVL, VLMAX); AVL >= 2^k when any bit at k or above is set
  wire [BV_XLEN-1:0] avl_high_mask = ~(({{(BV_XLEN - 1) {1'b0}}, 1'b1} << vlmax_log) - 1'b1);
  wire avl_big = |(new_avl & avl_high_mask);
  assign cfg_new_vl = new_vill ? {BV_VL_W{1'b0}} : (avl_big ? new_vlmax : new_avl[BV_VL_W-1:0]);
  assign cfg_new_vtype = new_vill ? VTYPE_ILL : {
      {(BV_XLEN - BV_VTYPE_FIELD_W) {1'b0}}, new_raw[BV_VTYPE_FIELD_W-1:0]
  };

  // State
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vcfg_vill_q  <= 1'b1;
      vcfg_vtype_q <= {BV_VTYPE_FIELD_W{1'b0}};
      vcfg_vl_q    <= {BV_VL_W{1'b0}};
      vcfg_vl_m1_q <= {BV_VL_W{1'b1}};
    end else if (cfg_set) begin
      vcfg_vill_q  <= new_vill;
      vcfg_vtype_q <= new_vill ? {BV_VTYPE_FIELD_W{1'b0}} : new_raw[BV_VTYPE_FIELD_W-1:0];
      vcfg_vl_q    <= cfg_new_vl;
      vcfg_vl_m1_q <= cfg_new_vl - VL_ONE;
    end else if (cfg_trim) begin
      vcfg_vl_q    <= {1'b0, cfg_trim_vl};
      vcfg_vl_m1_q <= {1'b0, cfg_trim_vl} - VL_ONE;
    end
  end

  assign cfg_vill = vcfg_vill_q;
  assign cfg_sew = vcfg_vtype_q[BV_VTYPE_VSEW_LSB+:BV_SEW_W];
  assign cfg_lmul = vcfg_vtype_q[BV_VTYPE_VLMUL_LSB+:BV_LMUL_W];
  assign cfg_vl = vcfg_vl_q;
  assign cfg_vl_m1 = vcfg_vl_m1_q;
  assign cfg_vtype = {vcfg_vill_q, {(BV_XLEN - 1 - BV_VTYPE_FIELD_W) {1'b0}}, vcfg_vtype_q};

endmodule
