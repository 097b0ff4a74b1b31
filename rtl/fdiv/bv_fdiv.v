// Divide and square-root unit: one iterative radix-2 divider per lane
//
// Micro-ops wait in a two-entry queue while two requesters fetch vs1 and vs2
// (with the v0 bits) under the sequencer's read permissions. A step covers one
// destination slice: it applies v0, vstart and vl, hands each lane its 64 bits,
// and every lane runs its active elements through its divider one after the
// other. When all four lanes are done the slice enters a two-entry write buffer,
// and the next step may start while the write waits for its permission.
module bv_fdiv #(
    parameter integer UOP_W = 330
) (
    clk,
    rst_n,
    seq_fdiv_valid,
    fdiv_ready,
    seq_alu_uop,
    seq_alu_tag,
    fdiv_rdp_tag,
    seq_rdp_ok,
    fdiv_wrp_tag,
    seq_wrp_ok,
    fdiv_rd_valid,
    fdiv_rd_mask_en,
    fdiv_rd_slice,
    fdiv_rd_tag,
    fdiv_rd_mask_idx,
    vrf_rd_grant,
    vrf_rd_valid,
    vrf_rd_data,
    vrf_rd_mask,
    fdiv_wr_valid,
    fdiv_wr_slice,
    fdiv_wr_tag,
    fdiv_wr_data,
    fdiv_wr_be,
    vrf_wr_grant,
    fdiv_rdb_valid,
    fdiv_rdb_tag,
    fdiv_rdb_slices,
    fdiv_wrb_valid,
    fdiv_wrb_tag,
    fdiv_wrb_slices,
    fdiv_cmp_valid,
    fdiv_cmp_tag,
    fdiv_cmp_fflags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  `include "bv_fdiv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NREQ = 2;
  localparam integer REQ_VS1 = 0;
  localparam integer REQ_VS2 = 1;
  localparam integer WBUF_DEPTH = 2;
  localparam integer STEP_W = 5;
  localparam integer COUNT_W = 3;
  localparam integer SLOTS = BV_LANES * FDIV_LANE_SLOTS;
  localparam integer MW = (BV_HAS_FP64 != 0) ? BV_FP64_FRAC_W + 1 : BV_FP32_FRAC_W + 1;

  input wire clk;
  input wire rst_n;

  // Launch
  input wire seq_fdiv_valid;
  output wire fdiv_ready;
  input wire [UOP_W-1:0] seq_alu_uop;
  input wire [BV_TAG_W-1:0] seq_alu_tag;

  // Permissions of the tags named, one row per requester
  output wire [NREQ*BV_TAG_W-1:0] fdiv_rdp_tag;
  input wire [NREQ*BV_NUM_SLICES-1:0] seq_rdp_ok;
  output wire [BV_TAG_W-1:0] fdiv_wrp_tag;
  input wire [BV_NUM_SLICES-1:0] seq_wrp_ok;

  // Register file reads: vs1, vs2
  output wire [NREQ-1:0] fdiv_rd_valid;
  output wire [NREQ-1:0] fdiv_rd_mask_en;
  output wire [NREQ*BV_SLICE_IDX_W-1:0] fdiv_rd_slice;
  output wire [NREQ*BV_TAG_W-1:0] fdiv_rd_tag;
  output wire [NREQ*BV_ELEM_IDX_W-1:0] fdiv_rd_mask_idx;
  input wire [NREQ-1:0] vrf_rd_grant;
  input wire [NREQ-1:0] vrf_rd_valid;
  input wire [NREQ*BV_SLICE_W-1:0] vrf_rd_data;
  input wire [NREQ*BV_MASK_BITS_W-1:0] vrf_rd_mask;

  // Register file write
  output wire fdiv_wr_valid;
  output wire [BV_SLICE_IDX_W-1:0] fdiv_wr_slice;
  output wire [BV_TAG_W-1:0] fdiv_wr_tag;
  output wire [BV_SLICE_W-1:0] fdiv_wr_data;
  output wire [BV_SLICE_BYTES-1:0] fdiv_wr_be;
  input wire vrf_wr_grant;

  // Broadcasts and completion
  output wire fdiv_rdb_valid;
  output wire [BV_TAG_W-1:0] fdiv_rdb_tag;
  output wire [BV_NUM_SLICES-1:0] fdiv_rdb_slices;
  output wire fdiv_wrb_valid;
  output wire [BV_TAG_W-1:0] fdiv_wrb_tag;
  output wire [BV_NUM_SLICES-1:0] fdiv_wrb_slices;
  output wire fdiv_cmp_valid;
  output wire [BV_TAG_W-1:0] fdiv_cmp_tag;
  output wire [BV_FFLAGS_W-1:0] fdiv_cmp_fflags;

  integer i;
  integer j;

  // Launch fields
  wire [BV_UOP_OP_W-1:0] uop_op = seq_alu_uop[BV_UOP_OP_LSB+:BV_UOP_OP_W];
  wire [BV_SEW_W-1:0] uop_sew = seq_alu_uop[BV_UOP_SEW_LSB+:BV_SEW_W];
  wire [BV_VREG_IDX_W-1:0] uop_vd = seq_alu_uop[BV_UOP_VD_LSB+:BV_VREG_IDX_W];
  wire [BV_VREG_IDX_W-1:0] uop_vs1 = seq_alu_uop[BV_UOP_VS1_LSB+:BV_VREG_IDX_W];
  wire [BV_VREG_IDX_W-1:0] uop_vs2 = seq_alu_uop[BV_UOP_VS2_LSB+:BV_VREG_IDX_W];
  wire uop_vm = seq_alu_uop[BV_UOP_VM_BIT];
  wire uop_vs1_en = seq_alu_uop[BV_UOP_VS1_EN_BIT];
  wire uop_vs2_en = seq_alu_uop[BV_UOP_VS2_EN_BIT];
  wire uop_scalar_en = seq_alu_uop[BV_UOP_SCALAR_EN_BIT];
  wire [BV_VL_W-1:0] uop_vl = seq_alu_uop[BV_UOP_VL_LSB+:BV_VL_W];
  wire [BV_VSTART_W-1:0] uop_vstart = seq_alu_uop[BV_UOP_VSTART_LSB+:BV_VSTART_W];
  wire [BV_RM_W-1:0] uop_frm = seq_alu_uop[BV_UOP_FRM_LSB+:BV_RM_W];
  wire [BV_XLEN-1:0] uop_scalar = seq_alu_uop[BV_UOP_SCALAR_LSB+:BV_XLEN];
  wire [BV_SLICES_PER_REG-1:0] uop_v0_set = seq_alu_uop[BV_UOP_RDSET_LSB+:BV_SLICES_PER_REG];

  // An f-register value that is not NaN-boxed reads as the canonical NaN,
  // then the scalar is copied into every element position of a lane
  wire [BV_FP16_W-1:0] dec_half = (&uop_scalar[BV_XLEN-1:BV_FP16_W]) ?
      uop_scalar[BV_FP16_W-1:0] : BV_FP16_QNAN;
  wire [BV_FP32_W-1:0] dec_word = (&uop_scalar[BV_XLEN-1:BV_FP32_W]) ?
      uop_scalar[BV_FP32_W-1:0] : BV_FP32_QNAN;
  reg [BV_XLEN-1:0] dec_scalar;
  always @(*) begin
    case (uop_sew)
      BV_SEW_16: dec_scalar = {(BV_XLEN / BV_FP16_W) {dec_half}};
      BV_SEW_32: dec_scalar = {(BV_XLEN / BV_FP32_W) {dec_word}};
      default:   dec_scalar = uop_scalar;
    endcase
  end

  // First and last step
  wire [2:0] dec_step_shift = 3'd5 - {1'b0, uop_sew};
  wire [9:0] dec_vl_last = uop_vl - 10'd1;
  // A legal group has at most 16 steps, so the upper bits of the step index are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] dec_k0_full = {1'b0, uop_vstart} >> dec_step_shift;
  wire [9:0] dec_kn_full = dec_vl_last >> dec_step_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] dec_k0 = dec_k0_full[4:0];
  wire [4:0] dec_kn = dec_kn_full[4:0];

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
  wire [2:0] dec_mask_shift = 3'd5 - {1'b0, uop_sew};

  // Issue-side fields, kept in the queue entry
  localparam integer ISS_W = BV_UOP_OP_W + BV_SEW_W + BV_RM_W + BV_XLEN + BV_VREG_IDX_W
      + BV_VL_W + BV_VSTART_W + 4;

  wire [ISS_W-1:0] iss_data;
  wire [BV_UOP_OP_W-1:0] iss_op;
  wire [BV_SEW_W-1:0] iss_sew;
  wire [BV_RM_W-1:0] iss_frm;
  wire iss_vm;
  wire iss_vs1_en;
  wire iss_vs2_en;
  wire iss_scalar_en;
  wire [BV_XLEN-1:0] iss_scalar;
  wire [BV_VREG_IDX_W-1:0] iss_vd;
  wire [BV_VL_W-1:0] iss_vl;
  wire [BV_VSTART_W-1:0] iss_vstart;

  assign {
    iss_op,
    iss_sew,
    iss_frm,
    iss_vm,
    iss_vs1_en,
    iss_vs2_en,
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
      .REQ_DEPTH(2),
      .STEP_W(STEP_W),
      .DATA_W(ISS_W),
      .MASK_REQ(REQ_VS2)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .launch_valid(seq_fdiv_valid),
      .launch_ready(fdiv_ready),
      .launch_ptr(q_wr_ptr),
      .launch_tag(seq_alu_tag),
      .launch_rdset({BV_NUM_SLICES{1'b0}}),
      .launch_pass_last(4'd0),
      .launch_repeat({NREQ{1'b0}}),
      .launch_need({uop_vs2_en, uop_vs1_en}),
      .launch_first({{uop_vs2, 1'b0} + {1'b0, dec_k0}, {uop_vs1, 1'b0} + {1'b0, dec_k0}}),
      .launch_last({{uop_vs2, 1'b0} + {1'b0, dec_kn}, {uop_vs1, 1'b0} + {1'b0, dec_kn}}),
      .launch_base({uop_vs2, 1'b0, uop_vs1, 1'b0}),
      .launch_mask_shift({dec_mask_shift, dec_mask_shift}),
      .launch_mask_en(~uop_vm),
      .launch_v0_set(uop_vm ? 2'd0 : uop_v0_set),
      .launch_step_first(dec_k0),
      .launch_data({
        uop_op,
        uop_sew,
        uop_frm,
        uop_vm,
        uop_vs1_en,
        uop_vs2_en,
        uop_scalar_en,
        dec_scalar,
        uop_vd,
        uop_vl,
        uop_vstart
      }),
      .launch_step_last(dec_kn),
      .rdp_tag(fdiv_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .rd_valid(fdiv_rd_valid),
      .rd_mask_en(fdiv_rd_mask_en),
      .rd_slice(fdiv_rd_slice),
      .rd_tag(fdiv_rd_tag),
      .rd_mask_idx(fdiv_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .opq_pop(opq_pop),
      .opq_data(opq_data_flat),
      .opq_mask(opq_mask_flat),
      .opq_count(opq_count_flat),
      .rdb_valid(fdiv_rdb_valid),
      .rdb_tag(fdiv_rdb_tag),
      .rdb_slices(fdiv_rdb_slices),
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

  // Issue of one step
  wire wb_room;
  reg step_busy;
  reg step_new;
  wire [BV_LANES-1:0] lane_busy;
  wire step_done = step_busy & ~step_new & (lane_busy == {BV_LANES{1'b0}});

  wire [BV_SEW_W-1:0] i_sew = iss_sew;
  wire need_vs1 = iss_vs1_en;
  wire need_vs2 = iss_vs2_en;
  assign i_fire = i_valid & (~need_vs1 | (opq_count[REQ_VS1] != 3'd0)) &
      (~need_vs2 | (opq_count[REQ_VS2] != 3'd0)) & (~step_busy | step_done) & wb_room;

  assign opq_pop[REQ_VS1] = i_fire & need_vs1;
  assign opq_pop[REQ_VS2] = i_fire & need_vs2;

  // Element activity from v0, vstart and vl
  reg [         SLOTS-1:0] slot_act;
  reg [BV_SLICE_BYTES-1:0] i_be;
  reg [       BV_VL_W-1:0] elem_idx;
  reg [               4:0] n_elem;
  reg [               3:0] ebytes;
  reg                      act;
  reg [               8:0] elem_base;
  // Byte positions stay below 32 for legal element counts
  /* verilator lint_off UNUSEDSIGNAL */
  reg [               7:0] byte_pos;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    n_elem = 5'd16 >> (i_sew - 2'd1);
    ebytes = 4'd1 << i_sew;
    elem_base = {i_k, 4'd0} >> (i_sew - 2'd1);
    slot_act = {SLOTS{1'b0}};
    i_be = {BV_SLICE_BYTES{1'b0}};
    for (j = 0; j < SLOTS; j = j + 1) begin
      elem_idx = {1'b0, elem_base} + j[9:0];
      act = (j < n_elem) && (elem_idx >= {1'b0, iss_vstart}) &&
          (elem_idx < iss_vl) && (iss_vm || opq_mask[REQ_VS2][j]);
      // Lane l holds slots 0..3 in bits [l*4 +: 4]
      case (i_sew)
        BV_SEW_64: slot_act[{j[1:0], 2'd0}] = slot_act[{j[1:0], 2'd0}] | (act && j < 4);
        BV_SEW_32: slot_act[{j[2:1], 1'b0, j[0]}] = slot_act[{j[2:1], 1'b0, j[0]}] | act;
        default:   slot_act[j[3:0]] = act;
      endcase
      byte_pos = j[7:0] * {4'd0, ebytes};
      for (i = 0; i < 8; i = i + 1) begin
        if (i < ebytes && act) begin
          i_be[byte_pos[4:0]+i[4:0]] = 1'b1;
        end
      end
    end
  end

  // Operand routing: DIV is vs2 / (vs1 or scalar), RDIV is scalar / vs2
  wire i_rdiv = (iss_op == BV_FDIV_RDIV);
  wire [BV_SLICE_W-1:0] scalar_slice = {BV_LANES{iss_scalar}};
  wire [BV_SLICE_W-1:0] dividend = i_rdiv ? scalar_slice : opq_data[REQ_VS2];
  wire [BV_SLICE_W-1:0] divisor = i_rdiv ? opq_data[REQ_VS2] :
      (iss_scalar_en ? scalar_slice : opq_data[REQ_VS1]);

  // Step registers
  reg [BV_TAG_W-1:0] step_tag;
  reg [BV_SLICE_IDX_W-1:0] step_slice;
  reg [BV_SLICE_BYTES-1:0] step_be;
  reg step_last;
  reg [BV_FFLAGS_W-1:0] flag_acc;
  wire [BV_SLICE_W-1:0] step_res;
  wire [BV_FFLAGS_W-1:0] step_flags_lane[0:BV_LANES-1];
  wire [BV_FFLAGS_W-1:0] step_flags = step_flags_lane[0] | step_flags_lane[1] | step_flags_lane[2] |
      step_flags_lane[3];

  always @(posedge clk) begin
    if (i_fire) begin
      step_tag <= i_tag;
      step_slice <= {iss_vd, 1'b0} + {1'b0, i_k};
      step_be <= i_be;
      step_last <= i_last;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_busy <= 1'b0;
      step_new  <= 1'b0;
      flag_acc  <= {BV_FFLAGS_W{1'b0}};
    end else begin
      step_new <= i_fire;
      if (i_fire) begin
        step_busy <= 1'b1;
      end else if (step_done) begin
        step_busy <= 1'b0;
      end
      if (step_done) begin
        flag_acc <= step_last ? {BV_FFLAGS_W{1'b0}} : (flag_acc | step_flags);
      end
    end
  end

  // Lanes
  generate
    for (g = 0; g < BV_LANES; g = g + 1) begin : g_lane
      bv_fdiv_lane #(
          .MW(MW),
          .HAS_FP64(BV_HAS_FP64),
          .HAS_FP16(BV_HAS_FP16)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .lane_start(i_fire),
          .lane_fmt(i_sew),
          .lane_sqrt(iss_op == BV_FDIV_SQRT),
          .lane_rm(iss_frm),
          .lane_a(dividend[g*BV_LANE_W+:BV_LANE_W]),
          .lane_b(divisor[g*BV_LANE_W+:BV_LANE_W]),
          .lane_act(slot_act[g*FDIV_LANE_SLOTS+:FDIV_LANE_SLOTS]),
          .lane_busy(lane_busy[g]),
          .lane_res(step_res[g*BV_LANE_W+:BV_LANE_W]),
          .lane_flags(step_flags_lane[g])
      );
    end
  endgenerate

  // Write buffer, broadcasts and completion
  bv_wr_buf #(
      .DEPTH (WBUF_DEPTH),
      .STAT_W(BV_FFLAGS_W)
  ) u_wbuf (
      .clk(clk),
      .rst_n(rst_n),
      .wb_reserve(i_fire),
      .wb_room(wb_room),
      .wb_push(step_done),
      .wb_push_slice(step_slice),
      .wb_push_tag(step_tag),
      .wb_push_data(step_res),
      .wb_push_be(step_be),
      .wb_push_last(step_last),
      .wb_push_stat(flag_acc | step_flags),
      .wb_push_nowr(1'b0),
      .wrp_tag(fdiv_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
      .wr_valid(fdiv_wr_valid),
      .wr_slice(fdiv_wr_slice),
      .wr_tag(fdiv_wr_tag),
      .wr_data(fdiv_wr_data),
      .wr_be(fdiv_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .wrb_valid(fdiv_wrb_valid),
      .wrb_tag(fdiv_wrb_tag),
      .wrb_slices(fdiv_wrb_slices),
      .cmp_valid(fdiv_cmp_valid),
      .cmp_tag(fdiv_cmp_tag),
      .cmp_stat(fdiv_cmp_fflags)
  );

endmodule
