// Integer multiply and divide unit: four 64-bit SIMD lanes behind a two-entry micro-op queue
//
// Three requesters fetch vs1, vs2 and vd into their own queues under the
// sequencer's read permissions. The issue stage takes one destination slice a
// step (half a source slice when widening), applies v0, vstart and vl as byte
// enables, and starts either the seven-stage multiply pipeline or, for divide and
// remainder, the SIMD divider, which holds the issue stage until it finishes.
// Results wait in an elastic write buffer until the register file grants them.
module bv_imul #(
    parameter integer UOP_W = 330
) (
    clk,
    rst_n,
    seq_imul_valid,
    imul_ready,
    seq_alu_uop,
    seq_alu_tag,
    imul_rdp_tag,
    seq_rdp_ok,
    imul_wrp_tag,
    seq_wrp_ok,
    imul_rd_valid,
    imul_rd_mask_en,
    imul_rd_slice,
    imul_rd_tag,
    imul_rd_mask_idx,
    vrf_rd_grant,
    vrf_rd_valid,
    vrf_rd_data,
    vrf_rd_mask,
    imul_wr_valid,
    imul_wr_slice,
    imul_wr_tag,
    imul_wr_data,
    imul_wr_be,
    vrf_wr_grant,
    imul_rdb_valid,
    imul_rdb_tag,
    imul_rdb_slices,
    imul_wrb_valid,
    imul_wrb_tag,
    imul_wrb_slices,
    imul_cmp_valid,
    imul_cmp_tag,
    imul_cmp_vxsat
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NREQ = 3;
  localparam integer REQ_VS1 = 0;
  localparam integer REQ_VS2 = 1;
  localparam integer REQ_VD = 2;
  localparam integer WBUF_DEPTH = 12;
  localparam integer PIPE_DEPTH = 7;
  localparam integer STEP_W = 4;
  localparam integer COUNT_W = 3;
  localparam integer ELEM_OFF_W = 5;

  input wire clk;
  input wire rst_n;

  // Launch
  input wire seq_imul_valid;
  output wire imul_ready;
  input wire [UOP_W-1:0] seq_alu_uop;
  input wire [BV_TAG_W-1:0] seq_alu_tag;

  // Permissions of the tags named, one row per requester
  output wire [NREQ*BV_TAG_W-1:0] imul_rdp_tag;
  input wire [NREQ*BV_NUM_SLICES-1:0] seq_rdp_ok;
  output wire [BV_TAG_W-1:0] imul_wrp_tag;
  input wire [BV_NUM_SLICES-1:0] seq_wrp_ok;

  // Register file reads: vs1, vs2, vd
  output wire [NREQ-1:0] imul_rd_valid;
  output wire [NREQ-1:0] imul_rd_mask_en;
  output wire [NREQ*BV_SLICE_IDX_W-1:0] imul_rd_slice;
  output wire [NREQ*BV_TAG_W-1:0] imul_rd_tag;
  output wire [NREQ*BV_ELEM_IDX_W-1:0] imul_rd_mask_idx;
  input wire [NREQ-1:0] vrf_rd_grant;
  input wire [NREQ-1:0] vrf_rd_valid;
  input wire [NREQ*BV_SLICE_W-1:0] vrf_rd_data;
  input wire [NREQ*BV_MASK_BITS_W-1:0] vrf_rd_mask;

  // Register file write
  output wire imul_wr_valid;
  output wire [BV_SLICE_IDX_W-1:0] imul_wr_slice;
  output wire [BV_TAG_W-1:0] imul_wr_tag;
  output wire [BV_SLICE_W-1:0] imul_wr_data;
  output wire [BV_SLICE_BYTES-1:0] imul_wr_be;
  input wire vrf_wr_grant;

  // Broadcasts and completion
  output wire imul_rdb_valid;
  output wire [BV_TAG_W-1:0] imul_rdb_tag;
  output wire [BV_NUM_SLICES-1:0] imul_rdb_slices;
  output wire imul_wrb_valid;
  output wire [BV_TAG_W-1:0] imul_wrb_tag;
  output wire [BV_NUM_SLICES-1:0] imul_wrb_slices;
  output wire imul_cmp_valid;
  output wire [BV_TAG_W-1:0] imul_cmp_tag;
  output wire imul_cmp_vxsat;

  // Launch fields
  wire [BV_UOP_OP_W-1:0] uop_op = seq_alu_uop[BV_UOP_OP_LSB+:BV_UOP_OP_W];
  wire [BV_SEW_W-1:0] uop_sew = seq_alu_uop[BV_UOP_SEW_LSB+:BV_SEW_W];
  wire [BV_VREG_IDX_W-1:0] uop_vd = seq_alu_uop[BV_UOP_VD_LSB+:BV_VREG_IDX_W];
  wire [BV_VREG_IDX_W-1:0] uop_vs1 = seq_alu_uop[BV_UOP_VS1_LSB+:BV_VREG_IDX_W];
  wire [BV_VREG_IDX_W-1:0] uop_vs2 = seq_alu_uop[BV_UOP_VS2_LSB+:BV_VREG_IDX_W];
  wire uop_vm = seq_alu_uop[BV_UOP_VM_BIT];
  wire uop_wide = seq_alu_uop[BV_UOP_VD_WIDE_BIT];
  wire uop_vs1_en = seq_alu_uop[BV_UOP_VS1_EN_BIT];
  wire uop_vs2_en = seq_alu_uop[BV_UOP_VS2_EN_BIT];
  wire uop_vd_rd = seq_alu_uop[BV_UOP_VD_RD_BIT];
  wire uop_scalar_en = seq_alu_uop[BV_UOP_SCALAR_EN_BIT];
  wire [BV_VL_W-1:0] uop_vl = seq_alu_uop[BV_UOP_VL_LSB+:BV_VL_W];
  wire [BV_VSTART_W-1:0] uop_vstart = seq_alu_uop[BV_UOP_VSTART_LSB+:BV_VSTART_W];
  wire [BV_VXRM_W-1:0] uop_vxrm = seq_alu_uop[BV_UOP_VXRM_LSB+:BV_VXRM_W];
  wire [BV_XLEN-1:0] uop_scalar = seq_alu_uop[BV_UOP_SCALAR_LSB+:BV_XLEN];

  // Decode
  wire dec_sgn_a;
  wire dec_sgn_b;
  wire dec_high;
  wire dec_smul;
  wire dec_neg;
  wire dec_acc;
  wire dec_swap;
  wire dec_div;
  wire dec_div_sgn;
  wire dec_div_rem;
  wire [BV_XLEN-1:0] dec_scalar;
  wire [1:0] dec_lw;

  bv_imul_decode u_decode (
      .op(uop_op),
      .sew(uop_sew),
      .wide(uop_wide),
      .scalar(uop_scalar),
      .sgn_a(dec_sgn_a),
      .sgn_b(dec_sgn_b),
      .high(dec_high),
      .smul(dec_smul),
      .neg(dec_neg),
      .acc(dec_acc),
      .swap(dec_swap),
      .div(dec_div),
      .div_sgn(dec_div_sgn),
      .div_rem(dec_div_rem),
      .scalar_ext(dec_scalar),
      .lw(dec_lw)
  );

  // Step range and operand slice ranges
  wire [2:0] dec_step_shift = 3'd5 - {1'b0, dec_lw};
  wire [9:0] dec_vl_last = uop_vl - 10'd1;
  // A legal group has at most 16 destination slices, so the upper step bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] dec_k0_full = {1'b0, uop_vstart} >> dec_step_shift;
  wire [9:0] dec_kn_full = dec_vl_last >> dec_step_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] dec_k0 = dec_k0_full[3:0];
  wire [3:0] dec_kn = dec_kn_full[3:0];
  wire [3:0] dec_src0 = uop_wide ? (dec_k0 >> 1) : dec_k0;
  wire [3:0] dec_srcn = uop_wide ? (dec_kn >> 1) : dec_kn;

  wire [5:0] dec_vs1_first = {uop_vs1, 1'b0} + {2'd0, dec_src0};
  wire [5:0] dec_vs1_last = {uop_vs1, 1'b0} + {2'd0, dec_srcn};
  wire [5:0] dec_vs2_first = {uop_vs2, 1'b0} + {2'd0, dec_src0};
  wire [5:0] dec_vs2_last = {uop_vs2, 1'b0} + {2'd0, dec_srcn};
  wire [5:0] dec_vd_first = {uop_vd, 1'b0} + {2'd0, dec_k0};
  wire [5:0] dec_vd_last = {uop_vd, 1'b0} + {2'd0, dec_kn};
  wire [1:0] dec_v0_set = uop_vm ? 2'd0 : {dec_vl_last[8], ~uop_vstart[8]};

  // Micro-op queue and operand requesters
  wire i_valid;
  wire [BV_TAG_W-1:0] i_tag;
  wire [STEP_W-1:0] i_k;
  wire i_first;
  wire i_last;
  wire i_fire;
  // Only the matrix latch of bv_dot follows the entries
  /* verilator lint_off UNUSEDSIGNAL */
  wire q_wr_ptr;
  wire iss_ptr;
  wire [1:0] entry_valid;
  wire [1:0] entry_issued;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NREQ-1:0] opq_pop;
  wire [NREQ*BV_SLICE_W-1:0] opq_data_flat;
  wire [NREQ*BV_MASK_BITS_W-1:0] opq_mask_flat;
  wire [NREQ*COUNT_W-1:0] opq_count_flat;

  // Issue-side fields, kept in the queue entry
  localparam integer ISS_W = BV_SEW_W + BV_SEW_W + BV_XLEN + BV_VXRM_W + BV_VREG_IDX_W
      + 2 * ELEM_OFF_W + 16;

  wire [ISS_W-1:0] iss_data;
  wire [BV_SEW_W-1:0] iss_sew;
  wire [BV_SEW_W-1:0] iss_lw;
  wire iss_wide;
  wire iss_sgn_a;
  wire iss_sgn_b;
  wire iss_high;
  wire iss_smul;
  wire iss_neg;
  wire iss_acc;
  wire iss_swap;
  wire iss_div;
  wire iss_div_sgn;
  wire iss_div_rem;
  wire iss_vm;
  wire iss_vs1_en;
  wire iss_vs2_en;
  wire iss_vd_rd;
  wire iss_scalar_en;
  wire [BV_XLEN-1:0] iss_scalar;
  wire [BV_VXRM_W-1:0] iss_vxrm;
  wire [BV_VREG_IDX_W-1:0] iss_vd;
  wire [ELEM_OFF_W-1:0] iss_vl_last;
  wire [ELEM_OFF_W-1:0] iss_vstart;

  assign {
    iss_sew,
    iss_lw,
    iss_wide,
    iss_sgn_a,
    iss_sgn_b,
    iss_high,
    iss_smul,
    iss_neg,
    iss_acc,
    iss_swap,
    iss_div,
    iss_div_sgn,
    iss_div_rem,
    iss_vm,
    iss_vs1_en,
    iss_vs2_en,
    iss_vd_rd,
    iss_scalar_en,
    iss_scalar,
    iss_vxrm,
    iss_vd,
    iss_vl_last,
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
      .launch_valid(seq_imul_valid),
      .launch_ready(imul_ready),
      .launch_ptr(q_wr_ptr),
      .launch_tag(seq_alu_tag),
      .launch_rdset({BV_NUM_SLICES{1'b0}}),
      .launch_pass_last(4'd0),
      .launch_repeat({NREQ{1'b0}}),
      .launch_need({uop_vd_rd, uop_vs2_en, uop_vs1_en}),
      .launch_first({dec_vd_first, dec_vs2_first, dec_vs1_first}),
      .launch_last({dec_vd_last, dec_vs2_last, dec_vs1_last}),
      .launch_base({3{uop_vs2, 1'b0}}),
      .launch_mask_shift({3'd0, 3'd5 - {1'b0, uop_sew}, 3'd0}),
      .launch_mask_en(~uop_vm),
      .launch_v0_set(dec_v0_set),
      .launch_step_first(dec_k0),
      .launch_data({
        uop_sew,
        dec_lw,
        uop_wide,
        dec_sgn_a,
        dec_sgn_b,
        dec_high,
        dec_smul,
        dec_neg,
        dec_acc,
        dec_swap,
        dec_div,
        dec_div_sgn,
        dec_div_rem,
        uop_vm,
        uop_vs1_en,
        uop_vs2_en,
        uop_vd_rd,
        uop_scalar_en,
        dec_scalar,
        uop_vxrm,
        uop_vd,
        dec_vl_last[ELEM_OFF_W-1:0],
        uop_vstart[ELEM_OFF_W-1:0]
      }),
      .launch_step_last(dec_kn),
      .rdp_tag(imul_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .rd_valid(imul_rd_valid),
      .rd_mask_en(imul_rd_mask_en),
      .rd_slice(imul_rd_slice),
      .rd_tag(imul_rd_tag),
      .rd_mask_idx(imul_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .opq_pop(opq_pop),
      .opq_data(opq_data_flat),
      .opq_mask(opq_mask_flat),
      .opq_count(opq_count_flat),
      .rdb_valid(imul_rdb_valid),
      .rdb_tag(imul_rdb_tag),
      .rdb_slices(imul_rdb_slices),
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
  reg div_busy;
  wire wb_room;

  wire [1:0] i_lw = iss_lw;
  wire i_wide = iss_wide;
  wire i_part = i_wide & i_k[0];
  wire i_src_pop = ~i_wide | i_k[0] | i_last;
  wire need_vs1 = iss_vs1_en;
  wire need_vs2 = iss_vs2_en;
  wire need_vd = iss_vd_rd;
  assign i_fire = i_valid & ~div_busy & wb_room &
      (~need_vs1 | (opq_count[REQ_VS1] != 3'd0)) & (~need_vs2 | (opq_count[REQ_VS2] != 3'd0)) &
      (~need_vd | (opq_count[REQ_VD] != 3'd0));

  assign opq_pop[REQ_VS1] = i_fire & need_vs1 & i_src_pop;
  assign opq_pop[REQ_VS2] = i_fire & need_vs2 & i_src_pop;
  assign opq_pop[REQ_VD] = i_fire & need_vd;

  // Element activity from v0, vstart and vl
  wire [4:0] i_nmask = 5'd31 >> i_lw;
  wire [4:0] i_lo = i_first ? (iss_vstart & i_nmask) : 5'd0;
  wire [4:0] i_hi = i_last ? (iss_vl_last & i_nmask) : i_nmask;
  wire [BV_MASK_BITS_W-1:0] i_mbits =
      opq_mask[REQ_VS2] >> ({4'd0, i_part} << (3'd5 - {1'b0, i_lw}));
  reg [BV_SLICE_BYTES-1:0] i_be;

  always @(*) begin : act_form
    integer j;
    reg [4:0] elem;
    for (j = 0; j < BV_SLICE_BYTES; j = j + 1) begin
      elem = j[4:0] >> i_lw;
      i_be[j] = (elem >= i_lo) && (elem <= i_hi) && (iss_vm | i_mbits[elem]);
    end
  end

  // Operand routing
  wire [BV_SLICE_W-1:0] route_vs1;
  wire [BV_SLICE_W-1:0] route_vs2;

  bv_imul_route u_route_vs1 (
      .slice(opq_data[REQ_VS1]),
      .wide (i_wide),
      .part (i_part),
      .sew  (iss_sew),
      .sgn  (iss_sgn_b),
      .lanes(route_vs1)
  );

  bv_imul_route u_route_vs2 (
      .slice(opq_data[REQ_VS2]),
      .wide (i_wide),
      .part (i_part),
      .sew  (iss_sew),
      .sgn  (iss_sgn_a),
      .lanes(route_vs2)
  );

  // Operand registers
  reg [BV_SLICE_W-1:0] opa_s1;
  reg [BV_SLICE_W-1:0] opb_s1;
  reg [BV_SLICE_W-1:0] opc_s1;
  reg [1:0] lw_s1;
  reg sgn_a_s1;
  reg sgn_b_s1;
  reg high_s1;
  reg smul_s1;
  reg neg_s1;
  reg acc_s1;
  reg [1:0] vxrm_s1;
  reg div_sgn_s1;
  reg div_rem_s1;

  always @(posedge clk) begin
    if (i_fire) begin
      opa_s1 <= iss_swap ? opq_data[REQ_VD] : route_vs2;
      opb_s1 <= iss_scalar_en ? {BV_LANES{iss_scalar}} : route_vs1;
      opc_s1 <= iss_swap ? opq_data[REQ_VS2] : opq_data[REQ_VD];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lw_s1 <= 2'd0;
      sgn_a_s1 <= 1'b0;
      sgn_b_s1 <= 1'b0;
      high_s1 <= 1'b0;
      smul_s1 <= 1'b0;
      neg_s1 <= 1'b0;
      acc_s1 <= 1'b0;
      vxrm_s1 <= 2'd0;
      div_sgn_s1 <= 1'b0;
      div_rem_s1 <= 1'b0;
    end else if (i_fire) begin
      lw_s1 <= i_lw;
      sgn_a_s1 <= iss_sgn_a;
      sgn_b_s1 <= iss_sgn_b;
      high_s1 <= iss_high;
      smul_s1 <= iss_smul;
      neg_s1 <= iss_neg;
      acc_s1 <= iss_acc;
      vxrm_s1 <= iss_vxrm;
      div_sgn_s1 <= iss_div_sgn;
      div_rem_s1 <= iss_div_rem;
    end
  end

  // Multiply lanes
  wire [BV_SLICE_W-1:0] mul_res_s7;
  wire [BV_SLICE_BYTES-1:0] mul_sat_s7;

  generate
    for (g = 0; g < BV_LANES; g = g + 1) begin : g_lane
      bv_imul_lane u_lane (
          .clk(clk),
          .lane_a_s1(opa_s1[g*BV_LANE_W+:BV_LANE_W]),
          .lane_b_s1(opb_s1[g*BV_LANE_W+:BV_LANE_W]),
          .lane_c_s1(opc_s1[g*BV_LANE_W+:BV_LANE_W]),
          .lane_lw_s1(lw_s1),
          .lane_sgn_a_s1(sgn_a_s1),
          .lane_sgn_b_s1(sgn_b_s1),
          .lane_high_s1(high_s1),
          .lane_smul_s1(smul_s1),
          .lane_neg_s1(neg_s1),
          .lane_acc_s1(acc_s1),
          .lane_vxrm_s1(vxrm_s1),
          .lane_res_s7(mul_res_s7[g*BV_LANE_W+:BV_LANE_W]),
          .lane_sat_s7(mul_sat_s7[g*BV_LANE_BYTES+:BV_LANE_BYTES])
      );
    end
  endgenerate

  // Step information down the multiply pipeline
  localparam integer M_LAST_BIT = 0;
  localparam integer M_BE_LSB = M_LAST_BIT + 1;
  localparam integer M_SLICE_LSB = M_BE_LSB + BV_SLICE_BYTES;
  localparam integer M_TAG_LSB = M_SLICE_LSB + BV_SLICE_IDX_W;
  localparam integer M_VALID_BIT = M_TAG_LSB + BV_TAG_W;
  localparam integer META_W = M_VALID_BIT + 1;

  reg [META_W-1:0] meta[0:PIPE_DEPTH-1];
  reg [META_W-1:0] div_meta;
  wire i_div = iss_div;
  wire [BV_SLICE_IDX_W-1:0] i_slice = {iss_vd, 1'b0} + {2'd0, i_k};
  wire [META_W-1:0] meta_in = {i_fire & ~i_div, i_tag, i_slice, i_be, i_last};

  always @(posedge clk or negedge rst_n) begin : meta_pipe
    integer s;
    if (!rst_n) begin
      for (s = 0; s < PIPE_DEPTH; s = s + 1) begin
        meta[s] <= {META_W{1'b0}};
      end
      div_meta <= {META_W{1'b0}};
    end else begin
      meta[0] <= meta_in;
      for (s = 1; s < PIPE_DEPTH; s = s + 1) begin
        meta[s] <= meta[s-1];
      end
      if (i_fire & i_div) begin
        div_meta <= meta_in;
      end
    end
  end

  // Divider sequence: load, one step per quotient bit, sign fix, result. The
  // issue stage waits meanwhile, so the operand registers stay put and the
  // result never meets a multiply result at the write buffer.
  reg div_load;
  reg div_run;
  reg div_fix;
  reg div_done;
  reg [6:0] div_count;
  wire [BV_SLICE_W-1:0] div_res;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_busy  <= 1'b0;
      div_load  <= 1'b0;
      div_run   <= 1'b0;
      div_fix   <= 1'b0;
      div_done  <= 1'b0;
      div_count <= 7'd0;
    end else begin
      div_load <= i_fire & i_div;
      div_fix  <= div_run & (div_count == 7'd1);
      div_done <= div_fix;
      if (i_fire & i_div) begin
        div_busy <= 1'b1;
      end else if (div_done) begin
        div_busy <= 1'b0;
      end
      if (div_load) begin
        div_run   <= 1'b1;
        div_count <= 7'd8 << lw_s1;
      end else if (div_run) begin
        div_run   <= (div_count != 7'd1);
        div_count <= div_count - 7'd1;
      end
    end
  end

  generate
    for (g = 0; g < BV_LANES; g = g + 1) begin : g_div
      bv_imul_div u_div (
          .clk(clk),
          .div_load(div_load),
          .div_step(div_run),
          .div_fix(div_fix),
          .div_lw(lw_s1),
          .div_sgn(div_sgn_s1),
          .div_rem(div_rem_s1),
          .div_a(opa_s1[g*BV_LANE_W+:BV_LANE_W]),
          .div_b(opb_s1[g*BV_LANE_W+:BV_LANE_W]),
          .div_res(div_res[g*BV_LANE_W+:BV_LANE_W])
      );
    end
  endgenerate

  // Results into the write buffer, vxsat gathered over the micro-op
  wire [META_W-1:0] m_out = div_done ? div_meta : meta[PIPE_DEPTH-1];
  wire m_valid = div_done | m_out[M_VALID_BIT];
  wire [BV_TAG_W-1:0] m_tag = m_out[M_TAG_LSB+:BV_TAG_W];
  wire [BV_SLICE_IDX_W-1:0] m_slice = m_out[M_SLICE_LSB+:BV_SLICE_IDX_W];
  wire [BV_SLICE_BYTES-1:0] m_be = m_out[M_BE_LSB+:BV_SLICE_BYTES];
  wire m_last = m_out[M_LAST_BIT];
  wire [BV_SLICE_W-1:0] m_data = div_done ? div_res : mul_res_s7;
  wire step_sat = ~div_done & (|(mul_sat_s7 & m_be));
  reg sat_acc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_acc <= 1'b0;
    end else if (m_valid) begin
      sat_acc <= m_last ? 1'b0 : (sat_acc | step_sat);
    end
  end

  // Elastic write buffer, broadcasts and completion
  bv_wr_buf #(
      .DEPTH (WBUF_DEPTH),
      .STAT_W(1)
  ) u_wbuf (
      .clk(clk),
      .rst_n(rst_n),
      .wb_reserve(i_fire),
      .wb_room(wb_room),
      .wb_push(m_valid),
      .wb_push_slice(m_slice),
      .wb_push_tag(m_tag),
      .wb_push_data(m_data),
      .wb_push_be(m_be),
      .wb_push_last(m_last),
      .wb_push_stat(sat_acc | step_sat),
      .wb_push_nowr(1'b0),
      .wrp_tag(imul_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
      .wr_valid(imul_wr_valid),
      .wr_slice(imul_wr_slice),
      .wr_tag(imul_wr_tag),
      .wr_data(imul_wr_data),
      .wr_be(imul_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .wrb_valid(imul_wrb_valid),
      .wrb_tag(imul_wrb_tag),
      .wrb_slices(imul_wrb_slices),
      .cmp_valid(imul_cmp_valid),
      .cmp_tag(imul_cmp_tag),
      .cmp_stat(imul_cmp_vxsat)
  );

endmodule
