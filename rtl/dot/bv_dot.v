// Dot-product and transform unit: four four-term FP32 dot trees behind a micro-op queue
//
// Micro-ops wait in a two-entry queue while requester 0 streams vs2 slices and
// requester 1 either streams vs1 slices (vfdot4) or fetches the matrix register into
// the latch that belongs to the queue entry (vftrv4), so the next vftrv4 loads its
// matrix while the current one runs. The issue stage starts one step a cycle: one
// vertex of vftrv4 on all four trees, or one source slice of vfdot4 (two FP32 or four
// FP16/BF16 groups). The results go to bv_dot_wb, which writes each destination
// slice once.
module bv_dot #(
    parameter integer UOP_W = 330
) (
    clk,
    rst_n,
    seq_dot_valid,
    dot_ready,
    seq_alu_uop,
    seq_alu_tag,
    dot_rdp_tag,
    seq_rdp_ok,
    dot_wrp_tag,
    seq_wrp_ok,
    dot_rd_valid,
    dot_rd_mask_en,
    dot_rd_slice,
    dot_rd_tag,
    dot_rd_mask_idx,
    vrf_rd_grant,
    vrf_rd_valid,
    vrf_rd_data,
    vrf_rd_mask,
    dot_wr_valid,
    dot_wr_slice,
    dot_wr_tag,
    dot_wr_data,
    dot_wr_be,
    vrf_wr_grant,
    dot_rdb_valid,
    dot_rdb_tag,
    dot_rdb_slices,
    dot_wrb_valid,
    dot_wrb_tag,
    dot_wrb_slices,
    dot_cmp_valid,
    dot_cmp_tag,
    dot_cmp_fflags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  `include "bv_dot_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NREQ = 2;
  localparam integer REQ_VS2 = 0;
  localparam integer REQ_VS1 = 1;
  localparam integer DEPTH = 6;
  localparam integer STEP_W = 5;
  localparam integer COUNT_W = 3;

  input wire clk;
  input wire rst_n;

  // Launch
  input wire seq_dot_valid;
  output wire dot_ready;
  // The unit takes only its operation, registers, SEW, vl and vstart from the micro-op
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [UOP_W-1:0] seq_alu_uop;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BV_TAG_W-1:0] seq_alu_tag;

  // Permissions of the tags named, one row per requester
  output wire [NREQ*BV_TAG_W-1:0] dot_rdp_tag;
  input wire [NREQ*BV_NUM_SLICES-1:0] seq_rdp_ok;
  output wire [BV_TAG_W-1:0] dot_wrp_tag;
  input wire [BV_NUM_SLICES-1:0] seq_wrp_ok;

  // Register file reads: vs2, vs1
  output wire [NREQ-1:0] dot_rd_valid;
  output wire [NREQ-1:0] dot_rd_mask_en;
  output wire [NREQ*BV_SLICE_IDX_W-1:0] dot_rd_slice;
  output wire [NREQ*BV_TAG_W-1:0] dot_rd_tag;
  output wire [NREQ*BV_ELEM_IDX_W-1:0] dot_rd_mask_idx;
  input wire [NREQ-1:0] vrf_rd_grant;
  input wire [NREQ-1:0] vrf_rd_valid;
  input wire [NREQ*BV_SLICE_W-1:0] vrf_rd_data;
  input wire [NREQ*BV_MASK_BITS_W-1:0] vrf_rd_mask;

  // Register file write
  output wire dot_wr_valid;
  output wire [BV_SLICE_IDX_W-1:0] dot_wr_slice;
  output wire [BV_TAG_W-1:0] dot_wr_tag;
  output wire [BV_SLICE_W-1:0] dot_wr_data;
  output wire [BV_SLICE_BYTES-1:0] dot_wr_be;
  input wire vrf_wr_grant;

  // Broadcasts and completion
  output wire dot_rdb_valid;
  output wire [BV_TAG_W-1:0] dot_rdb_tag;
  output wire [BV_NUM_SLICES-1:0] dot_rdb_slices;
  output wire dot_wrb_valid;
  output wire [BV_TAG_W-1:0] dot_wrb_tag;
  output wire [BV_NUM_SLICES-1:0] dot_wrb_slices;
  output wire dot_cmp_valid;
  output wire [BV_TAG_W-1:0] dot_cmp_tag;
  output wire [BV_FFLAGS_W-1:0] dot_cmp_fflags;

  integer i;
  integer j;
  genvar g;

  // Launch fields
  wire [BV_UOP_OP_W-1:0] uop_op = seq_alu_uop[BV_UOP_OP_LSB+:BV_UOP_OP_W];
  wire [BV_SEW_W-1:0] uop_sew = seq_alu_uop[BV_UOP_SEW_LSB+:BV_SEW_W];
  wire [BV_VREG_IDX_W-1:0] uop_vd = seq_alu_uop[BV_UOP_VD_LSB+:BV_VREG_IDX_W];
  wire [BV_VREG_IDX_W-1:0] uop_vs1 = seq_alu_uop[BV_UOP_VS1_LSB+:BV_VREG_IDX_W];
  wire [BV_VREG_IDX_W-1:0] uop_vs2 = seq_alu_uop[BV_UOP_VS2_LSB+:BV_VREG_IDX_W];
  wire [BV_VL_W-1:0] uop_vl = seq_alu_uop[BV_UOP_VL_LSB+:BV_VL_W];
  wire [BV_VSTART_W-1:0] uop_vstart = seq_alu_uop[BV_UOP_VSTART_LSB+:BV_VSTART_W];

  // Decode: a step covers four results (vftrv4, 16-bit sources) or two (FP32 vfdot4)
  wire dec_trv = (uop_op == BV_DOT_TRV4);
  wire dec_narrow = (BV_HAS_FP16 != 0) && !dec_trv && (uop_sew == BV_SEW_16);
  wire [1:0] dec_fmt = !dec_narrow ? DOT_FMT_FP32 :
      ((uop_op == BV_DOT_DOT4_BF16) ? DOT_FMT_BF16 : DOT_FMT_FP16);
  wire dec_quad = dec_trv | dec_narrow;
  // Legal groups have at most 32 steps, so the upper step bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] dec_vl_last = uop_vl - 10'd1;
  wire [9:0] dec_s0_full = dec_quad ? {3'd0, uop_vstart[8:2]} : {2'd0, uop_vstart[8:1]};
  wire [9:0] dec_sn_full = dec_quad ? {2'd0, dec_vl_last[9:2]} : {1'b0, dec_vl_last[9:1]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] dec_s0 = dec_s0_full[4:0];
  wire [4:0] dec_sn = dec_sn_full[4:0];

  // Source slice offsets: vftrv4 takes two steps a slice
  wire [3:0] dec_src_first = dec_trv ? dec_s0[4:1] : dec_s0[3:0];
  wire [3:0] dec_src_last = dec_trv ? dec_sn[4:1] : dec_sn[3:0];

  // Slice runs: vftrv4 reads the two matrix slices of vs1
  wire [BV_SLICE_IDX_W-1:0] dec_vs2_first = {uop_vs2, 1'b0} + {2'd0, dec_src_first};
  wire [BV_SLICE_IDX_W-1:0] dec_vs2_last = {uop_vs2, 1'b0} + {2'd0, dec_src_last};
  wire [BV_SLICE_IDX_W-1:0] dec_vs1_first =
      {uop_vs1, 1'b0} + (dec_trv ? 6'd0 : {2'd0, dec_src_first});
  wire [BV_SLICE_IDX_W-1:0] dec_vs1_last = {uop_vs1, 1'b0} + (dec_trv ? 6'd1 : {2'd0, dec_src_last});

  // Micro-op queue and operand requesters
  wire launch = seq_dot_valid & dot_ready;
  wire q_wr_ptr;
  wire i_valid;
  wire iss_ptr;
  wire [BV_TAG_W-1:0] i_tag;
  wire [STEP_W-1:0] i_s;
  wire i_last;
  wire i_fire;
  // The first-step flag is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire i_first;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] q_valid;
  wire [1:0] q_issued;
  wire [NREQ-1:0] opq_pop;
  wire [NREQ*BV_SLICE_W-1:0] opq_data_flat;
  // Nothing here reads a mask
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NREQ*BV_MASK_BITS_W-1:0] opq_mask_flat;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NREQ*COUNT_W-1:0] opq_count_flat;

  // Issue-side fields, kept in the queue entry
  localparam integer ISS_W = DOT_FMT_W + BV_VREG_IDX_W + BV_VL_W + BV_VSTART_W + 1;

  wire [ISS_W-1:0] iss_data;
  wire iss_quad;
  wire [DOT_FMT_W-1:0] iss_fmt;
  wire [BV_VREG_IDX_W-1:0] iss_vd;
  wire [BV_VL_W-1:0] iss_vl;
  wire [BV_VSTART_W-1:0] iss_vstart;

  assign {iss_quad, iss_fmt, iss_vd, iss_vl, iss_vstart} = iss_data;

  // Head release and pass runs of the queue, which this unit does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NREQ-1:0] q_head_done;
  wire [NREQ-1:0] q_head_done_now;
  wire [NREQ*4-1:0] q_run_pass;
  wire [NREQ*ISS_W-1:0] q_run_data;
  /* verilator lint_on UNUSEDSIGNAL */

  bv_uop_queue #(
      .NREQ(NREQ),
      .REQ_DEPTH(DEPTH),
      .STEP_W(STEP_W),
      .DATA_W(ISS_W),
      .MASK_REQ(NREQ)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .launch_valid(seq_dot_valid),
      .launch_ready(dot_ready),
      .launch_ptr(q_wr_ptr),
      .launch_tag(seq_alu_tag),
      .launch_rdset({BV_NUM_SLICES{1'b0}}),
      .launch_pass_last(4'd0),
      .launch_repeat({NREQ{1'b0}}),
      .launch_need(2'b11),
      .launch_first({dec_vs1_first, dec_vs2_first}),
      .launch_last({dec_vs1_last, dec_vs2_last}),
      .launch_base({dec_vs1_first, dec_vs2_first}),
      .launch_mask_shift(6'd0),
      .launch_mask_en(1'b0),
      .launch_v0_set(2'b00),
      .launch_step_first(dec_s0),
      .launch_data({dec_quad, dec_fmt, uop_vd, uop_vl, uop_vstart}),
      .launch_step_last(dec_sn),
      .rdp_tag(dot_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .rd_valid(dot_rd_valid),
      .rd_mask_en(dot_rd_mask_en),
      .rd_slice(dot_rd_slice),
      .rd_tag(dot_rd_tag),
      .rd_mask_idx(dot_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .opq_pop(opq_pop),
      .opq_data(opq_data_flat),
      .opq_mask(opq_mask_flat),
      .opq_count(opq_count_flat),
      .rdb_valid(dot_rdb_valid),
      .rdb_tag(dot_rdb_tag),
      .rdb_slices(dot_rdb_slices),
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
      .iss_step(i_s),
      .iss_first(i_first),
      .iss_last(i_last),
      .iss_data(iss_data),
      .entry_valid(q_valid),
      .entry_issued(q_issued)
  );

  // The matrix latch follows the entries at its own pointer
  reg q_trv[0:1];

  always @(posedge clk) begin
    if (launch) begin
      q_trv[q_wr_ptr] <= dec_trv;
    end
  end

  wire [BV_SLICE_W-1:0] opq_data[0:NREQ-1];
  wire [COUNT_W-1:0] opq_count[0:NREQ-1];

  generate
    for (g = 0; g < NREQ; g = g + 1) begin : g_opq
      assign opq_data[g]  = opq_data_flat[g*BV_SLICE_W+:BV_SLICE_W];
      assign opq_count[g] = opq_count_flat[g*COUNT_W+:COUNT_W];
    end
  endgenerate

  // Matrix latches, one per queue entry, filled from requester 1 in queue order
  reg [BV_VLEN-1:0] mat[0:1];
  reg [1:0] q_loaded;
  reg mat_ptr;
  reg mat_half;
  wire mat_pop = q_valid[mat_ptr] & q_trv[mat_ptr] & ~q_loaded[mat_ptr] &
      (opq_count[REQ_VS1] != 3'd0);
  wire mat_skip = q_valid[mat_ptr] & ~q_trv[mat_ptr] & q_issued[mat_ptr];

  always @(posedge clk) begin
    if (mat_pop) begin
      mat[mat_ptr][mat_half*BV_SLICE_W+:BV_SLICE_W] <= opq_data[REQ_VS1];
    end
  end

  // Issue stage
  wire wb_room;

  wire i_trv = q_trv[iss_ptr];
  wire i_quad = iss_quad;
  wire [6:0] i_base = i_quad ? {i_s, 2'd0} : {1'b0, i_s, 1'b0};
  wire i_write = i_last | (i_quad ? i_s[0] : (i_s[1:0] == 2'd3));
  wire i_ops = (opq_count[REQ_VS2] != 3'd0) &
      (i_trv ? q_loaded[iss_ptr] : (opq_count[REQ_VS1] != 3'd0));
  assign i_fire = i_valid & i_ops & (~i_write | wb_room);

  assign opq_pop[REQ_VS2] = i_fire & (~i_trv | i_s[0] | i_last);
  assign opq_pop[REQ_VS1] = (i_fire & ~i_trv) | mat_pop;

  // Results of the step inside vstart and vl
  reg [DOT_TREES-1:0] i_act;
  reg [  BV_VL_W-1:0] elem_idx;

  always @(*) begin
    for (j = 0; j < DOT_TREES; j = j + 1) begin
      elem_idx = {3'd0, i_base} + j[BV_VL_W-1:0];
      i_act[j] = (i_quad || j < 2) && elem_idx >= {1'b0, iss_vstart} && elem_idx < iss_vl;
    end
  end

  // Operand routing: a matrix row against the vertex, or groups of the two sources
  reg [DOT_GROUP_W-1:0] route_a[0:DOT_TREES-1];
  reg [DOT_GROUP_W-1:0] route_b[0:DOT_TREES-1];
  wire [DOT_GROUP_W-1:0] vertex = opq_data[REQ_VS2][i_s[0]*DOT_GROUP_W+:DOT_GROUP_W];

  always @(*) begin
    for (j = 0; j < DOT_TREES; j = j + 1) begin
      if (i_trv) begin
        route_a[j] = mat[iss_ptr][j*DOT_GROUP_W+:DOT_GROUP_W];
        route_b[j] = vertex;
      end else if (i_quad) begin
        for (i = 0; i < 4; i = i + 1) begin
          route_a[j][i*32+:32] = {16'd0, opq_data[REQ_VS2][j*64+i*16+:16]};
          route_b[j][i*32+:32] = {16'd0, opq_data[REQ_VS1][j*64+i*16+:16]};
        end
      end else begin
        route_a[j] = opq_data[REQ_VS2][(j&1)*DOT_GROUP_W+:DOT_GROUP_W];
        route_b[j] = opq_data[REQ_VS1][(j&1)*DOT_GROUP_W+:DOT_GROUP_W];
      end
    end
  end

  // Stage 0 operand registers, loaded only for trees with work
  reg [DOT_GROUP_W-1:0] opa_s0 [0:DOT_TREES-1];
  reg [DOT_GROUP_W-1:0] opb_s0 [0:DOT_TREES-1];
  reg [  DOT_FMT_W-1:0] fmt_s0;
  reg [  DOT_TREES-1:0] act_s0;

  always @(posedge clk) begin
    for (j = 0; j < DOT_TREES; j = j + 1) begin
      if (i_fire && i_act[j]) begin
        opa_s0[j] <= route_a[j];
        opb_s0[j] <= route_b[j];
      end
    end
    if (i_fire) begin
      fmt_s0 <= iss_fmt;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_s0 <= {DOT_TREES{1'b0}};
    end else begin
      act_s0 <= i_fire ? i_act : {DOT_TREES{1'b0}};
    end
  end

  // Trees
  wire [ DOT_ELEM_W-1:0] res_s6  [0:DOT_TREES-1];
  wire [BV_FFLAGS_W-1:0] flags_s6[0:DOT_TREES-1];

  generate
    for (g = 0; g < DOT_TREES; g = g + 1) begin : g_tree
      bv_dot_tree u_tree (
          .clk(clk),
          .rst_n(rst_n),
          .tree_valid_s0(act_s0[g]),
          .tree_fmt_s0(fmt_s0),
          .tree_a_s0(opa_s0[g]),
          .tree_b_s0(opb_s0[g]),
          .tree_res_s6(res_s6[g]),
          .tree_flags_s6(flags_s6[g])
      );
    end
  endgenerate

  // Result assembly, write buffer, write broadcast and completion
  wire [BV_SLICE_IDX_W-1:0] i_slice = {iss_vd, 1'b0} + {2'd0, i_base[6:3]};
  wire [DOT_TREES*DOT_ELEM_W-1:0] res_flat;
  wire [DOT_TREES*BV_FFLAGS_W-1:0] flags_flat;

  generate
    for (g = 0; g < DOT_TREES; g = g + 1) begin : g_flat
      assign res_flat[g*DOT_ELEM_W+:DOT_ELEM_W] = res_s6[g];
      assign flags_flat[g*BV_FFLAGS_W+:BV_FFLAGS_W] = flags_s6[g];
    end
  endgenerate

  bv_dot_wb u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .step_valid(i_fire),
      .step_tag(i_tag),
      .step_slice(i_slice),
      .step_pos(i_base[2:0]),
      .step_act(i_act),
      .step_write(i_write),
      .step_last(i_last),
      .wb_room(wb_room),
      .tree_res_s6(res_flat),
      .tree_flags_s6(flags_flat),
      .dot_wrp_tag(dot_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
      .dot_wr_valid(dot_wr_valid),
      .dot_wr_slice(dot_wr_slice),
      .dot_wr_tag(dot_wr_tag),
      .dot_wr_data(dot_wr_data),
      .dot_wr_be(dot_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .dot_wrb_valid(dot_wrb_valid),
      .dot_wrb_tag(dot_wrb_tag),
      .dot_wrb_slices(dot_wrb_slices),
      .dot_cmp_valid(dot_cmp_valid),
      .dot_cmp_tag(dot_cmp_tag),
      .dot_cmp_fflags(dot_cmp_fflags)
  );

  // Matrix load progress
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_loaded <= 2'b00;
      mat_ptr  <= 1'b0;
      mat_half <= 1'b0;
    end else begin
      if (mat_pop) begin
        mat_half <= ~mat_half;
        if (mat_half) begin
          q_loaded[mat_ptr] <= 1'b1;
          mat_ptr <= ~mat_ptr;
        end
      end else if (mat_skip) begin
        mat_ptr <= ~mat_ptr;
      end
      if (launch) begin
        q_loaded[q_wr_ptr] <= 1'b0;
      end
    end
  end

endmodule
