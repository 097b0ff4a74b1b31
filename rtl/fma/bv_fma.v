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
    input wire clk,
    input wire rst_n,

    // Launch
    input wire seq_fma_valid,
    output wire fma_ready,
    input wire [UOP_W-1:0] seq_alu_uop,
    input wire [3:0] seq_alu_tag,

    // Permissions
    input wire [16*64-1:0] seq_rd_ok,
    input wire [16*64-1:0] seq_wr_ok,

    // Register file reads: vs1, vs2, vd
    output wire [2:0] fma_rd_valid,
    output wire [2:0] fma_rd_mask_en,
    output wire [3*6-1:0] fma_rd_slice,
    output wire [3*4-1:0] fma_rd_tag,
    output wire [3*9-1:0] fma_rd_mask_idx,
    input wire [2:0] vrf_rd_grant,
    input wire [2:0] vrf_rd_valid,
    input wire [3*256-1:0] vrf_rd_data,
    input wire [3*32-1:0] vrf_rd_mask,

    // Register file write
    output wire fma_wr_valid,
    output wire [5:0] fma_wr_slice,
    output wire [3:0] fma_wr_tag,
    output wire [255:0] fma_wr_data,
    output wire [31:0] fma_wr_be,
    input wire vrf_wr_grant,

    // Broadcasts and completion
    output wire fma_rdb_valid,
    output wire [3:0] fma_rdb_tag,
    output wire [63:0] fma_rdb_slices,
    output reg fma_wrb_valid,
    output reg [3:0] fma_wrb_tag,
    output reg [63:0] fma_wrb_slices,
    output reg fma_cmp_valid,
    output reg [3:0] fma_cmp_tag,
    output reg [4:0] fma_cmp_fflags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_fma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NQ = 2;
  localparam integer NREQ = 3;
  localparam integer REQ_VS1 = 0;
  localparam integer REQ_VS2 = 1;
  localparam integer REQ_VD = 2;
  localparam integer WBUF_DEPTH = 8;
  localparam [3:0] WBUF_LIMIT = 4'd8;
  localparam [1:0] SRC_VS1 = 2'd0;
  localparam [1:0] SRC_VS2 = 2'd1;

  integer i;
  integer j;

  // Launch fields
  wire [5:0] uop_op = seq_alu_uop[BV_UOP_OP_LSB+:BV_UOP_OP_W];
  wire [1:0] uop_sew = seq_alu_uop[BV_UOP_SEW_LSB+:BV_SEW_W];
  wire [4:0] uop_vd = seq_alu_uop[BV_UOP_VD_LSB+:5];
  wire [4:0] uop_vs1 = seq_alu_uop[BV_UOP_VS1_LSB+:5];
  wire [4:0] uop_vs2 = seq_alu_uop[BV_UOP_VS2_LSB+:5];
  wire uop_vm = seq_alu_uop[BV_UOP_VM_BIT];
  wire uop_vd_wide = seq_alu_uop[BV_UOP_VD_WIDE_BIT];
  wire uop_vs2_wide = seq_alu_uop[BV_UOP_VS2_WIDE_BIT];
  wire uop_vs1_en = seq_alu_uop[BV_UOP_VS1_EN_BIT];
  wire uop_vs2_en = seq_alu_uop[BV_UOP_VS2_EN_BIT];
  wire uop_vd_rd = seq_alu_uop[BV_UOP_VD_RD_BIT];
  wire uop_scalar_en = seq_alu_uop[BV_UOP_SCALAR_EN_BIT];
  wire [9:0] uop_vl = seq_alu_uop[BV_UOP_VL_LSB+:BV_VL_W];
  wire [8:0] uop_vstart = seq_alu_uop[BV_UOP_VSTART_LSB+:BV_VSTART_W];
  wire [2:0] uop_frm = seq_alu_uop[BV_UOP_FRM_LSB+:BV_RM_W];
  wire [63:0] uop_scalar = seq_alu_uop[BV_UOP_SCALAR_LSB+:64];
  wire [1:0] uop_v0_set = seq_alu_uop[BV_UOP_RDSET_LSB+:2];

  // Decode
  wire [23:0] dec_ctl;
  wire dec_src_a_vs2;
  wire [1:0] dec_src_b;
  wire [1:0] dec_src_c;
  wire [1:0] dec_lw;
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
  reg [63:0] dec_scalar;
  always @(*) begin
    case (uop_sew)
      BV_SEW_16: dec_scalar = (&uop_scalar[63:16]) ? {48'd0, uop_scalar[15:0]} : 64'h7e00;
      BV_SEW_32: dec_scalar = (&uop_scalar[63:32]) ? {32'd0, uop_scalar[31:0]} : 64'h7fc0_0000;
      default:   dec_scalar = uop_scalar;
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

  // Micro-op queue
  reg q_valid[0:NQ-1];
  reg [3:0] q_tag[0:NQ-1];
  reg [23:0] q_ctl[0:NQ-1];
  reg q_src_a_vs2[0:NQ-1];
  reg [1:0] q_src_b[0:NQ-1];
  reg [1:0] q_src_c[0:NQ-1];
  reg [1:0] q_lw[0:NQ-1];
  reg q_vs1_narrow[0:NQ-1];
  reg q_vs2_narrow[0:NQ-1];
  reg q_narrow_out[0:NQ-1];
  reg q_cmp[0:NQ-1];
  reg q_merge[0:NQ-1];
  reg q_vm[0:NQ-1];
  reg q_vs1_en[0:NQ-1];
  reg q_vs2_en[0:NQ-1];
  reg q_vd_rd[0:NQ-1];
  reg q_scalar_en[0:NQ-1];
  reg [63:0] q_scalar[0:NQ-1];
  reg [4:0] q_vd[0:NQ-1];
  reg [4:0] q_vs1[0:NQ-1];
  reg [4:0] q_vs2[0:NQ-1];
  reg [9:0] q_vl[0:NQ-1];
  reg [8:0] q_vstart[0:NQ-1];
  reg [4:0] q_k0[0:NQ-1];
  reg [4:0] q_kn[0:NQ-1];
  reg [1:0] q_v0_set[0:NQ-1];
  reg q_issued[0:NQ-1];
  reg [NREQ-1:0] q_req_done[0:NQ-1];
  reg q_wr_ptr;
  reg q_head;

  reg out_of_reset;
  wire launch = seq_fma_valid & fma_ready;
  assign fma_ready = out_of_reset & ~(q_valid[0] & q_valid[1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  // Requesters walk the queue in order
  reg req_ptr[0:NREQ-1];
  reg job_valid[0:NREQ-1];
  reg job_need[0:NREQ-1];
  reg [5:0] job_first[0:NREQ-1];
  reg [5:0] job_last[0:NREQ-1];
  reg [5:0] job_base[0:NREQ-1];
  reg [2:0] job_mask_shift[0:NREQ-1];
  reg job_mask_en[0:NREQ-1];
  reg [1:0] job_v0_set[0:NREQ-1];
  reg [3:0] job_tag[0:NREQ-1];
  wire [NREQ-1:0] job_done;
  wire [NREQ-1:0] opq_pop;
  wire [255:0] opq_data[0:NREQ-1];
  wire [31:0] opq_mask[0:NREQ-1];
  wire [2:0] opq_count[0:NREQ-1];

  reg [4:0] jreg;
  reg jnarrow;
  reg p;

  always @(*) begin
    for (i = 0; i < NREQ; i = i + 1) begin
      p = req_ptr[i];
      job_valid[i] = q_valid[p] & ~q_req_done[p][i];
      job_tag[i] = q_tag[p];
      job_mask_en[i] = 1'b0;
      job_v0_set[i] = 2'd0;
      case (i)
        REQ_VS1: begin
          job_need[i] = q_vs1_en[p];
          jreg = q_vs1[p];
          jnarrow = q_vs1_narrow[p];
        end
        REQ_VS2: begin
          job_need[i] = q_vs2_en[p];
          jreg = q_vs2[p];
          jnarrow = q_vs2_narrow[p];
          job_mask_en[i] = ~q_vm[p];
          job_v0_set[i] = q_vm[p] ? 2'd0 : q_v0_set[p];
        end
        default: begin
          job_need[i] = q_vd_rd[p];
          jreg = q_vd[p];
          jnarrow = 1'b0;
        end
      endcase
      job_base[i] = {jreg, 1'b0};
      if (i == REQ_VD && q_cmp[p]) begin
        job_first[i] = {jreg, 1'b0};
        job_last[i]  = {jreg, 1'b0};
      end else begin
        job_first[i] = {jreg, 1'b0} + {1'b0, (jnarrow ? q_k0[p] >> 1 : q_k0[p])};
        job_last[i]  = {jreg, 1'b0} + {1'b0, (jnarrow ? q_kn[p] >> 1 : q_kn[p])};
      end
      job_mask_shift[i] = 3'd5 - {1'b0, (jnarrow ? q_lw[p] - 2'd1 : q_lw[p])};
    end
  end

  genvar g;
  generate
    for (g = 0; g < NREQ; g = g + 1) begin : g_req
      bv_vrf_req #(
          .DEPTH(6)
      ) u_req (
          .clk(clk),
          .rst_n(rst_n),
          .job_valid(job_valid[g]),
          .job_need(job_need[g]),
          .job_first(job_first[g]),
          .job_last(job_last[g]),
          .job_tag(job_tag[g]),
          .job_mask_en(job_mask_en[g]),
          .job_base(job_base[g]),
          .job_mask_shift(job_mask_shift[g]),
          .job_v0_set(job_v0_set[g]),
          .job_done(job_done[g]),
          .seq_rd_ok(seq_rd_ok),
          .req_valid(fma_rd_valid[g]),
          .req_slice(fma_rd_slice[g*6+:6]),
          .req_tag(fma_rd_tag[g*4+:4]),
          .req_mask_en(fma_rd_mask_en[g]),
          .req_mask_idx(fma_rd_mask_idx[g*9+:9]),
          .vrf_grant(vrf_rd_grant[g]),
          .vrf_valid(vrf_rd_valid[g]),
          .vrf_data(vrf_rd_data[g*256+:256]),
          .vrf_mask(vrf_rd_mask[g*32+:32]),
          .opq_pop(opq_pop[g]),
          .opq_data(opq_data[g]),
          .opq_mask(opq_mask[g]),
          .opq_count(opq_count[g])
      );
    end
  endgenerate

  // Read broadcasts at the last use of each slice
  reg [63:0] rem[NREQ][0:NQ-1];
  reg [63:0] rem_next[NREQ][0:NQ-1];
  reg [63:0] v0_rem[0:NQ-1];
  reg [63:0] v0_rem_next[0:NQ-1];
  reg [63:0] rdb_pend[0:NQ-1];
  reg [63:0] union_now;
  reg [63:0] union_next;
  reg [63:0] rdb_new[0:NQ-1];
  wire rdb_sel = (rdb_pend[q_head] != 64'd0) ? q_head : ~q_head;
  wire [2:0] rd_grant = fma_rd_valid & vrf_rd_grant;

  function automatic [63:0] range_mask;
    input [5:0] first;
    input [5:0] last;
    begin
      range_mask = ({64{1'b1}} << first) & ({64{1'b1}} >> (6'd63 - last));
    end
  endfunction

  always @(*) begin
    for (j = 0; j < NQ; j = j + 1) begin
      for (i = 0; i < NREQ; i = i + 1) begin
        rem_next[i][j] = rem[i][j];
        if (rd_grant[i] && req_ptr[i] == j[0]) begin
          rem_next[i][j][fma_rd_slice[i*6+:6]] = 1'b0;
        end
      end
      v0_rem_next[j] = v0_rem[j];
      if (job_done[REQ_VS2] && req_ptr[REQ_VS2] == j[0]) begin
        v0_rem_next[j] = 64'd0;
      end
      union_now  = v0_rem[j];
      union_next = v0_rem_next[j];
      for (i = 0; i < NREQ; i = i + 1) begin
        union_now  = union_now | rem[i][j];
        union_next = union_next | rem_next[i][j];
      end
      rdb_new[j] = union_now & ~union_next;
    end
  end

  assign fma_rdb_valid = (rdb_pend[0] != 64'd0) | (rdb_pend[1] != 64'd0);
  assign fma_rdb_tag = q_tag[rdb_sel];
  assign fma_rdb_slices = rdb_pend[rdb_sel];

  // Issue stage
  reg iss_ptr;
  reg iss_started;
  reg [4:0] iss_k_q;
  reg [2:0] cmp_old_pend;
  reg [3:0] wres;

  wire i_valid = q_valid[iss_ptr] & ~q_issued[iss_ptr];
  wire [4:0] i_k = iss_started ? iss_k_q : q_k0[iss_ptr];
  wire i_last = (i_k == q_kn[iss_ptr]);
  wire i_half = i_k[0];
  wire [1:0] i_lw = q_lw[iss_ptr];
  wire i_cmp = q_cmp[iss_ptr];
  wire i_nout = q_narrow_out[iss_ptr];
  wire i_write = i_cmp ? i_last : (i_nout ? (i_half | i_last) : 1'b1);
  wire need_vs1 = q_vs1_en[iss_ptr];
  wire need_vs2 = q_vs2_en[iss_ptr];
  wire need_vd = q_vd_rd[iss_ptr] & ~i_cmp;
  wire vd_ok = i_cmp ? (~i_last | ({1'b0, opq_count[REQ_VD]} > {1'b0, cmp_old_pend})) :
      (~need_vd | (opq_count[REQ_VD] != 3'd0 && cmp_old_pend == 3'd0));
  wire i_fire = i_valid & (~need_vs1 | (opq_count[REQ_VS1] != 3'd0)) &
      (~need_vs2 | (opq_count[REQ_VS2] != 3'd0)) & vd_ok & (~i_write | (wres < WBUF_LIMIT));

  assign opq_pop[REQ_VS1] = i_fire & need_vs1 & (~q_vs1_narrow[iss_ptr] | i_half | i_last);
  assign opq_pop[REQ_VS2] = i_fire & need_vs2 & (~q_vs2_narrow[iss_ptr] | i_half | i_last);

  // Element activity from v0, vstart and vl
  reg [15:0] elem_act;
  reg [15:0] elem_sel;
  reg [15:0] slot_act;
  reg [15:0] slot_sel;
  reg [31:0] i_be;
  reg [31:0] i_mask_bits;
  reg [ 9:0] elem_idx;
  reg [ 4:0] n_elem;
  reg [ 1:0] lane_of;
  reg [ 1:0] slot_of;
  // Byte positions and compare bases stay below 32 and 256 for legal groups
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ 5:0] byte_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ 4:0] ebytes;
  reg [ 8:0] cmp_base;

  always @(*) begin
    n_elem = 5'd16 >> (i_lw - 2'd1);
    ebytes = i_nout ? 5'd1 << (i_lw - 2'd1) : 5'd1 << i_lw;
    i_mask_bits = opq_mask[REQ_VS2];
    if (q_vs2_narrow[iss_ptr] && i_half) begin
      i_mask_bits = i_mask_bits >> n_elem;
    end
    cmp_base = {i_k, 4'd0} >> (i_lw - 2'd1);
    elem_act = 16'd0;
    elem_sel = 16'd0;
    slot_act = 16'd0;
    slot_sel = 16'd0;
    i_be = 32'd0;
    for (j = 0; j < 16; j = j + 1) begin
      elem_idx = {1'b0, cmp_base} + j[9:0];
      if (j < n_elem && elem_idx >= {1'b0, q_vstart[iss_ptr]} && elem_idx < q_vl[iss_ptr]) begin
        elem_sel[j] = q_vm[iss_ptr] | i_mask_bits[j];
        elem_act[j] = q_merge[iss_ptr] | elem_sel[j];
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
  wire [255:0] route_vs1;
  wire [255:0] route_vs2;

  bv_fma_route u_route_vs1 (
      .slice(opq_data[REQ_VS1]),
      .narrow(q_vs1_narrow[iss_ptr]),
      .half(i_half),
      .lw(i_lw),
      .scalar_en(q_scalar_en[iss_ptr]),
      .scalar(q_scalar[iss_ptr]),
      .lanes(route_vs1)
  );

  bv_fma_route u_route_vs2 (
      .slice(opq_data[REQ_VS2]),
      .narrow(q_vs2_narrow[iss_ptr]),
      .half(i_half),
      .lw(i_lw),
      .scalar_en(1'b0),
      .scalar(64'd0),
      .lanes(route_vs2)
  );

  wire [255:0] route_vd = opq_data[REQ_VD];

  function automatic [255:0] pick;
    input [1:0] src;
    input [255:0] vs1;
    input [255:0] vs2;
    input [255:0] vd;
    begin
      case (src)
        SRC_VS1: pick = vs1;
        SRC_VS2: pick = vs2;
        default: pick = vd;
      endcase
    end
  endfunction

  // Stage 0 operand registers
  reg [255:0] opa_s0;
  reg [255:0] opb_s0;
  reg [255:0] opc_s0;
  reg [ 23:0] ctl_s0;
  reg [ 15:0] act_s0;
  reg [ 15:0] sel_s0;

  always @(posedge clk) begin
    if (i_fire) begin
      opa_s0 <= q_src_a_vs2[iss_ptr] ? route_vs2 : route_vs1;
      opb_s0 <= pick(q_src_b[iss_ptr], route_vs1, route_vs2, route_vd);
      opc_s0 <= pick(q_src_c[iss_ptr], route_vs1, route_vs2, route_vd);
      ctl_s0 <= q_ctl[iss_ptr];
      sel_s0 <= slot_sel;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_s0 <= 16'd0;
    end else begin
      act_s0 <= i_fire ? slot_act : 16'd0;
    end
  end

  // Lanes
  wire [255:0] res_s5;
  wire [  4:0] lane_flags[0:4-1];
  wire [  3:0] lane_cmp  [0:4-1];

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_lane
      bv_fma_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .lane_a_s0(opa_s0[g*64+:64]),
          .lane_b_s0(opb_s0[g*64+:64]),
          .lane_c_s0(opc_s0[g*64+:64]),
          .lane_ctl_s0(ctl_s0),
          .lane_act_s0(act_s0[g*4+:4]),
          .lane_sel_s0(sel_s0[g*4+:4]),
          .lane_res_s5(res_s5[g*64+:64]),
          .lane_flags_s5(lane_flags[g]),
          .lane_cmp_s5(lane_cmp[g])
      );
    end
  endgenerate

  // Step information down the pipeline
  localparam integer META_W = 1 + 4 + 6 + 32 + 1 + 1 + 1 + 1 + 1 + 9 + 2 + 16;
  reg [META_W-1:0] meta[0:6-1];
  wire [5:0] i_slice = {q_vd[iss_ptr], 1'b0} + (i_cmp ? 6'd0 : (i_nout ? {2'd0, i_k[4:1]} : {1'b0, i_k}));
  wire [META_W-1:0] meta_in = {
    i_fire,
    q_tag[iss_ptr],
    i_slice,
    i_be,
    i_write,
    i_last,
    i_nout,
    i_half,
    i_cmp,
    cmp_base,
    i_lw,
    elem_act
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 6; i = i + 1) begin
        meta[i] <= {META_W{1'b0}};
      end
    end else begin
      meta[0] <= meta_in;
      for (i = 1; i < 6; i = i + 1) begin
        meta[i] <= meta[i-1];
      end
    end
  end

  wire [META_W-1:0] m5 = meta[5];
  wire m_valid = m5[META_W-1];
  wire [3:0] m_tag = m5[META_W-2-:4];
  wire [5:0] m_slice = m5[META_W-6-:6];
  wire [31:0] m_be = m5[META_W-12-:32];
  wire m_write = m5[META_W-44];
  wire m_last = m5[META_W-45];
  wire m_nout = m5[META_W-46];
  wire m_half = m5[META_W-47];
  wire m_cmp = m5[META_W-48];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8:0] m_base = m5[META_W-49-:9];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] m_lw = m5[META_W-58-:2];
  wire [15:0] m_act = m5[15:0];

  // Narrowing pack and compare-mask merge
  reg [255:0] pack_data;
  reg [255:0] asm_data;
  reg [31:0] asm_be;
  reg [255:0] cmp_bits;
  reg [255:0] cmp_wr;
  reg [15:0] step_cmp;
  reg [255:0] cmp_bits_next;
  reg [255:0] cmp_wr_next;
  reg [4:0] flag_acc;
  reg [255:0] out_data;
  reg [31:0] out_be;
  wire [4:0] step_flags = lane_flags[0] | lane_flags[1] | lane_flags[2] | lane_flags[3];

  always @(*) begin
    pack_data = 256'd0;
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
    step_cmp = 16'd0;
    for (j = 0; j < 16; j = j + 1) begin
      case (m_lw)
        FMA_FMT_D: step_cmp[j] = (j < 4) ? lane_cmp[j][0] : 1'b0;
        FMA_FMT_S: step_cmp[j] = (j < 8) ? lane_cmp[j>>1][j&1] : 1'b0;
        default:   step_cmp[j] = lane_cmp[j>>2][j&3];
      endcase
    end
    cmp_bits_next = cmp_bits;
    cmp_wr_next   = cmp_wr;
    for (j = 0; j < 16; j = j + 1) begin
      if (m_act[j]) begin
        cmp_bits_next[m_base[7:0]+j[7:0]] = step_cmp[j];
        cmp_wr_next[m_base[7:0]+j[7:0]]   = 1'b1;
      end
    end
    if (m_cmp) begin
      out_data = (opq_data[REQ_VD] & ~cmp_wr_next) | (cmp_bits_next & cmp_wr_next);
      out_be   = 32'hffff_ffff;
    end else if (m_nout) begin
      for (j = 0; j < 32; j = j + 1) begin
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
      asm_be   <= 32'd0;
      flag_acc <= 5'd0;
      cmp_wr   <= 256'd0;
    end else if (m_valid) begin
      asm_be   <= (m_nout & ~m_write) ? m_be : 32'd0;
      flag_acc <= m_last ? 5'd0 : (flag_acc | step_flags);
      if (m_cmp) begin
        cmp_wr <= m_last ? 256'd0 : cmp_wr_next;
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

  // Elastic write buffer
  localparam integer WB_W = 6 + 256 + 32 + 4 + 1 + 5;
  reg [WB_W-1:0] wbuf[0:WBUF_DEPTH-1];
  reg [2:0] wb_rd;
  reg [2:0] wb_wr;
  reg [3:0] wb_count;
  reg wr_hold;
  wire [WB_W-1:0] wb_head = wbuf[wb_rd];
  wire wb_last = wb_head[5];
  wire [4:0] wb_flags = wb_head[4:0];
  wire wb_pop = fma_wr_valid & vrf_wr_grant;

  assign fma_wr_slice = wb_head[WB_W-1-:6];
  assign fma_wr_data = wb_head[WB_W-7-:256];
  assign fma_wr_be = wb_head[WB_W-263-:32];
  assign fma_wr_tag = wb_head[WB_W-295-:4];
  assign fma_wr_valid = (wb_count != 4'd0) & (wr_hold | seq_wr_ok[{fma_wr_tag, fma_wr_slice}]);

  always @(posedge clk) begin
    if (res_push) begin
      wbuf[wb_wr] <= {m_slice, out_data, out_be, m_tag, m_last, flag_acc | step_flags};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_rd <= 3'd0;
      wb_wr <= 3'd0;
      wb_count <= 4'd0;
      wr_hold <= 1'b0;
      wres <= 4'd0;
    end else begin
      wr_hold <= fma_wr_valid & ~vrf_wr_grant;
      if (res_push) begin
        wb_wr <= wb_wr + 3'd1;
      end
      if (wb_pop) begin
        wb_rd <= wb_rd + 3'd1;
      end
      wb_count <= wb_count + {3'd0, res_push} - {3'd0, wb_pop};
      wres <= wres + {3'd0, i_fire & i_write} - {3'd0, wb_pop};
    end
  end

  // Write broadcast, then completion
  reg cmp_pend;
  reg [3:0] cmp_pend_tag;
  reg [4:0] cmp_pend_flags;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fma_wrb_valid <= 1'b0;
      fma_wrb_tag <= 4'd0;
      fma_wrb_slices <= 64'd0;
      cmp_pend <= 1'b0;
      cmp_pend_tag <= 4'd0;
      cmp_pend_flags <= 5'd0;
      fma_cmp_valid <= 1'b0;
      fma_cmp_tag <= 4'd0;
      fma_cmp_fflags <= 5'd0;
    end else begin
      fma_wrb_valid <= wb_pop;
      fma_wrb_tag <= fma_wr_tag;
      fma_wrb_slices <= 64'd1 << fma_wr_slice;
      cmp_pend <= wb_pop & wb_last;
      cmp_pend_tag <= fma_wr_tag;
      cmp_pend_flags <= wb_flags;
      fma_cmp_valid <= cmp_pend;
      fma_cmp_tag <= cmp_pend_tag;
      fma_cmp_fflags <= cmp_pend_flags;
    end
  end

  // Queue, pointers and read tracking
  wire head_free = q_valid[q_head] & q_issued[q_head] & (&q_req_done[q_head]) &
      (rdb_pend[q_head] == 64'd0) & (rdb_new[q_head] == 64'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NQ; i = i + 1) begin
        q_valid[i] <= 1'b0;
        q_issued[i] <= 1'b0;
        q_req_done[i] <= {NREQ{1'b0}};
        rdb_pend[i] <= 64'd0;
        v0_rem[i] <= 64'd0;
        for (j = 0; j < NREQ; j = j + 1) begin
          rem[j][i] <= 64'd0;
        end
      end
      for (i = 0; i < NREQ; i = i + 1) begin
        req_ptr[i] <= 1'b0;
      end
      q_wr_ptr <= 1'b0;
      q_head <= 1'b0;
      iss_ptr <= 1'b0;
      iss_started <= 1'b0;
      iss_k_q <= 5'd0;
      cmp_old_pend <= 3'd0;
    end else begin
      // Read progress
      for (i = 0; i < NQ; i = i + 1) begin
        for (j = 0; j < NREQ; j = j + 1) begin
          rem[j][i] <= rem_next[j][i];
        end
        v0_rem[i]   <= v0_rem_next[i];
        rdb_pend[i] <= ((fma_rdb_valid && rdb_sel == i[0]) ? 64'd0 : rdb_pend[i]) | rdb_new[i];
      end
      for (i = 0; i < NREQ; i = i + 1) begin
        if (job_done[i]) begin
          q_req_done[req_ptr[i]][i] <= 1'b1;
          req_ptr[i] <= ~req_ptr[i];
        end
      end

      // Issue progress
      if (i_fire) begin
        if (i_last) begin
          q_issued[iss_ptr] <= 1'b1;
          iss_ptr <= ~iss_ptr;
          iss_started <= 1'b0;
        end else begin
          iss_started <= 1'b1;
          iss_k_q <= i_k + 5'd1;
        end
      end
      cmp_old_pend <= cmp_old_pend + {2'd0, i_fire & i_cmp & i_last} -
          {2'd0, m_valid & m_cmp & m_last};

      // Free the head, then take a launch
      if (head_free) begin
        q_valid[q_head] <= 1'b0;
        q_head <= ~q_head;
      end
      if (launch) begin
        q_valid[q_wr_ptr] <= 1'b1;
        q_issued[q_wr_ptr] <= 1'b0;
        q_req_done[q_wr_ptr] <= {NREQ{1'b0}};
        q_wr_ptr <= ~q_wr_ptr;
        rem[REQ_VS1][q_wr_ptr] <= uop_vs1_en ? range_mask(
            {uop_vs1, 1'b0} + (dec_vs1_narrow ? {2'd0, dec_k0[4:1]} : {1'b0, dec_k0}),
            {uop_vs1, 1'b0} + (dec_vs1_narrow ? {2'd0, dec_kn[4:1]} : {1'b0, dec_kn})
        ) : 64'd0;
        rem[REQ_VS2][q_wr_ptr] <= uop_vs2_en ? range_mask(
            {uop_vs2, 1'b0} + (dec_vs2_narrow ? {2'd0, dec_k0[4:1]} : {1'b0, dec_k0}),
            {uop_vs2, 1'b0} + (dec_vs2_narrow ? {2'd0, dec_kn[4:1]} : {1'b0, dec_kn})
        ) : 64'd0;
        rem[REQ_VD][q_wr_ptr] <= ~uop_vd_rd ? 64'd0 : (dec_cmp ? range_mask(
            {uop_vd, 1'b0}, {uop_vd, 1'b0}
        ) : range_mask(
            {uop_vd, 1'b0} + {1'b0, dec_k0}, {uop_vd, 1'b0} + {1'b0, dec_kn}
        ));
        v0_rem[q_wr_ptr] <= uop_vm ? 64'd0 : {62'd0, uop_v0_set};
      end
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      q_tag[q_wr_ptr] <= seq_alu_tag;
      q_ctl[q_wr_ptr] <= dec_ctl;
      q_src_a_vs2[q_wr_ptr] <= dec_src_a_vs2;
      q_src_b[q_wr_ptr] <= dec_src_b;
      q_src_c[q_wr_ptr] <= dec_src_c;
      q_lw[q_wr_ptr] <= dec_lw;
      q_vs1_narrow[q_wr_ptr] <= dec_vs1_narrow;
      q_vs2_narrow[q_wr_ptr] <= dec_vs2_narrow;
      q_narrow_out[q_wr_ptr] <= dec_narrow_out;
      q_cmp[q_wr_ptr] <= dec_cmp;
      q_merge[q_wr_ptr] <= dec_merge;
      q_vm[q_wr_ptr] <= uop_vm;
      q_vs1_en[q_wr_ptr] <= uop_vs1_en;
      q_vs2_en[q_wr_ptr] <= uop_vs2_en;
      q_vd_rd[q_wr_ptr] <= uop_vd_rd;
      q_scalar_en[q_wr_ptr] <= uop_scalar_en;
      q_scalar[q_wr_ptr] <= dec_scalar;
      q_vd[q_wr_ptr] <= uop_vd;
      q_vs1[q_wr_ptr] <= uop_vs1;
      q_vs2[q_wr_ptr] <= uop_vs2;
      q_vl[q_wr_ptr] <= uop_vl;
      q_vstart[q_wr_ptr] <= uop_vstart;
      q_k0[q_wr_ptr] <= dec_k0;
      q_kn[q_wr_ptr] <= dec_kn;
      q_v0_set[q_wr_ptr] <= uop_v0_set;
    end
  end

endmodule
