// Integer and fixed-point unit: four 64-bit lanes behind a two-entry micro-op queue
//
// Three requesters fetch vs1, vs2 and the old mask destination into their own
// queues under the sequencer's read permissions. The issue stage takes one step
// a cycle (the elements of one destination slice, or of one wide source slice
// when narrowing), extends narrow sources, applies v0, vstart and vl, and starts
// the two-stage lanes. Results pass a narrowing pack or a mask assembly into an
// elastic write buffer that holds every result until the register file grants it.
module bv_ialu #(
    parameter integer UOP_W = 330
) (
    clk,
    rst_n,
    seq_ialu_valid,
    ialu_ready,
    seq_alu_uop,
    seq_alu_tag,
    ialu_rdp_tag,
    seq_rdp_ok,
    ialu_wrp_tag,
    seq_wrp_ok,
    ialu_rd_valid,
    ialu_rd_mask_en,
    ialu_rd_slice,
    ialu_rd_tag,
    ialu_rd_mask_idx,
    vrf_rd_grant,
    vrf_rd_valid,
    vrf_rd_data,
    vrf_rd_mask,
    ialu_wr_valid,
    ialu_wr_slice,
    ialu_wr_tag,
    ialu_wr_data,
    ialu_wr_be,
    vrf_wr_grant,
    ialu_rdb_valid,
    ialu_rdb_tag,
    ialu_rdb_slices,
    ialu_wrb_valid,
    ialu_wrb_tag,
    ialu_wrb_slices,
    ialu_cmp_valid,
    ialu_cmp_tag,
    ialu_cmp_vxsat
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ialu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NREQ = 3;
  localparam integer REQ_VS1 = 0;
  localparam integer REQ_VS2 = 1;
  localparam integer REQ_VD = 2;
  localparam integer WBUF_DEPTH = 8;
  localparam integer STEP_W = 4;
  localparam integer COUNT_W = 3;
  localparam integer ELEM_OFF_W = 5;
  localparam integer MASK_PAD = BV_SLICE_W - BV_SLICE_BYTES;

  input wire clk;
  input wire rst_n;

  // Launch
  input wire seq_ialu_valid;
  output wire ialu_ready;
  input wire [UOP_W-1:0] seq_alu_uop;
  input wire [BV_TAG_W-1:0] seq_alu_tag;

  // Permissions of the tags named, one row per requester
  output wire [NREQ*BV_TAG_W-1:0] ialu_rdp_tag;
  input wire [NREQ*BV_NUM_SLICES-1:0] seq_rdp_ok;
  output wire [BV_TAG_W-1:0] ialu_wrp_tag;
  input wire [BV_NUM_SLICES-1:0] seq_wrp_ok;

  // Register file reads: vs1, vs2, vd
  output wire [NREQ-1:0] ialu_rd_valid;
  output wire [NREQ-1:0] ialu_rd_mask_en;
  output wire [NREQ*BV_SLICE_IDX_W-1:0] ialu_rd_slice;
  output wire [NREQ*BV_TAG_W-1:0] ialu_rd_tag;
  output wire [NREQ*BV_ELEM_IDX_W-1:0] ialu_rd_mask_idx;
  input wire [NREQ-1:0] vrf_rd_grant;
  input wire [NREQ-1:0] vrf_rd_valid;
  input wire [NREQ*BV_SLICE_W-1:0] vrf_rd_data;
  input wire [NREQ*BV_MASK_BITS_W-1:0] vrf_rd_mask;

  // Register file write
  output wire ialu_wr_valid;
  output wire [BV_SLICE_IDX_W-1:0] ialu_wr_slice;
  output wire [BV_TAG_W-1:0] ialu_wr_tag;
  output wire [BV_SLICE_W-1:0] ialu_wr_data;
  output wire [BV_SLICE_BYTES-1:0] ialu_wr_be;
  input wire vrf_wr_grant;

  // Broadcasts and completion
  output wire ialu_rdb_valid;
  output wire [BV_TAG_W-1:0] ialu_rdb_tag;
  output wire [BV_NUM_SLICES-1:0] ialu_rdb_slices;
  output wire ialu_wrb_valid;
  output wire [BV_TAG_W-1:0] ialu_wrb_tag;
  output wire [BV_NUM_SLICES-1:0] ialu_wrb_slices;
  output wire ialu_cmp_valid;
  output wire [BV_TAG_W-1:0] ialu_cmp_tag;
  output wire ialu_cmp_vxsat;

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
  wire [BV_VXRM_W-1:0] uop_vxrm = seq_alu_uop[BV_UOP_VXRM_LSB+:BV_VXRM_W];
  wire [BV_XLEN-1:0] uop_scalar = seq_alu_uop[BV_UOP_SCALAR_LSB+:BV_XLEN];

  // Decode
  wire [IALU_CTL_W-1:0] dec_ctl;
  wire [BV_SEW_W-1:0] dec_lw;
  wire [IALU_RATIO_W-1:0] dec_ratio_a;
  wire dec_ratio_b;
  wire dec_sgn_a;
  wire dec_sgn_b;
  wire dec_narrow;
  wire dec_mask_dst;
  wire dec_v0_data;

  bv_ialu_decode u_decode (
      .op(uop_op),
      .sew(uop_sew),
      .vd_wide(uop_vd_wide),
      .vs2_wide(uop_vs2_wide),
      .vm(uop_vm),
      .vxrm(uop_vxrm),
      .ctl(dec_ctl),
      .lw(dec_lw),
      .ratio_a(dec_ratio_a),
      .ratio_b(dec_ratio_b),
      .sgn_a(dec_sgn_a),
      .sgn_b(dec_sgn_b),
      .narrow_out(dec_narrow),
      .mask_dst(dec_mask_dst),
      .v0_data(dec_v0_data)
  );

  // Scalar operand at SEW, extended to the step width and repeated across a lane
  reg [BV_XLEN-1:0] dec_scalar;

  always @(*) begin
    case ({
      uop_sew, dec_ratio_b
    })
      {BV_SEW_8, 1'b0} : dec_scalar = {8{uop_scalar[7:0]}};
      {BV_SEW_8, 1'b1} : dec_scalar = {4{{8{dec_sgn_b & uop_scalar[7]}}, uop_scalar[7:0]}};
      {BV_SEW_16, 1'b0} : dec_scalar = {4{uop_scalar[15:0]}};
      {BV_SEW_16, 1'b1} : dec_scalar = {2{{16{dec_sgn_b & uop_scalar[15]}}, uop_scalar[15:0]}};
      {BV_SEW_32, 1'b0} : dec_scalar = {2{uop_scalar[31:0]}};
      {BV_SEW_32, 1'b1} : dec_scalar = {{32{dec_sgn_b & uop_scalar[31]}}, uop_scalar[31:0]};
      default: dec_scalar = uop_scalar;
    endcase
  end

  // First and last step, and the slice range of every operand
  wire [2:0] dec_step_shift = 3'd5 - {1'b0, dec_lw};
  wire [9:0] dec_vl_last = uop_vl - 10'd1;
  // A legal group has at most 16 steps, so the upper bits of the step index are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] dec_k0_full = {1'b0, uop_vstart} >> dec_step_shift;
  wire [9:0] dec_kn_full = dec_vl_last >> dec_step_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] dec_k0 = dec_k0_full[3:0];
  wire [3:0] dec_kn = dec_kn_full[3:0];

  wire [5:0] dec_vs1_first = {uop_vs1, 1'b0} + {2'd0, dec_k0 >> dec_ratio_b};
  wire [5:0] dec_vs1_last = {uop_vs1, 1'b0} + {2'd0, dec_kn >> dec_ratio_b};
  wire [5:0] dec_vs2_first = {uop_vs2, 1'b0} + {2'd0, dec_k0 >> dec_ratio_a};
  wire [5:0] dec_vs2_last = {uop_vs2, 1'b0} + {2'd0, dec_kn >> dec_ratio_a};
  wire [5:0] dec_vd_first = {uop_vd, 1'b0} + {5'd0, uop_vstart[8]};
  wire [5:0] dec_vd_last = {uop_vd, 1'b0} + {5'd0, dec_vl_last[8]};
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
  localparam integer ISS_W = IALU_CTL_W + BV_SEW_W + IALU_RATIO_W + BV_XLEN + BV_VREG_IDX_W
      + 2 * ELEM_OFF_W + 10;

  wire [ISS_W-1:0] iss_data;
  wire [IALU_CTL_W-1:0] iss_ctl;
  wire [BV_SEW_W-1:0] iss_lw;
  wire [IALU_RATIO_W-1:0] iss_ratio_a;
  wire iss_ratio_b;
  wire iss_sgn_a;
  wire iss_sgn_b;
  wire iss_narrow;
  wire iss_mask_dst;
  wire iss_v0_data;
  wire iss_vm;
  wire iss_vs1_en;
  wire iss_vs2_en;
  wire iss_scalar_en;
  wire [BV_XLEN-1:0] iss_scalar;
  wire [BV_VREG_IDX_W-1:0] iss_vd;
  wire [ELEM_OFF_W-1:0] iss_vl_last;
  wire [ELEM_OFF_W-1:0] iss_vstart;

  assign {
    iss_ctl,
    iss_lw,
    iss_ratio_a,
    iss_ratio_b,
    iss_sgn_a,
    iss_sgn_b,
    iss_narrow,
    iss_mask_dst,
    iss_v0_data,
    iss_vm,
    iss_vs1_en,
    iss_vs2_en,
    iss_scalar_en,
    iss_scalar,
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
      .launch_valid(seq_ialu_valid),
      .launch_ready(ialu_ready),
      .launch_ptr(q_wr_ptr),
      .launch_tag(seq_alu_tag),
      .launch_rdset({BV_NUM_SLICES{1'b0}}),
      .launch_pass_last(4'd0),
      .launch_repeat({NREQ{1'b0}}),
      .launch_need({uop_vd_rd, uop_vs2_en, uop_vs1_en}),
      .launch_first({dec_vd_first, dec_vs2_first, dec_vs1_first}),
      .launch_last({dec_vd_last, dec_vs2_last, dec_vs1_last}),
      .launch_base({3{uop_vs2, 1'b0}}),
      .launch_mask_shift({3'd0, 3'd5 - {1'b0, dec_lw - dec_ratio_a}, 3'd0}),
      .launch_mask_en(~uop_vm),
      .launch_v0_set(dec_v0_set),
      .launch_step_first(dec_k0),
      .launch_data({
        dec_ctl,
        dec_lw,
        dec_ratio_a,
        dec_ratio_b,
        dec_sgn_a,
        dec_sgn_b,
        dec_narrow,
        dec_mask_dst,
        dec_v0_data,
        uop_vm,
        uop_vs1_en,
        uop_vs2_en,
        uop_scalar_en,
        dec_scalar,
        uop_vd,
        dec_vl_last[ELEM_OFF_W-1:0],
        uop_vstart[ELEM_OFF_W-1:0]
      }),
      .launch_step_last(dec_kn),
      .rdp_tag(ialu_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .rd_valid(ialu_rd_valid),
      .rd_mask_en(ialu_rd_mask_en),
      .rd_slice(ialu_rd_slice),
      .rd_tag(ialu_rd_tag),
      .rd_mask_idx(ialu_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .opq_pop(opq_pop),
      .opq_data(opq_data_flat),
      .opq_mask(opq_mask_flat),
      .opq_count(opq_count_flat),
      .rdb_valid(ialu_rdb_valid),
      .rdb_tag(ialu_rdb_tag),
      .rdb_slices(ialu_rdb_slices),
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
  reg [2:0] mwr_pend;
  wire wb_room;

  wire [BV_SEW_W-1:0] i_lw = iss_lw;
  wire [IALU_RATIO_W-1:0] i_ratio_a = iss_ratio_a;
  wire i_ratio_b = iss_ratio_b;
  wire i_narrow = iss_narrow;
  wire i_mask = iss_mask_dst;
  wire [IALU_PART_W-1:0] i_amask = (3'd1 << i_ratio_a) - 3'd1;
  wire [IALU_PART_W-1:0] i_part_a = i_k[IALU_PART_W-1:0] & i_amask;
  wire i_part_b = i_k[0] & i_ratio_b;
  wire [8:0] i_ebase = {5'd0, i_k} << (3'd5 - {1'b0, i_lw});
  wire i_mask_wr = i_last | (i_lw == BV_SEW_8 && i_k == 4'd7);
  wire i_write = i_mask ? i_mask_wr : (i_narrow ? (i_k[0] | i_last) : 1'b1);
  wire need_vs1 = iss_vs1_en;
  wire need_vs2 = iss_vs2_en;
  wire vd_ok = ~(i_mask & i_mask_wr) | (opq_count[REQ_VD] > mwr_pend);
  assign i_fire = i_valid & (~need_vs1 | (opq_count[REQ_VS1] != 3'd0)) &
      (~need_vs2 | (opq_count[REQ_VS2] != 3'd0)) & vd_ok & (~i_write | wb_room);

  assign opq_pop[REQ_VS1] = i_fire & need_vs1 & (~i_ratio_b | i_k[0] | i_last);
  assign opq_pop[REQ_VS2] = i_fire & need_vs2 & ((i_part_a == i_amask) | i_last);

  // Element activity from v0, vstart and vl
  wire [4:0] i_nmask = 5'd31 >> i_lw;
  wire [4:0] i_lo = i_first ? (iss_vstart & i_nmask) : 5'd0;
  wire [4:0] i_hi = i_last ? (iss_vl_last & i_nmask) : i_nmask;
  wire [BV_MASK_BITS_W-1:0] i_mbits =
      opq_mask[REQ_VS2] >> ({2'd0, i_part_a} << (3'd5 - {1'b0, i_lw}));
  reg [BV_SLICE_BYTES-1:0] i_wen;
  reg [BV_SLICE_BYTES-1:0] i_vbit_b;
  reg [BV_SLICE_BYTES-1:0] i_wen_b;
  reg [BV_SLICE_BYTES-1:0] i_be;

  always @(*) begin : act_form
    integer j;
    reg [4:0] elem;
    for (j = 0; j < BV_SLICE_BYTES; j = j + 1) begin
      i_wen[j] = (j[4:0] >= i_lo) && (j[4:0] <= i_hi) && (iss_v0_data | iss_vm | i_mbits[j]);
    end
    for (j = 0; j < BV_SLICE_BYTES; j = j + 1) begin
      elem = j[4:0] >> i_lw;
      i_vbit_b[j] = i_mbits[elem];
      i_wen_b[j] = i_wen[elem];
      if (i_narrow) begin
        elem = {1'b0, j[3:0]} >> (i_lw - 2'd1);
        i_be[j] = (j[4] == i_k[0]) & i_wen[elem];
      end else begin
        i_be[j] = i_wen_b[j];
      end
    end
  end

  // Operand routing
  wire [BV_SLICE_W-1:0] route_a;
  wire [BV_SLICE_W-1:0] route_b;

  bv_ialu_route u_route_a (
      .slice(opq_data[REQ_VS2]),
      .ratio(i_ratio_a),
      .part(i_part_a),
      .lw(i_lw),
      .sgn(iss_sgn_a),
      .lanes(route_a)
  );

  bv_ialu_route u_route_b (
      .slice(opq_data[REQ_VS1]),
      .ratio({{(IALU_RATIO_W - 1) {1'b0}}, i_ratio_b}),
      .part({{(IALU_PART_W - 1) {1'b0}}, i_part_b}),
      .lw(i_lw),
      .sgn(iss_sgn_b),
      .lanes(route_b)
  );

  // Operand registers
  reg [BV_SLICE_W-1:0] opa_s1;
  reg [BV_SLICE_W-1:0] opb_s1;
  reg [BV_SLICE_BYTES-1:0] vbit_s1;
  reg [IALU_CTL_W-1:0] ctl_s1;

  always @(posedge clk) begin
    if (i_fire) begin
      opa_s1  <= route_a;
      opb_s1  <= iss_scalar_en ? {BV_LANES{iss_scalar}} : route_b;
      vbit_s1 <= i_vbit_b;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s1 <= {IALU_CTL_W{1'b0}};
    end else if (i_fire) begin
      ctl_s1 <= iss_ctl;
    end
  end

  // Lanes
  wire [BV_SLICE_W-1:0] res_s3;
  wire [BV_SLICE_BYTES-1:0] bits_s3;
  wire [BV_SLICE_BYTES-1:0] sat_s3;

  generate
    for (g = 0; g < BV_LANES; g = g + 1) begin : g_lane
      bv_ialu_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .lane_a_s1(opa_s1[g*BV_LANE_W+:BV_LANE_W]),
          .lane_b_s1(opb_s1[g*BV_LANE_W+:BV_LANE_W]),
          .lane_vbit_s1(vbit_s1[g*BV_LANE_BYTES+:BV_LANE_BYTES]),
          .lane_ctl_s1(ctl_s1),
          .lane_res_s3(res_s3[g*BV_LANE_W+:BV_LANE_W]),
          .lane_bits_s3(bits_s3[g*BV_LANE_BYTES+:BV_LANE_BYTES]),
          .lane_sat_s3(sat_s3[g*BV_LANE_BYTES+:BV_LANE_BYTES])
      );
    end
  endgenerate

  // Step information down the pipeline
  localparam integer PIPE_DEPTH = 3;
  localparam integer EBASE_W = 8;
  localparam integer M_LW_LSB = 0;
  localparam integer M_EBASE_LSB = M_LW_LSB + BV_SEW_W;
  localparam integer M_MASK_BIT = M_EBASE_LSB + EBASE_W;
  localparam integer M_HALF_BIT = M_MASK_BIT + 1;
  localparam integer M_NARROW_BIT = M_HALF_BIT + 1;
  localparam integer M_LAST_BIT = M_NARROW_BIT + 1;
  localparam integer M_WRITE_BIT = M_LAST_BIT + 1;
  localparam integer M_WEN_LSB = M_WRITE_BIT + 1;
  localparam integer M_BE_LSB = M_WEN_LSB + BV_SLICE_BYTES;
  localparam integer M_SLICE_LSB = M_BE_LSB + BV_SLICE_BYTES;
  localparam integer M_TAG_LSB = M_SLICE_LSB + BV_SLICE_IDX_W;
  localparam integer M_VALID_BIT = M_TAG_LSB + BV_TAG_W;
  localparam integer META_W = M_VALID_BIT + 1;

  reg [META_W-1:0] meta[0:PIPE_DEPTH-1];
  wire [BV_SLICE_IDX_W-1:0] i_slice = {iss_vd, 1'b0} + (i_mask ? {5'd0, i_ebase[8]} :
      (i_narrow ? {3'd0, i_k[3:1]} : {2'd0, i_k}));
  wire [META_W-1:0] meta_in = {
    i_fire,
    i_tag,
    i_slice,
    i_be,
    i_wen,
    i_write,
    i_last,
    i_narrow,
    i_k[0],
    i_mask,
    i_ebase[7:0],
    i_lw
  };

  always @(posedge clk or negedge rst_n) begin : meta_pipe
    integer s;
    if (!rst_n) begin
      for (s = 0; s < PIPE_DEPTH; s = s + 1) begin
        meta[s] <= {META_W{1'b0}};
      end
    end else begin
      meta[0] <= meta_in;
      for (s = 1; s < PIPE_DEPTH; s = s + 1) begin
        meta[s] <= meta[s-1];
      end
    end
  end

  wire [META_W-1:0] m3 = meta[PIPE_DEPTH-1];
  wire m_valid = m3[M_VALID_BIT];
  wire [BV_TAG_W-1:0] m_tag = m3[M_TAG_LSB+:BV_TAG_W];
  wire [BV_SLICE_IDX_W-1:0] m_slice = m3[M_SLICE_LSB+:BV_SLICE_IDX_W];
  wire [BV_SLICE_BYTES-1:0] m_be = m3[M_BE_LSB+:BV_SLICE_BYTES];
  wire [BV_SLICE_BYTES-1:0] m_wen = m3[M_WEN_LSB+:BV_SLICE_BYTES];
  wire m_write = m3[M_WRITE_BIT];
  wire m_last = m3[M_LAST_BIT];
  wire m_narrow = m3[M_NARROW_BIT];
  wire m_half = m3[M_HALF_BIT];
  wire m_mask = m3[M_MASK_BIT];
  wire [EBASE_W-1:0] m_ebase = m3[M_EBASE_LSB+:EBASE_W];
  wire [BV_SEW_W-1:0] m_lw = m3[M_LW_LSB+:BV_SEW_W];

  // Narrowing pack, mask assembly and vxsat
  reg [BV_SLICE_W-1:0] pack_data;
  reg [BV_SLICE_W-1:0] asm_data;
  reg [BV_SLICE_BYTES-1:0] asm_be;
  reg [BV_SLICE_W-1:0] mask_bits;
  reg [BV_SLICE_W-1:0] mask_en;
  reg [BV_SLICE_W-1:0] mask_bits_next;
  reg [BV_SLICE_W-1:0] mask_en_next;
  reg [BV_SLICE_BYTES-1:0] step_bits;
  reg [BV_SLICE_BYTES-1:0] wen_b;
  reg sat_acc;
  reg [BV_SLICE_W-1:0] out_data;
  reg [BV_SLICE_BYTES-1:0] out_be;
  wire step_sat = |(sat_s3 & wen_b);

  always @(*) begin : out_form
    integer j;
    reg [4:0] at;
    pack_data = {BV_SLICE_W{1'b0}};
    case (m_lw)
      BV_SEW_64: begin
        for (j = 0; j < 4; j = j + 1) begin
          pack_data[{1'b0, m_half, j[1:0]}*32+:32] = res_s3[j*64+:32];
        end
      end
      BV_SEW_32: begin
        for (j = 0; j < 8; j = j + 1) begin
          pack_data[{m_half, j[2:0]}*16+:16] = res_s3[j*32+:16];
        end
      end
      default: begin
        for (j = 0; j < 16; j = j + 1) begin
          pack_data[{m_half, j[3:0]}*8+:8] = res_s3[j*16+:8];
        end
      end
    endcase
    for (j = 0; j < BV_SLICE_BYTES; j = j + 1) begin
      wen_b[j] = m_wen[j[4:0]>>m_lw];
      at = j[4:0] << m_lw;
      step_bits[j] = bits_s3[at] & m_wen[j];
    end
    mask_bits_next = (mask_bits & ~({{MASK_PAD{1'b0}}, m_wen} << m_ebase)) |
        ({{MASK_PAD{1'b0}}, step_bits} << m_ebase);
    mask_en_next = mask_en | ({{MASK_PAD{1'b0}}, m_wen} << m_ebase);
    if (m_mask) begin
      out_data = (opq_data[REQ_VD] & ~mask_en_next) | (mask_bits_next & mask_en_next);
      out_be   = {BV_SLICE_BYTES{1'b1}};
    end else if (m_narrow) begin
      for (j = 0; j < BV_SLICE_BYTES; j = j + 1) begin
        out_data[j*8+:8] = asm_be[j] ? asm_data[j*8+:8] : pack_data[j*8+:8];
      end
      out_be = asm_be | m_be;
    end else begin
      out_data = res_s3;
      out_be   = m_be;
    end
  end

  wire res_push = m_valid & m_write;
  assign opq_pop[REQ_VD] = m_valid & m_mask & m_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_be  <= {BV_SLICE_BYTES{1'b0}};
      sat_acc <= 1'b0;
      mask_en <= {BV_SLICE_W{1'b0}};
    end else if (m_valid) begin
      asm_be  <= (m_narrow & ~m_write) ? m_be : {BV_SLICE_BYTES{1'b0}};
      sat_acc <= m_last ? 1'b0 : (sat_acc | step_sat);
      if (m_mask) begin
        mask_en <= m_write ? {BV_SLICE_W{1'b0}} : mask_en_next;
      end
    end
  end

  always @(posedge clk) begin
    if (m_valid) begin
      asm_data <= pack_data;
      if (m_mask) begin
        mask_bits <= mask_bits_next;
      end
    end
  end

  // Elastic write buffer, broadcasts and completion
  bv_wr_buf #(
      .DEPTH (WBUF_DEPTH),
      .STAT_W(1)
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
      .wb_push_stat(sat_acc | step_sat),
      .wb_push_nowr(1'b0),
      .wrp_tag(ialu_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
      .wr_valid(ialu_wr_valid),
      .wr_slice(ialu_wr_slice),
      .wr_tag(ialu_wr_tag),
      .wr_data(ialu_wr_data),
      .wr_be(ialu_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .wrb_valid(ialu_wrb_valid),
      .wrb_tag(ialu_wrb_tag),
      .wrb_slices(ialu_wrb_slices),
      .cmp_valid(ialu_cmp_valid),
      .cmp_tag(ialu_cmp_tag),
      .cmp_stat(ialu_cmp_vxsat)
  );

  // Mask destination writes in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mwr_pend <= 3'd0;
    end else begin
      mwr_pend <= mwr_pend + {2'd0, i_fire & i_mask & i_write} - {2'd0, opq_pop[REQ_VD]};
    end
  end

endmodule
