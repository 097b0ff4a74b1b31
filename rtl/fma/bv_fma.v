// Floating-point unit: four lanes of multi-format FMA slots behind a micro-op queue
//
// Micro-ops wait in a two-entry queue while three requesters fetch vs1, vs2 and
// vd slices into their own queues under the sequencer's read permissions. The
// issue stage takes one step a cycle (the elements of one destination slice, or
// of one wide source slice when narrowing), routes half slices for widening,
// applies v0, vstart and vl, and starts the five-stage lanes. Results pass a
// narrowing pack or compare-mask merge into an elastic write buffer that holds
// every result until the register file grants it, so the lanes never stall.
module bv_fma #(
    parameter integer UOP_W = 330
) (
    clk,
    rst_n,
    seq_fma_valid,
    fma_ready,
    seq_alu_uop,
    seq_alu_tag,
    fma_rdp_tag,
    seq_rdp_ok,
    fma_wrp_tag,
    seq_wrp_ok,
    fma_rd_valid,
    fma_rd_mask_en,
    fma_rd_slice,
    fma_rd_tag,
    fma_rd_mask_idx,
    vrf_rd_grant,
    vrf_rd_valid,
    vrf_rd_data,
    vrf_rd_mask,
    fma_wr_valid,
    fma_wr_slice,
    fma_wr_tag,
    fma_wr_data,
    fma_wr_be,
    vrf_wr_grant,
    fma_rdb_valid,
    fma_rdb_tag,
    fma_rdb_slices,
    fma_wrb_valid,
    fma_wrb_tag,
    fma_wrb_slices,
    fma_cmp_valid,
    fma_cmp_tag,
    fma_cmp_fflags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_fma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NREQ = 3;
  localparam integer REQ_VS1 = 0;
  localparam integer REQ_VS2 = 1;
  localparam integer REQ_VD = 2;
  localparam integer WBUF_DEPTH = 8;
  localparam integer STEP_W = 5;
  localparam integer COUNT_W = 3;
  localparam integer SLOTS = BV_LANES * FMA_LANE_SLOTS;
  localparam integer CMP_BASE_W = 9;
  localparam [1:0] SRC_VS1 = 2'd0;
  localparam [1:0] SRC_VS2 = 2'd1;

  input wire clk;
  input wire rst_n;

  // Launch
  input wire seq_fma_valid;
  output wire fma_ready;
  input wire [UOP_W-1:0] seq_alu_uop;
  input wire [BV_TAG_W-1:0] seq_alu_tag;

  // Permissions of the tags named, one row per requester
  output wire [NREQ*BV_TAG_W-1:0] fma_rdp_tag;
  input wire [NREQ*BV_NUM_SLICES-1:0] seq_rdp_ok;
  output wire [BV_TAG_W-1:0] fma_wrp_tag;
  input wire [BV_NUM_SLICES-1:0] seq_wrp_ok;

  // Register file reads: vs1, vs2, vd
  output wire [NREQ-1:0] fma_rd_valid;
  output wire [NREQ-1:0] fma_rd_mask_en;
  output wire [NREQ*BV_SLICE_IDX_W-1:0] fma_rd_slice;
  output wire [NREQ*BV_TAG_W-1:0] fma_rd_tag;
  output wire [NREQ*BV_ELEM_IDX_W-1:0] fma_rd_mask_idx;
  input wire [NREQ-1:0] vrf_rd_grant;
  input wire [NREQ-1:0] vrf_rd_valid;
  input wire [NREQ*BV_SLICE_W-1:0] vrf_rd_data;
  input wire [NREQ*BV_MASK_BITS_W-1:0] vrf_rd_mask;

  // Register file write
  output wire fma_wr_valid;
  output wire [BV_SLICE_IDX_W-1:0] fma_wr_slice;
  output wire [BV_TAG_W-1:0] fma_wr_tag;
  output wire [BV_SLICE_W-1:0] fma_wr_data;
  output wire [BV_SLICE_BYTES-1:0] fma_wr_be;
  input wire vrf_wr_grant;

  // Broadcasts and completion
  output wire fma_rdb_valid;
  output wire [BV_TAG_W-1:0] fma_rdb_tag;
  output wire [BV_NUM_SLICES-1:0] fma_rdb_slices;
  output wire fma_wrb_valid;
  output wire [BV_TAG_W-1:0] fma_wrb_tag;
  output wire [BV_NUM_SLICES-1:0] fma_wrb_slices;
  output wire fma_cmp_valid;
  output wire [BV_TAG_W-1:0] fma_cmp_tag;
  output wire [BV_FFLAGS_W-1:0] fma_cmp_fflags;

  integer i;
  integer j;

  // Launch fields
  wire [BV_UOP_OP_W-1:0] uop_op = seq_alu_uop[BV_UOP_OP_LSB+:BV_UOP_OP_W];
  wire [BV_SEW_W-1:0] uop_sew = seq_alu_uop[BV_UOP_SEW_LSB+:BV_SEW_W];
  wire [BV_VREG_IDX_W-1:0] uop_vd = seq_alu_uop[BV_UOP_VD_LSB+:BV_VREG_IDX_W];
  wire [BV_VREG_IDX_W-1:0] uop_vs1 = seq_alu_uop[BV_UOP_VS1_LSB+:BV_VREG_IDX_W];
  wire [BV_VREG_IDX_W-1:0] uop_vs2 = seq_alu_uop[BV_UOP_VS2_LSB+:BV_VREG_IDX_W];
  wire uop_vm = seq_alu_uop[BV_UOP_VM_BIT];
  wire uop_vd_wide = seq_alu_uop[BV_UOP_VD_WIDE_BIT];
  wire uop_vs2_wide = seq_alu_uop[BV_UOP_VS2_WIDE_BIT];
  wire uop_vs1_en = seq_alu_uop[BV_UOP_VS1_EN_BIT];
  wire uop_vs2_en = seq_alu_uop[BV_UOP_VS2_EN_BIT];
  wire uop_vd_rd = seq_alu_uop[BV_UOP_VD_RD_BIT];
  wire uop_scalar_en = seq_alu_uop[BV_UOP_SCALAR_EN_BIT];
  wire [BV_VL_W-1:0] uop_vl = seq_alu_uop[BV_UOP_VL_LSB+:BV_VL_W];
  wire [BV_VSTART_W-1:0] uop_vstart = seq_alu_uop[BV_UOP_VSTART_LSB+:BV_VSTART_W];
  wire [BV_RM_W-1:0] uop_frm = seq_alu_uop[BV_UOP_FRM_LSB+:BV_RM_W];
  wire [BV_XLEN-1:0] uop_scalar = seq_alu_uop[BV_UOP_SCALAR_LSB+:BV_XLEN];
  wire [BV_SLICES_PER_REG-1:0] uop_v0_set = seq_alu_uop[BV_UOP_RDSET_LSB+:BV_SLICES_PER_REG];

  // Decode
  wire [FMA_CTL_W-1:0] dec_ctl;
  wire dec_src_a_vs2;
  wire [FMA_SRC_W-1:0] dec_src_b;
  wire [FMA_SRC_W-1:0] dec_src_c;
  wire [FMA_FMT_W-1:0] dec_lw;
  wire dec_vs1_narrow;
  wire dec_vs2_narrow;
  wire dec_narrow_out;
  wire dec_cmp;
  wire dec_merge;

  bv_fma_decode u_decode (
      .op(uop_op),
      .sew(uop_sew),
      .vd_wide(uop_vd_wide),
      .vs2_wide(uop_vs2_wide),
      .frm(uop_frm),
      .ctl(dec_ctl),
      .src_a_vs2(dec_src_a_vs2),
      .src_b(dec_src_b),
      .src_c(dec_src_c),
      .lw(dec_lw),
      .vs1_narrow(dec_vs1_narrow),
      .vs2_narrow(dec_vs2_narrow),
      .narrow_out(dec_narrow_out),
      .is_cmp(dec_cmp),
      .is_merge(dec_merge)
  );

  // An f-register value that is not NaN-boxed reads as the canonical NaN
  reg [BV_XLEN-1:0] dec_scalar;
  always @(*) begin
    case (uop_sew)
      BV_SEW_16: begin
        dec_scalar = (&uop_scalar[BV_XLEN-1:BV_FP16_W]) ?
          {{(BV_XLEN - BV_FP16_W) {1'b0}}, uop_scalar[BV_FP16_W-1:0]} : FMA_QNAN_H;
      end
      BV_SEW_32: begin
        dec_scalar = (&uop_scalar[BV_XLEN-1:BV_FP32_W]) ?
          {{(BV_XLEN - BV_FP32_W) {1'b0}}, uop_scalar[BV_FP32_W-1:0]} : FMA_QNAN_S;
      end
      default: dec_scalar = uop_scalar;
    endcase
  end

  // First and last step
  wire [2:0] dec_step_shift = 3'd5 - {1'b0, dec_lw};
  wire [9:0] dec_vl_last = uop_vl - 10'd1;
  // A legal group has at most 16 steps, so the upper bits of the step index are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] dec_k0_full = {1'b0, uop_vstart} >> dec_step_shift;
  wire [9:0] dec_kn_full = dec_vl_last >> dec_step_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] dec_k0 = dec_k0_full[4:0];
  wire [4:0] dec_kn = dec_kn_full[4:0];

  // Slice run of every operand
  wire [BV_SLICE_IDX_W-1:0] dec_vs1_first =
      {uop_vs1, 1'b0} + (dec_vs1_narrow ? {2'd0, dec_k0[4:1]} : {1'b0, dec_k0});
  wire [BV_SLICE_IDX_W-1:0] dec_vs1_last =
      {uop_vs1, 1'b0} + (dec_vs1_narrow ? {2'd0, dec_kn[4:1]} : {1'b0, dec_kn});
  wire [BV_SLICE_IDX_W-1:0] dec_vs2_first =
      {uop_vs2, 1'b0} + (dec_vs2_narrow ? {2'd0, dec_k0[4:1]} : {1'b0, dec_k0});
  wire [BV_SLICE_IDX_W-1:0] dec_vs2_last =
      {uop_vs2, 1'b0} + (dec_vs2_narrow ? {2'd0, dec_kn[4:1]} : {1'b0, dec_kn});
  wire [BV_SLICE_IDX_W-1:0] dec_vd_first = {uop_vd, 1'b0} + (dec_cmp ? 6'd0 : {1'b0, dec_k0});
  wire [BV_SLICE_IDX_W-1:0] dec_vd_last = {uop_vd, 1'b0} + (dec_cmp ? 6'd0 : {1'b0, dec_kn});
  wire [1:0] dec_vs1_lw = dec_vs1_narrow ? dec_lw - 2'd1 : dec_lw;
  wire [1:0] dec_vs2_lw = dec_vs2_narrow ? dec_lw - 2'd1 : dec_lw;

  // Micro-op queue and operand requesters
  wire i_valid;
  wire [BV_TAG_W-1:0] i_tag;
  wire [STEP_W-1:0] i_k;
  wire i_last;
  wire i_fire;
  // Only the matrix latch of bv_dot follows the entries, and no first-step flag is needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire q_wr_ptr;
  wire iss_ptr;
  wire i_first;
  wire [1:0] entry_valid;
  wire [1:0] entry_issued;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NREQ-1:0] opq_pop;
  wire [NREQ*BV_SLICE_W-1:0] opq_data_flat;
  wire [NREQ*BV_MASK_BITS_W-1:0] opq_mask_flat;
  wire [NREQ*COUNT_W-1:0] opq_count_flat;

  // Issue-side fields, kept in the queue entry
  localparam integer ISS_W = FMA_CTL_W + 2 * FMA_SRC_W + FMA_FMT_W + BV_XLEN + BV_VREG_IDX_W + BV_VL_W
      + BV_VSTART_W + 11;

  wire [ISS_W-1:0] iss_data;
  wire [FMA_CTL_W-1:0] iss_ctl;
  wire iss_src_a_vs2;
  wire [FMA_SRC_W-1:0] iss_src_b;
  wire [FMA_SRC_W-1:0] iss_src_c;
  wire [FMA_FMT_W-1:0] iss_lw;
  wire iss_vs1_narrow;
  wire iss_vs2_narrow;
  wire iss_narrow_out;
  wire iss_cmp;
  wire iss_merge;
  wire iss_vm;
  wire iss_vs1_en;
  wire iss_vs2_en;
  wire iss_vd_rd;
  wire iss_scalar_en;
  wire [BV_XLEN-1:0] iss_scalar;
  wire [BV_VREG_IDX_W-1:0] iss_vd;
  wire [BV_VL_W-1:0] iss_vl;
  wire [BV_VSTART_W-1:0] iss_vstart;

  assign {
    iss_ctl,
    iss_src_a_vs2,
    iss_src_b,
    iss_src_c,
    iss_lw,
    iss_vs1_narrow,
    iss_vs2_narrow,
    iss_narrow_out,
    iss_cmp,
    iss_merge,
    iss_vm,
    iss_vs1_en,
    iss_vs2_en,
    iss_vd_rd,
    iss_scalar_en,
    iss_scalar,
    iss_vd,
    iss_vl,
    iss_vstart
  } = iss_data;

  // Head release and pass runs of the queue, which this unit does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NREQ-1:0] q_head_done;
  wire [NREQ-1:0] q_head_done_now;
  wire [NREQ*4-1:0] q_run_pass;
  wire [NREQ*ISS_W-1:0] q_run_data;
  /* verilator lint_on UNUSEDSIGNAL */

  bv_uop_queue #(
      .NREQ(NREQ),
      .REQ_DEPTH(6),
      .STEP_W(STEP_W),
      .DATA_W(ISS_W),
      .MASK_REQ(REQ_VS2)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .launch_valid(seq_fma_valid),
      .launch_ready(fma_ready),
      .launch_ptr(q_wr_ptr),
      .launch_tag(seq_alu_tag),
      .launch_rdset({BV_NUM_SLICES{1'b0}}),
      .launch_pass_last(4'd0),
      .launch_repeat({NREQ{1'b0}}),
      .launch_need({uop_vd_rd, uop_vs2_en, uop_vs1_en}),
      .launch_first({dec_vd_first, dec_vs2_first, dec_vs1_first}),
      .launch_last({dec_vd_last, dec_vs2_last, dec_vs1_last}),
      .launch_base({uop_vd, 1'b0, uop_vs2, 1'b0, uop_vs1, 1'b0}),
      .launch_mask_shift({
        3'd5 - {1'b0, dec_lw}, 3'd5 - {1'b0, dec_vs2_lw}, 3'd5 - {1'b0, dec_vs1_lw}
      }),
      .launch_mask_en(~uop_vm),
      .launch_v0_set(uop_vm ? 2'd0 : uop_v0_set),
      .launch_step_first(dec_k0),
      .launch_data({
        dec_ctl,
        dec_src_a_vs2,
        dec_src_b,
        dec_src_c,
        dec_lw,
        dec_vs1_narrow,
        dec_vs2_narrow,
        dec_narrow_out,
        dec_cmp,
        dec_merge,
        uop_vm,
        uop_vs1_en,
        uop_vs2_en,
        uop_vd_rd,
        uop_scalar_en,
        dec_scalar,
        uop_vd,
        uop_vl,
        uop_vstart
      }),
      .launch_step_last(dec_kn),
      .rdp_tag(fma_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .rd_valid(fma_rd_valid),
      .rd_mask_en(fma_rd_mask_en),
      .rd_slice(fma_rd_slice),
      .rd_tag(fma_rd_tag),
      .rd_mask_idx(fma_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .opq_pop(opq_pop),
      .opq_data(opq_data_flat),
      .opq_mask(opq_mask_flat),
      .opq_count(opq_count_flat),
      .rdb_valid(fma_rdb_valid),
      .rdb_tag(fma_rdb_tag),
      .rdb_slices(fma_rdb_slices),
      .head_release(1'b0),
      .head_done(q_head_done),
      .head_done_now(q_head_done_now),
      .run_pass(q_run_pass),
      .run_data(q_run_data),
      .run_first({NREQ * BV_SLICE_IDX_W{1'b0}}),
      .run_last({NREQ * BV_SLICE_IDX_W{1'b0}}),
      .iss_fire(i_fire),
      .iss_valid(i_valid),
      .iss_ptr(iss_ptr),
      .iss_tag(i_tag),
      .iss_step(i_k),
      .iss_first(i_first),
      .iss_last(i_last),
      .iss_data(iss_data),
      .entry_valid(entry_valid),
      .entry_issued(entry_issued)
  );

  wire [BV_SLICE_W-1:0] opq_data[0:NREQ-1];
  wire [BV_MASK_BITS_W-1:0] opq_mask[0:NREQ-1];
  wire [COUNT_W-1:0] opq_count[0:NREQ-1];

  genvar g;
  generate
    for (g = 0; g < NREQ; g = g + 1) begin : g_opq
      assign opq_data[g]  = opq_data_flat[g*BV_SLICE_W+:BV_SLICE_W];
      assign opq_mask[g]  = opq_mask_flat[g*BV_MASK_BITS_W+:BV_MASK_BITS_W];
      assign opq_count[g] = opq_count_flat[g*COUNT_W+:COUNT_W];
    end
  endgenerate

  // Issue stage
  reg [2:0] cmp_old_pend;
  wire wb_room;

  wire i_half = i_k[0];
  wire [FMA_FMT_W-1:0] i_lw = iss_lw;
  wire i_cmp = iss_cmp;
  wire i_nout = iss_narrow_out;
  wire i_write = i_cmp ? i_last : (i_nout ? (i_half | i_last) : 1'b1);
  wire need_vs1 = iss_vs1_en;
  wire need_vs2 = iss_vs2_en;
  wire need_vd = iss_vd_rd & ~i_cmp;
  wire vd_ok = i_cmp ? (~i_last | ({1'b0, opq_count[REQ_VD]} > {1'b0, cmp_old_pend})) :
      (~need_vd | (opq_count[REQ_VD] != 3'd0 && cmp_old_pend == 3'd0));
  assign i_fire = i_valid & (~need_vs1 | (opq_count[REQ_VS1] != 3'd0)) &
      (~need_vs2 | (opq_count[REQ_VS2] != 3'd0)) & vd_ok & (~i_write | wb_room);

  assign opq_pop[REQ_VS1] = i_fire & need_vs1 & (~iss_vs1_narrow | i_half | i_last);
  assign opq_pop[REQ_VS2] = i_fire & need_vs2 & (~iss_vs2_narrow | i_half | i_last);

  // Element activity from v0, vstart and vl
  reg [SLOTS-1:0] elem_act;
  reg [SLOTS-1:0] elem_sel;
  reg [SLOTS-1:0] slot_act;
  reg [SLOTS-1:0] slot_sel;
  reg [BV_SLICE_BYTES-1:0] i_be;
  reg [BV_MASK_BITS_W-1:0] i_mask_bits;
  reg [BV_VL_W-1:0] elem_idx;
  reg [4:0] n_elem;
  reg [1:0] lane_of;
  reg [1:0] slot_of;
  // Byte positions and compare bases stay below 32 and 256 for legal groups
  /* verilator lint_off UNUSEDSIGNAL */
  reg [5:0] byte_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [4:0] ebytes;
  reg [CMP_BASE_W-1:0] cmp_base;

  always @(*) begin
    n_elem = 5'd16 >> (i_lw - 2'd1);
    ebytes = i_nout ? 5'd1 << (i_lw - 2'd1) : 5'd1 << i_lw;
    i_mask_bits = opq_mask[REQ_VS2];
    if (iss_vs2_narrow && i_half) begin
      i_mask_bits = i_mask_bits >> n_elem;
    end
    cmp_base = {i_k, 4'd0} >> (i_lw - 2'd1);
    elem_act = {SLOTS{1'b0}};
    elem_sel = {SLOTS{1'b0}};
    slot_act = {SLOTS{1'b0}};
    slot_sel = {SLOTS{1'b0}};
    i_be = {BV_SLICE_BYTES{1'b0}};
    for (j = 0; j < SLOTS; j = j + 1) begin
      elem_idx = {1'b0, cmp_base} + j[9:0];
      if (j < n_elem && elem_idx >= {1'b0, iss_vstart} && elem_idx < iss_vl) begin
        elem_sel[j] = iss_vm | i_mask_bits[j];
        elem_act[j] = iss_merge | elem_sel[j];
      end
      // Lane slot of element j
      case (i_lw)
        FMA_FMT_D: begin
          lane_of = j[1:0];
          slot_of = 2'd0;
        end
        FMA_FMT_S: begin
          lane_of = j[2:1];
          slot_of = {1'b0, j[0]};
        end
        default: begin
          lane_of = j[3:2];
          slot_of = j[1:0];
        end
      endcase
      if (j < n_elem) begin
        slot_act[{lane_of, slot_of}] = elem_act[j];
        slot_sel[{lane_of, slot_of}] = elem_sel[j];
      end
      // Destination bytes
      if (i_nout) begin
        byte_pos = ({1'b0, (i_half ? n_elem : 5'd0)} + {1'b0, j[4:0]}) * {1'b0, ebytes};
      end else begin
        byte_pos = {1'b0, j[4:0]} * {1'b0, ebytes};
      end
      for (i = 0; i < 8; i = i + 1) begin
        if (i < ebytes && elem_act[j]) begin
          i_be[byte_pos[4:0]+i[4:0]] = 1'b1;
        end
      end
    end
  end

  // Operand routing
  wire [BV_SLICE_W-1:0] route_vs1;
  wire [BV_SLICE_W-1:0] route_vs2;

  bv_fma_route u_route_vs1 (
      .slice(opq_data[REQ_VS1]),
      .narrow(iss_vs1_narrow),
      .half(i_half),
      .lw(i_lw),
      .scalar_en(iss_scalar_en),
      .scalar(iss_scalar),
      .lanes(route_vs1)
  );

  bv_fma_route u_route_vs2 (
      .slice(opq_data[REQ_VS2]),
      .narrow(iss_vs2_narrow),
      .half(i_half),
      .lw(i_lw),
      .scalar_en(1'b0),
      .scalar({BV_XLEN{1'b0}}),
      .lanes(route_vs2)
  );

  wire [BV_SLICE_W-1:0] route_vd = opq_data[REQ_VD];

  function automatic [BV_SLICE_W-1:0] pick;
    input [1:0] src;
    input [BV_SLICE_W-1:0] vs1;
    input [BV_SLICE_W-1:0] vs2;
    input [BV_SLICE_W-1:0] vd;
    begin
      case (src)
        SRC_VS1: pick = vs1;
        SRC_VS2: pick = vs2;
        default: pick = vd;
      endcase
    end
  endfunction

  // Stage 0 operand registers
  reg [BV_SLICE_W-1:0] opa_s0;
  reg [BV_SLICE_W-1:0] opb_s0;
  reg [BV_SLICE_W-1:0] opc_s0;
  reg [FMA_CTL_W-1:0] ctl_s0;
  reg [SLOTS-1:0] act_s0;
  reg [SLOTS-1:0] sel_s0;

  always @(posedge clk) begin
    if (i_fire) begin
      opa_s0 <= iss_src_a_vs2 ? route_vs2 : route_vs1;
      opb_s0 <= pick(iss_src_b, route_vs1, route_vs2, route_vd);
      opc_s0 <= pick(iss_src_c, route_vs1, route_vs2, route_vd);
      ctl_s0 <= iss_ctl;
      sel_s0 <= slot_sel;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_s0 <= {SLOTS{1'b0}};
    end else begin
      act_s0 <= i_fire ? slot_act : {SLOTS{1'b0}};
    end
  end

  // Lanes
  wire [BV_SLICE_W-1:0] res_s5;
  wire [BV_FFLAGS_W-1:0] lane_flags[0:BV_LANES-1];
  wire [FMA_LANE_SLOTS-1:0] lane_cmp[0:BV_LANES-1];

  generate
    for (g = 0; g < BV_LANES; g = g + 1) begin : g_lane
      bv_fma_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .lane_a_s0(opa_s0[g*BV_LANE_W+:BV_LANE_W]),
          .lane_b_s0(opb_s0[g*BV_LANE_W+:BV_LANE_W]),
          .lane_c_s0(opc_s0[g*BV_LANE_W+:BV_LANE_W]),
          .lane_ctl_s0(ctl_s0),
          .lane_act_s0(act_s0[g*FMA_LANE_SLOTS+:FMA_LANE_SLOTS]),
          .lane_sel_s0(sel_s0[g*FMA_LANE_SLOTS+:FMA_LANE_SLOTS]),
          .lane_res_s5(res_s5[g*BV_LANE_W+:BV_LANE_W]),
          .lane_flags_s5(lane_flags[g]),
          .lane_cmp_s5(lane_cmp[g])
      );
    end
  endgenerate

  // Step information down the pipeline
  localparam integer PIPE_DEPTH = 6;
  localparam integer M_ACT_LSB = 0;
  localparam integer M_LW_LSB = M_ACT_LSB + SLOTS;
  localparam integer M_BASE_LSB = M_LW_LSB + FMA_FMT_W;
  localparam integer M_CMP_BIT = M_BASE_LSB + CMP_BASE_W;
  localparam integer M_HALF_BIT = M_CMP_BIT + 1;
  localparam integer M_NOUT_BIT = M_HALF_BIT + 1;
  localparam integer M_LAST_BIT = M_NOUT_BIT + 1;
  localparam integer M_WRITE_BIT = M_LAST_BIT + 1;
  localparam integer M_BE_LSB = M_WRITE_BIT + 1;
  localparam integer M_SLICE_LSB = M_BE_LSB + BV_SLICE_BYTES;
  localparam integer M_TAG_LSB = M_SLICE_LSB + BV_SLICE_IDX_W;
  localparam integer M_VALID_BIT = M_TAG_LSB + BV_TAG_W;
  localparam integer META_W = M_VALID_BIT + 1;

  reg [META_W-1:0] meta[0:PIPE_DEPTH-1];
  wire [BV_SLICE_IDX_W-1:0] i_slice = {iss_vd, 1'b0} +
      (i_cmp ? 6'd0 : (i_nout ? {2'd0, i_k[4:1]} : {1'b0, i_k}));
  wire [META_W-1:0] meta_in = {
    i_fire, i_tag, i_slice, i_be, i_write, i_last, i_nout, i_half, i_cmp, cmp_base, i_lw, elem_act
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < PIPE_DEPTH; i = i + 1) begin
        meta[i] <= {META_W{1'b0}};
      end
    end else begin
      meta[0] <= meta_in;
      for (i = 1; i < PIPE_DEPTH; i = i + 1) begin
        meta[i] <= meta[i-1];
      end
    end
  end

  wire [META_W-1:0] m5 = meta[PIPE_DEPTH-1];
  wire m_valid = m5[M_VALID_BIT];
  wire [BV_TAG_W-1:0] m_tag = m5[M_TAG_LSB+:BV_TAG_W];
  wire [BV_SLICE_IDX_W-1:0] m_slice = m5[M_SLICE_LSB+:BV_SLICE_IDX_W];
  wire [BV_SLICE_BYTES-1:0] m_be = m5[M_BE_LSB+:BV_SLICE_BYTES];
  wire m_write = m5[M_WRITE_BIT];
  wire m_last = m5[M_LAST_BIT];
  wire m_nout = m5[M_NOUT_BIT];
  wire m_half = m5[M_HALF_BIT];
  wire m_cmp = m5[M_CMP_BIT];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CMP_BASE_W-1:0] m_base = m5[M_BASE_LSB+:CMP_BASE_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FMA_FMT_W-1:0] m_lw = m5[M_LW_LSB+:FMA_FMT_W];
  wire [SLOTS-1:0] m_act = m5[M_ACT_LSB+:SLOTS];

  // Narrowing pack and compare-mask merge
  reg [BV_SLICE_W-1:0] pack_data;
  reg [BV_SLICE_W-1:0] asm_data;
  reg [BV_SLICE_BYTES-1:0] asm_be;
  reg [BV_SLICE_W-1:0] cmp_bits;
  reg [BV_SLICE_W-1:0] cmp_wr;
  reg [SLOTS-1:0] step_cmp;
  reg [BV_SLICE_W-1:0] cmp_bits_next;
  reg [BV_SLICE_W-1:0] cmp_wr_next;
  reg [BV_FFLAGS_W-1:0] flag_acc;
  reg [BV_SLICE_W-1:0] out_data;
  reg [BV_SLICE_BYTES-1:0] out_be;
  wire [BV_FFLAGS_W-1:0] step_flags = lane_flags[0] | lane_flags[1] | lane_flags[2] | lane_flags[3];

  always @(*) begin
    pack_data = {BV_SLICE_W{1'b0}};
    case (m_lw)
      FMA_FMT_D: begin
        for (j = 0; j < 4; j = j + 1) begin
          pack_data[{1'b0, m_half, j[1:0]}*32+:32] = res_s5[j*64+:32];
        end
      end
      FMA_FMT_S: begin
        for (j = 0; j < 8; j = j + 1) begin
          pack_data[{m_half, j[2:0]}*16+:16] = res_s5[j*32+:16];
        end
      end
      default: begin
        for (j = 0; j < 16; j = j + 1) begin
          pack_data[{m_half, j[3:0]}*8+:8] = res_s5[j*16+:8];
        end
      end
    endcase
    step_cmp = {SLOTS{1'b0}};
    for (j = 0; j < SLOTS; j = j + 1) begin
      case (m_lw)
        FMA_FMT_D: step_cmp[j] = (j < 4) ? lane_cmp[j][0] : 1'b0;
        FMA_FMT_S: step_cmp[j] = (j < 8) ? lane_cmp[j>>1][j&1] : 1'b0;
        default:   step_cmp[j] = lane_cmp[j>>2][j&3];
      endcase
    end
    cmp_bits_next = cmp_bits;
    cmp_wr_next   = cmp_wr;
    for (j = 0; j < SLOTS; j = j + 1) begin
      if (m_act[j]) begin
        cmp_bits_next[m_base[7:0]+j[7:0]] = step_cmp[j];
        cmp_wr_next[m_base[7:0]+j[7:0]]   = 1'b1;
      end
    end
    if (m_cmp) begin
      out_data = (opq_data[REQ_VD] & ~cmp_wr_next) | (cmp_bits_next & cmp_wr_next);
      out_be   = {BV_SLICE_BYTES{1'b1}};
    end else if (m_nout) begin
      for (j = 0; j < BV_SLICE_BYTES; j = j + 1) begin
        out_data[j*8+:8] = asm_be[j] ? asm_data[j*8+:8] : pack_data[j*8+:8];
      end
      out_be = asm_be | m_be;
    end else begin
      out_data = res_s5;
      out_be   = m_be;
    end
  end

  wire res_push = m_valid & m_write;
  assign opq_pop[REQ_VD] = (i_fire & need_vd) | (m_valid & m_cmp & m_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_be   <= {BV_SLICE_BYTES{1'b0}};
      flag_acc <= {BV_FFLAGS_W{1'b0}};
      cmp_wr   <= {BV_SLICE_W{1'b0}};
    end else if (m_valid) begin
      asm_be   <= (m_nout & ~m_write) ? m_be : {BV_SLICE_BYTES{1'b0}};
      flag_acc <= m_last ? {BV_FFLAGS_W{1'b0}} : (flag_acc | step_flags);
      if (m_cmp) begin
        cmp_wr <= m_last ? {BV_SLICE_W{1'b0}} : cmp_wr_next;
      end
    end
  end

  always @(posedge clk) begin
    if (m_valid) begin
      asm_data <= pack_data;
      if (m_cmp) begin
        cmp_bits <= cmp_bits_next;
      end
    end
  end

  // Elastic write buffer, broadcasts and completion
  bv_wr_buf #(
      .DEPTH (WBUF_DEPTH),
      .STAT_W(BV_FFLAGS_W)
  ) u_wbuf (
      .clk(clk),
      .rst_n(rst_n),
      .wb_reserve(i_fire & i_write),
      .wb_room(wb_room),
      .wb_push(res_push),
      .wb_push_slice(m_slice),
      .wb_push_tag(m_tag),
      .wb_push_data(out_data),
      .wb_push_be(out_be),
      .wb_push_last(m_last),
      .wb_push_stat(flag_acc | step_flags),
      .wb_push_nowr(1'b0),
      .wrp_tag(fma_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
      .wr_valid(fma_wr_valid),
      .wr_slice(fma_wr_slice),
      .wr_tag(fma_wr_tag),
      .wr_data(fma_wr_data),
      .wr_be(fma_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .wrb_valid(fma_wrb_valid),
      .wrb_tag(fma_wrb_tag),
      .wrb_slices(fma_wrb_slices),
      .cmp_valid(fma_cmp_valid),
      .cmp_tag(fma_cmp_tag),
      .cmp_stat(fma_cmp_fflags)
  );

  // Old compare destinations in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_old_pend <= 3'd0;
    end else begin
      cmp_old_pend <= cmp_old_pend + {2'd0, i_fire & i_cmp & i_last} -
          {2'd0, m_valid & m_cmp & m_last};
    end
  end

endmodule
