// Dispatch: request queue, decode, vtype and vl, issue and in-order responses
//
// Requests wait in a 16-entry queue, move one a cycle into the decode register (stage 1)
// and, decoded into one micro-op with its slice sets, into the issue register (stage 2).
// Stage 2 issues the micro-op, to bv_seq and for memory also to the probe, and pushes the
// instruction's response; a memory or scalar-result instruction holds stage 2, and with
// it every younger decode, until its answer arrives. A trap flushes every younger request.
module bv_disp (
    clk,
    rst_n,
    disp_req_valid,
    disp_req_ready,
    disp_req_insn,
    disp_req_rs1,
    disp_req_rs2,
    disp_req_frm,
    disp_req_vxrm,
    disp_req_vstart,
    disp_rsp_valid,
    disp_rsp_ready,
    disp_rsp_status,
    disp_rsp_cause,
    disp_rsp_tval,
    disp_rsp_vstart,
    disp_rsp_result,
    disp_rsp_vl_valid,
    disp_rsp_vl,
    disp_rsp_vtype,
    disp_trap_ack,
    disp_iss_valid,
    seq_iss_ready,
    disp_iss_uop,
    seq_iss_tag,
    disp_prb_valid,
    lsu_prb_ready,
    disp_prb_uop,
    disp_prb_tag,
    lsu_ans_valid,
    lsu_ans_fault,
    lsu_ans_cause,
    lsu_ans_tval,
    lsu_ans_vstart,
    lsu_ans_trim,
    xres_valid,
    xres_data,
    disp_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  `include "bv_disp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire disp_req_valid;
  output wire disp_req_ready;
  input wire [BV_INSN_W-1:0] disp_req_insn;
  input wire [BV_XLEN-1:0] disp_req_rs1;
  input wire [BV_XLEN-1:0] disp_req_rs2;
  input wire [BV_RM_W-1:0] disp_req_frm;
  input wire [BV_VXRM_W-1:0] disp_req_vxrm;
  input wire [BV_VSTART_W-1:0] disp_req_vstart;
  output wire disp_rsp_valid;
  input wire disp_rsp_ready;
  output wire [BV_RSP_STATUS_W-1:0] disp_rsp_status;
  output wire [BV_CAUSE_W-1:0] disp_rsp_cause;
  output wire [BV_XLEN-1:0] disp_rsp_tval;
  output wire [BV_VSTART_W-1:0] disp_rsp_vstart;
  output wire [BV_XLEN-1:0] disp_rsp_result;
  output wire disp_rsp_vl_valid;
  output wire [BV_VL_W-1:0] disp_rsp_vl;
  output wire [BV_XLEN-1:0] disp_rsp_vtype;
  input wire disp_trap_ack;
  output wire disp_iss_valid;
  input wire seq_iss_ready;
  output wire [BV_UOP_W-1:0] disp_iss_uop;
  input wire [BV_TAG_W-1:0] seq_iss_tag;
  output wire disp_prb_valid;
  input wire lsu_prb_ready;
  output wire [BV_UOP_W-1:0] disp_prb_uop;
  output wire [BV_TAG_W-1:0] disp_prb_tag;
  input wire lsu_ans_valid;
  input wire lsu_ans_fault;
  input wire [BV_CAUSE_W-1:0] lsu_ans_cause;
  input wire [BV_XLEN-1:0] lsu_ans_tval;
  input wire [BV_VSTART_W-1:0] lsu_ans_vstart;
  input wire lsu_ans_trim;
  input wire xres_valid;
  input wire [BV_XLEN-1:0] xres_data;
  output wire disp_idle;

  localparam integer REQ_W = BV_INSN_W + 2 * BV_XLEN + BV_RM_W + BV_VXRM_W + BV_VSTART_W;
  localparam integer QUEUE_PTR_W = $clog2(BV_DISP_QUEUE_DEPTH);

  // Request queue
  wire             queue_empty;
  wire             queue_full;
  wire [REQ_W-1:0] queue_head;
  wire             trap_block;
  wire             disp_flush;
  wire             s1_load;
  reg              disp_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) disp_live_q <= 1'b0;
    else disp_live_q <= 1'b1;
  end

  assign disp_req_ready = disp_live_q && !queue_full && !trap_block;

  bv_disp_queue #(
      .DEPTH(BV_DISP_QUEUE_DEPTH),
      .PTR_W(QUEUE_PTR_W),
      .WIDTH(REQ_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .queue_flush(disp_flush),
      .queue_push(disp_req_valid && disp_req_ready),
      .queue_push_data({
        disp_req_insn, disp_req_rs1, disp_req_rs2, disp_req_frm, disp_req_vxrm, disp_req_vstart
      }),
      .queue_pop(s1_load),
      .queue_head_data(queue_head),
      .queue_empty(queue_empty),
      .queue_full(queue_full)
  );

  // Stage 1 register
  reg                    disp_valid_s1;
  reg  [      REQ_W-1:0] disp_req_s1;

  wire [  BV_INSN_W-1:0] insn_s1 = disp_req_s1[REQ_W-1-:BV_INSN_W];
  wire [    BV_XLEN-1:0] rs1_s1 = disp_req_s1[REQ_W-BV_INSN_W-1-:BV_XLEN];
  wire [    BV_XLEN-1:0] rs2_s1 = disp_req_s1[REQ_W-BV_INSN_W-BV_XLEN-1-:BV_XLEN];
  wire [    BV_RM_W-1:0] frm_s1 = disp_req_s1[BV_VSTART_W+BV_VXRM_W+:BV_RM_W];
  wire [  BV_VXRM_W-1:0] vxrm_s1 = disp_req_s1[BV_VSTART_W+:BV_VXRM_W];
  wire [BV_VSTART_W-1:0] vstart_s1 = disp_req_s1[BV_VSTART_W-1:0];

  // vtype and vl
  wire                   cfg_set;
  wire                   cfg_trim;
  wire                   cfg_vill;
  wire [   BV_SEW_W-1:0] cfg_sew;
  wire [  BV_LMUL_W-1:0] cfg_lmul;
  wire [    BV_VL_W-1:0] cfg_vl;
  wire [    BV_VL_W-1:0] cfg_vl_m1;
  wire [    BV_XLEN-1:0] cfg_vtype;
  wire [    BV_VL_W-1:0] cfg_new_vl;
  wire [    BV_XLEN-1:0] cfg_new_vtype;

  bv_disp_vcfg u_vcfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .dec_insn     (insn_s1[BV_INSN_W-1:BV_INSN_VS1_LSB]),
      .dec_rd       (insn_s1[BV_INSN_VD_LSB+:BV_XREG_IDX_W]),
      .dec_rs1      (rs1_s1),
      .dec_rs2      (rs2_s1),
      .cfg_set      (cfg_set),
      .cfg_trim     (cfg_trim),
      .cfg_trim_vl  (lsu_ans_vstart),
      .cfg_vill     (cfg_vill),
      .cfg_sew      (cfg_sew),
      .cfg_lmul     (cfg_lmul),
      .cfg_vl       (cfg_vl),
      .cfg_vl_m1    (cfg_vl_m1),
      .cfg_vtype    (cfg_vtype),
      .cfg_new_vl   (cfg_new_vl),
      .cfg_new_vtype(cfg_new_vtype)
  );

  // Decode
  wire                               dec_cfg;
  wire                               dec_mem;
  wire                               dec_xd;
  wire                               dec_bad;
  wire                               dec_noop;
  wire        [         BV_XLEN-1:0] dec_noop_result;
  wire        [       BV_UNIT_W-1:0] dec_unit;
  wire        [     BV_UOP_OP_W-1:0] dec_op;
  wire        [        BV_SEW_W-1:0] dec_sew;
  wire                               dec_vd_wide;
  wire                               dec_vs2_wide;
  wire                               dec_vs1_en;
  wire                               dec_vs2_en;
  wire                               dec_vd_rd;
  wire                               dec_vd_wr;
  wire                               dec_masked;
  wire                               dec_scalar_en;
  wire        [         BV_XLEN-1:0] dec_scalar;
  wire        [         BV_RM_W-1:0] dec_frm;
  wire        [    BV_UOP_MOP_W-1:0] dec_mop;
  wire        [   BV_UOP_UMOP_W-1:0] dec_umop;
  wire        [     BV_UOP_NF_W-1:0] dec_nf;
  wire        [        BV_SEW_W-1:0] dec_eew;
  wire        [         BV_VL_W-1:0] dec_uvl;
  wire        [     BV_VSTART_W-1:0] dec_uvstart;
  wire        [      BV_RANGE_W-1:0] dec_vd_kind;
  wire        [      BV_RANGE_W-1:0] dec_vs1_kind;
  wire        [      BV_RANGE_W-1:0] dec_vs2_kind;
  wire        [     BV_DESC_U_W-1:0] dec_vd_u;
  wire        [     BV_DESC_U_W-1:0] dec_vs1_u;
  wire        [     BV_DESC_U_W-1:0] dec_vs2_u;
  wire signed [  BV_DESC_EMUL_W-1:0] dec_vd_emul;
  wire signed [  BV_DESC_EMUL_W-1:0] dec_vs1_emul;
  wire signed [  BV_DESC_EMUL_W-1:0] dec_vs2_emul;
  wire        [   BV_DESC_EWB_W-1:0] dec_vd_ewb;
  wire        [   BV_DESC_EWB_W-1:0] dec_vs1_ewb;
  wire        [   BV_DESC_EWB_W-1:0] dec_vs2_ewb;
  wire        [BV_DESC_FIELDS_W-1:0] dec_vd_fields;
  wire                               dec_ovl_none1;
  wire                               dec_ovl_none2;
  wire                               dec_v0_check;
  wire                               dec_cfg_ok;

  bv_disp_decode u_decode (
      .dec_insn       (insn_s1),
      .dec_rs1        (rs1_s1),
      .dec_req_frm    (frm_s1),
      .dec_vstart     (vstart_s1),
      .cfg_vill       (cfg_vill),
      .cfg_sew        (cfg_sew),
      .cfg_lmul       (cfg_lmul),
      .cfg_vl         (cfg_vl),
      .dec_cfg        (dec_cfg),
      .dec_cfg_ok     (dec_cfg_ok),
      .dec_mem        (dec_mem),
      .dec_xd         (dec_xd),
      .dec_bad        (dec_bad),
      .dec_noop       (dec_noop),
      .dec_noop_result(dec_noop_result),
      .dec_unit       (dec_unit),
      .dec_op         (dec_op),
      .dec_sew        (dec_sew),
      .dec_vd_wide    (dec_vd_wide),
      .dec_vs2_wide   (dec_vs2_wide),
      .dec_vs1_en     (dec_vs1_en),
      .dec_vs2_en     (dec_vs2_en),
      .dec_vd_rd      (dec_vd_rd),
      .dec_vd_wr      (dec_vd_wr),
      .dec_masked     (dec_masked),
      .dec_scalar_en  (dec_scalar_en),
      .dec_scalar     (dec_scalar),
      .dec_frm        (dec_frm),
      .dec_mop        (dec_mop),
      .dec_umop       (dec_umop),
      .dec_nf         (dec_nf),
      .dec_eew        (dec_eew),
      .dec_uvl        (dec_uvl),
      .dec_uvstart    (dec_uvstart),
      .dec_vd_kind    (dec_vd_kind),
      .dec_vs1_kind   (dec_vs1_kind),
      .dec_vs2_kind   (dec_vs2_kind),
      .dec_vd_u       (dec_vd_u),
      .dec_vs1_u      (dec_vs1_u),
      .dec_vs2_u      (dec_vs2_u),
      .dec_vd_emul    (dec_vd_emul),
      .dec_vs1_emul   (dec_vs1_emul),
      .dec_vs2_emul   (dec_vs2_emul),
      .dec_vd_ewb     (dec_vd_ewb),
      .dec_vs1_ewb    (dec_vs1_ewb),
      .dec_vs2_ewb    (dec_vs2_ewb),
      .dec_vd_fields  (dec_vd_fields),
      .dec_ovl_none1  (dec_ovl_none1),
      .dec_ovl_none2  (dec_ovl_none2),
      .dec_v0_check   (dec_v0_check)
  );

  // Register groups and slice sets
  wire                     grp_bad;
  wire [BV_NUM_SLICES-1:0] grp_rdset;
  wire [BV_NUM_SLICES-1:0] grp_wrset;

  bv_disp_group u_group (
      .grp_vd       (insn_s1[BV_INSN_VD_LSB+:BV_VREG_IDX_W]),
      .grp_vs1      (insn_s1[BV_INSN_VS1_LSB+:BV_VREG_IDX_W]),
      .grp_vs2      (insn_s1[BV_INSN_VS2_LSB+:BV_VREG_IDX_W]),
      .grp_vstart   (vstart_s1),
      .cfg_vl_m1    (cfg_vl_m1),
      .dec_vs1_en   (dec_vs1_en),
      .dec_vs2_en   (dec_vs2_en),
      .dec_vd_rd    (dec_vd_rd),
      .dec_vd_wr    (dec_vd_wr),
      .dec_masked   (dec_masked),
      .dec_vd_kind  (dec_vd_kind),
      .dec_vs1_kind (dec_vs1_kind),
      .dec_vs2_kind (dec_vs2_kind),
      .dec_vd_u     (dec_vd_u),
      .dec_vs1_u    (dec_vs1_u),
      .dec_vs2_u    (dec_vs2_u),
      .dec_vd_emul  (dec_vd_emul),
      .dec_vs1_emul (dec_vs1_emul),
      .dec_vs2_emul (dec_vs2_emul),
      .dec_vd_ewb   (dec_vd_ewb),
      .dec_vs1_ewb  (dec_vs1_ewb),
      .dec_vs2_ewb  (dec_vs2_ewb),
      .dec_vd_fields(dec_vd_fields),
      .dec_ovl_none1(dec_ovl_none1),
      .dec_ovl_none2(dec_ovl_none2),
      .dec_v0_check (dec_v0_check),
      .grp_bad      (grp_bad),
      .grp_rdset    (grp_rdset),
      .grp_wrset    (grp_wrset)
  );

  // Micro-op
  reg [BV_UOP_W-1:0] uop_s1;
  always @* begin
    uop_s1 = {BV_UOP_W{1'b0}};
    uop_s1[BV_UOP_UNIT_LSB+:BV_UNIT_W] = dec_unit;
    uop_s1[BV_UOP_OP_LSB+:BV_UOP_OP_W] = dec_op;
    uop_s1[BV_UOP_SEW_LSB+:BV_SEW_W] = dec_sew;
    uop_s1[BV_UOP_LMUL_LSB+:BV_LMUL_W] = cfg_lmul;
    uop_s1[BV_UOP_VD_LSB+:BV_VREG_IDX_W] = insn_s1[BV_INSN_VD_LSB+:BV_VREG_IDX_W];
    uop_s1[BV_UOP_VS1_LSB+:BV_VREG_IDX_W] = insn_s1[BV_INSN_VS1_LSB+:BV_VREG_IDX_W];
    uop_s1[BV_UOP_VS2_LSB+:BV_VREG_IDX_W] = insn_s1[BV_INSN_VS2_LSB+:BV_VREG_IDX_W];
    uop_s1[BV_UOP_VM_BIT] = insn_s1[BV_INSN_VM_BIT];
    uop_s1[BV_UOP_VD_WIDE_BIT] = dec_vd_wide;
    uop_s1[BV_UOP_VS2_WIDE_BIT] = dec_vs2_wide;
    uop_s1[BV_UOP_VS1_EN_BIT] = dec_vs1_en;
    uop_s1[BV_UOP_VS2_EN_BIT] = dec_vs2_en;
    uop_s1[BV_UOP_VD_RD_BIT] = dec_vd_rd;
    uop_s1[BV_UOP_VD_WR_BIT] = dec_vd_wr;
    uop_s1[BV_UOP_SCALAR_EN_BIT] = dec_scalar_en;
    uop_s1[BV_UOP_XD_BIT] = dec_xd;
    uop_s1[BV_UOP_VL_LSB+:BV_VL_W] = dec_uvl;
    uop_s1[BV_UOP_VSTART_LSB+:BV_VSTART_W] = dec_uvstart;
    uop_s1[BV_UOP_FRM_LSB+:BV_RM_W] = dec_frm;
    uop_s1[BV_UOP_VXRM_LSB+:BV_VXRM_W] = vxrm_s1;
    uop_s1[BV_UOP_MOP_LSB+:BV_UOP_MOP_W] = dec_mop;
    uop_s1[BV_UOP_UMOP_LSB+:BV_UOP_UMOP_W] = dec_umop;
    uop_s1[BV_UOP_NF_LSB+:BV_UOP_NF_W] = dec_nf;
    uop_s1[BV_UOP_EEW_LSB+:BV_SEW_W] = dec_eew;
    uop_s1[BV_UOP_SCALAR_LSB+:BV_XLEN] = dec_scalar;
    uop_s1[BV_UOP_SCALAR2_LSB+:BV_XLEN] = rs2_s1;
    uop_s1[BV_UOP_RDSET_LSB+:BV_NUM_SLICES] = grp_rdset;
    uop_s1[BV_UOP_WRSET_LSB+:BV_NUM_SLICES] = grp_wrset;
  end

  wire                 illegal_s1 = dec_bad || grp_bad;

  // Stage 2 register
  reg                  disp_valid_s2;
  reg                  disp_send_s2;
  reg                  disp_mem_s2;
  reg                  disp_xd_s2;
  reg                  disp_wait_s2;
  reg                  disp_illegal_s2;
  reg  [BV_INSN_W-1:0] disp_insn_s2;
  reg  [  BV_XLEN-1:0] disp_result_s2;
  reg                  disp_vl_valid_s2;
  reg  [  BV_VL_W-1:0] disp_vl_s2;
  reg  [  BV_XLEN-1:0] disp_vtype_s2;
  reg  [ BV_UOP_W-1:0] disp_uop_s2;

  // Issue handshake; both channels of a memory micro-op move in the same cycle
  wire                 rsp_space;
  wire                 rsp_empty;
  wire                 s2_send = disp_valid_s2 && disp_send_s2 && !disp_wait_s2 && rsp_space;

  assign disp_iss_valid = s2_send && (!disp_mem_s2 || lsu_prb_ready);
  assign disp_prb_valid = s2_send && disp_mem_s2 && seq_iss_ready;
  assign disp_iss_uop   = disp_uop_s2;
  assign disp_prb_uop   = disp_uop_s2;
  assign disp_prb_tag   = seq_iss_tag;

  wire s2_fire = disp_iss_valid && seq_iss_ready;
  wire ans_take = lsu_ans_valid && disp_valid_s2 && disp_wait_s2 && disp_mem_s2;
  wire xres_take = xres_valid && disp_valid_s2 && disp_wait_s2 && disp_xd_s2;

  // Response push
  wire s2_answer_only = disp_valid_s2 && !disp_send_s2 && rsp_space;
  wire s2_plain_issue = s2_fire && !disp_mem_s2 && !disp_xd_s2;
  wire rsp_push = s2_answer_only || s2_plain_issue || ans_take || xres_take;
  wire ans_fault = ans_take && lsu_ans_fault;
  wire ans_trim = ans_take && lsu_ans_trim && !lsu_ans_fault;

  reg [BV_RSP_STATUS_W-1:0] push_status;
  reg [BV_CAUSE_W-1:0] push_cause;
  reg [BV_XLEN-1:0] push_tval;
  always @* begin
    push_status = BV_RSP_ACCEPT;
    push_cause  = {BV_CAUSE_W{1'b0}};
    push_tval   = {BV_XLEN{1'b0}};
    if (ans_fault) begin
      push_status = BV_RSP_FAULT;
      push_cause  = lsu_ans_cause;
      push_tval   = lsu_ans_tval;
    end else if (disp_illegal_s2) begin
      push_status = BV_RSP_ILLEGAL;
      push_cause  = BV_CAUSE_ILLEGAL_INSN;
      push_tval   = {{(BV_XLEN - BV_INSN_W) {1'b0}}, disp_insn_s2};
    end
  end

  // vl and vtype only with the vl flag, zero otherwise
  wire [BV_VL_W-1:0] push_vl = ans_trim ? {1'b0, lsu_ans_vstart} :
      (disp_vl_valid_s2 ? disp_vl_s2 : {BV_VL_W{1'b0}});
  wire [BV_XLEN-1:0] push_vtype = ans_trim ? cfg_vtype :
      (disp_vl_valid_s2 ? disp_vtype_s2 : {BV_XLEN{1'b0}});

  // Trap decision and stage 1 advance; a trimmed vl is taken before the next decode.
  // An illegal instruction traps when its response leaves stage 2, not in decode, to
  // keep the legality verdict off the queue and flush logic. The instruction behind
  // it waits in stage 1 and is flushed with the queue.
  wire s2_free = !disp_valid_s2 || (rsp_push && !ans_fault && !ans_trim && !disp_illegal_s2);
  wire s1_adv = disp_valid_s1 && s2_free;
  wire trap_illegal = disp_valid_s2 && disp_illegal_s2 && rsp_space;

  assign disp_flush = trap_illegal || ans_fault;
  assign s1_load = !queue_empty && (!disp_valid_s1 || s1_adv) && !disp_flush;
  // A configuration instruction is illegal only by its own encoding, so vtype and vl
  // are written without waiting for the full verdict
  assign cfg_set = s1_adv && dec_cfg_ok;
  assign cfg_trim = ans_trim;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) disp_valid_s1 <= 1'b0;
    else if (disp_flush) disp_valid_s1 <= 1'b0;
    else if (s1_load) disp_valid_s1 <= 1'b1;
    else if (s1_adv) disp_valid_s1 <= 1'b0;
  end

  always @(posedge clk) begin
    if (s1_load) disp_req_s1 <= queue_head;
  end

  // Stage 2 control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_valid_s2 <= 1'b0;
      disp_send_s2 <= 1'b0;
      disp_mem_s2 <= 1'b0;
      disp_xd_s2 <= 1'b0;
      disp_wait_s2 <= 1'b0;
      disp_illegal_s2 <= 1'b0;
    end else if (s1_adv) begin
      disp_valid_s2 <= 1'b1;
      disp_send_s2 <= !illegal_s1 && !dec_cfg && !dec_noop;
      disp_mem_s2 <= dec_mem;
      disp_xd_s2 <= dec_xd;
      disp_wait_s2 <= 1'b0;
      disp_illegal_s2 <= illegal_s1;
    end else if (rsp_push) begin
      disp_valid_s2 <= 1'b0;
      disp_wait_s2  <= 1'b0;
    end else if (s2_fire && (disp_mem_s2 || disp_xd_s2)) begin
      disp_wait_s2 <= 1'b1;
    end
  end

  // Stage 2 payload
  always @(posedge clk) begin
    if (s1_adv) begin
      disp_insn_s2 <= insn_s1;
      // An illegal instruction returns no result
      disp_result_s2 <= illegal_s1 ? {BV_XLEN{1'b0}} :
          (dec_cfg ? {{(BV_XLEN - BV_VL_W) {1'b0}}, cfg_new_vl} :
          (dec_noop ? dec_noop_result : {BV_XLEN{1'b0}}));
      disp_vl_valid_s2 <= dec_cfg && !illegal_s1;
      disp_vl_s2 <= cfg_new_vl;
      disp_vtype_s2 <= cfg_new_vtype;
      disp_uop_s2 <= uop_s1;
    end
  end

  // Responses and trap window
  bv_disp_resp u_resp (
      .clk              (clk),
      .rst_n            (rst_n),
      .rsp_push         (rsp_push),
      .rsp_push_status  (push_status),
      .rsp_push_cause   (push_cause),
      .rsp_push_tval    (push_tval),
      .rsp_push_vstart  (ans_fault ? lsu_ans_vstart : {BV_VSTART_W{1'b0}}),
      .rsp_push_result  (xres_take ? xres_data : disp_result_s2),
      .rsp_push_vl_valid(disp_vl_valid_s2 || ans_trim),
      .rsp_push_vl      (push_vl),
      .rsp_push_vtype   (push_vtype),
      .rsp_space        (rsp_space),
      .rsp_empty        (rsp_empty),
      .rsp_trap_set     (disp_flush),
      .rsp_upstream_busy(disp_valid_s2),
      .rsp_trap_block   (trap_block),
      .disp_rsp_valid   (disp_rsp_valid),
      .disp_rsp_ready   (disp_rsp_ready),
      .disp_rsp_status  (disp_rsp_status),
      .disp_rsp_cause   (disp_rsp_cause),
      .disp_rsp_tval    (disp_rsp_tval),
      .disp_rsp_vstart  (disp_rsp_vstart),
      .disp_rsp_result  (disp_rsp_result),
      .disp_rsp_vl_valid(disp_rsp_vl_valid),
      .disp_rsp_vl      (disp_rsp_vl),
      .disp_rsp_vtype   (disp_rsp_vtype),
      .disp_trap_ack    (disp_trap_ack)
  );

  assign disp_idle = queue_empty && !disp_valid_s1 && !disp_valid_s2 && rsp_empty;

endmodule
