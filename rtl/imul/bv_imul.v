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
    input wire clk,
    input wire rst_n,

    // Launch
    input wire seq_imul_valid,
    output wire imul_ready,
    input wire [UOP_W-1:0] seq_alu_uop,
    input wire [3:0] seq_alu_tag,

    // Permissions
    input wire [16*64-1:0] seq_rd_ok,
    input wire [16*64-1:0] seq_wr_ok,

    // Register file reads: vs1, vs2, vd
    output wire [2:0] imul_rd_valid,
    output wire [2:0] imul_rd_mask_en,
    output wire [3*6-1:0] imul_rd_slice,
    output wire [3*4-1:0] imul_rd_tag,
    output wire [3*9-1:0] imul_rd_mask_idx,
    input wire [2:0] vrf_rd_grant,
    input wire [2:0] vrf_rd_valid,
    input wire [3*256-1:0] vrf_rd_data,
    input wire [3*32-1:0] vrf_rd_mask,

    // Register file write
    output wire imul_wr_valid,
    output wire [5:0] imul_wr_slice,
    output wire [3:0] imul_wr_tag,
    output wire [255:0] imul_wr_data,
    output wire [31:0] imul_wr_be,
    input wire vrf_wr_grant,

    // Broadcasts and completion
    output wire imul_rdb_valid,
    output wire [3:0] imul_rdb_tag,
    output wire [63:0] imul_rdb_slices,
    output reg imul_wrb_valid,
    output reg [3:0] imul_wrb_tag,
    output reg [63:0] imul_wrb_slices,
    output reg imul_cmp_valid,
    output reg [3:0] imul_cmp_tag,
    output reg imul_cmp_vxsat
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NQ = 2;
  localparam integer NREQ = 3;
  localparam integer REQ_VS1 = 0;
  localparam integer REQ_VS2 = 1;
  localparam integer REQ_VD = 2;
  localparam integer WBUF_DEPTH = 12;
  localparam [4:0] WBUF_LIMIT = 5'd12;
  localparam [3:0] WBUF_LAST = 4'd11;
  localparam integer PIPE_DEPTH = 7;

  // Launch fields
  wire [5:0] uop_op = seq_alu_uop[BV_UOP_OP_LSB+:BV_UOP_OP_W];
  wire [1:0] uop_sew = seq_alu_uop[BV_UOP_SEW_LSB+:BV_SEW_W];
  wire [4:0] uop_vd = seq_alu_uop[BV_UOP_VD_LSB+:5];
  wire [4:0] uop_vs1 = seq_alu_uop[BV_UOP_VS1_LSB+:5];
  wire [4:0] uop_vs2 = seq_alu_uop[BV_UOP_VS2_LSB+:5];
  wire uop_vm = seq_alu_uop[BV_UOP_VM_BIT];
  wire uop_wide = seq_alu_uop[BV_UOP_VD_WIDE_BIT];
  wire uop_vs1_en = seq_alu_uop[BV_UOP_VS1_EN_BIT];
  wire uop_vs2_en = seq_alu_uop[BV_UOP_VS2_EN_BIT];
  wire uop_vd_rd = seq_alu_uop[BV_UOP_VD_RD_BIT];
  wire uop_scalar_en = seq_alu_uop[BV_UOP_SCALAR_EN_BIT];
  wire [9:0] uop_vl = seq_alu_uop[BV_UOP_VL_LSB+:BV_VL_W];
  wire [8:0] uop_vstart = seq_alu_uop[BV_UOP_VSTART_LSB+:BV_VSTART_W];
  wire [1:0] uop_vxrm = seq_alu_uop[BV_UOP_VXRM_LSB+:BV_VXRM_W];
  wire [63:0] uop_scalar = seq_alu_uop[BV_UOP_SCALAR_LSB+:64];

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
  wire [63:0] dec_scalar;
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

  function automatic [63:0] range_mask;
    input [5:0] first;
    input [5:0] last;
    begin
      range_mask = ({64{1'b1}} << first) & ({64{1'b1}} >> (6'd63 - last));
    end
  endfunction

  // Micro-op queue
  reg q_valid[0:NQ-1];
  reg q_issued[0:NQ-1];
  reg [NREQ-1:0] q_req_done[0:NQ-1];
  reg [3:0] q_tag[0:NQ-1];
  reg [1:0] q_sew[0:NQ-1];
  reg [1:0] q_lw[0:NQ-1];
  reg q_wide[0:NQ-1];
  reg q_sgn_a[0:NQ-1];
  reg q_sgn_b[0:NQ-1];
  reg q_high[0:NQ-1];
  reg q_smul[0:NQ-1];
  reg q_neg[0:NQ-1];
  reg q_acc[0:NQ-1];
  reg q_swap[0:NQ-1];
  reg q_div[0:NQ-1];
  reg q_div_sgn[0:NQ-1];
  reg q_div_rem[0:NQ-1];
  reg q_vm[0:NQ-1];
  reg q_vs1_en[0:NQ-1];
  reg q_vs2_en[0:NQ-1];
  reg q_vd_rd[0:NQ-1];
  reg q_scalar_en[0:NQ-1];
  reg [63:0] q_scalar[0:NQ-1];
  reg [1:0] q_vxrm[0:NQ-1];
  reg [4:0] q_vd[0:NQ-1];
  reg [4:0] q_vs2[0:NQ-1];
  reg [9:0] q_vl_last[0:NQ-1];
  reg [8:0] q_vstart[0:NQ-1];
  reg [3:0] q_k0[0:NQ-1];
  reg [3:0] q_kn[0:NQ-1];
  reg [5:0] q_first[0:NQ-1][0:NREQ-1];
  reg [5:0] q_last[0:NQ-1][0:NREQ-1];
  reg [1:0] q_v0_set[0:NQ-1];
  reg q_wr_ptr;
  reg q_head;

  reg out_of_reset;
  wire launch = seq_imul_valid & imul_ready;
  assign imul_ready = out_of_reset & ~(q_valid[0] & q_valid[1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  // Requester jobs, each requester walking the queue in order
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

  always @(*) begin : job_form
    integer r;
    reg p;
    for (r = 0; r < NREQ; r = r + 1) begin
      p = req_ptr[r];
      job_valid[r] = q_valid[p] & ~q_req_done[p][r];
      job_tag[r] = q_tag[p];
      job_first[r] = q_first[p][r];
      job_last[r] = q_last[p][r];
      job_base[r] = {q_vs2[p], 1'b0};
      job_mask_en[r] = 1'b0;
      job_v0_set[r] = 2'd0;
      job_mask_shift[r] = 3'd0;
      if (r == REQ_VS1) begin
        job_need[r] = q_vs1_en[p];
      end else if (r == REQ_VS2) begin
        job_need[r] = q_vs2_en[p];
        job_mask_en[r] = ~q_vm[p];
        job_v0_set[r] = q_v0_set[p];
        job_mask_shift[r] = 3'd5 - {1'b0, q_sew[p]};
      end else begin
        job_need[r] = q_vd_rd[p];
      end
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
          .req_valid(imul_rd_valid[g]),
          .req_slice(imul_rd_slice[g*6+:6]),
          .req_tag(imul_rd_tag[g*4+:4]),
          .req_mask_en(imul_rd_mask_en[g]),
          .req_mask_idx(imul_rd_mask_idx[g*9+:9]),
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

  // Read broadcasts at last use. A slice named by two operands, and v0 used with
  // every vs2 slice, goes out only when no requester still has it to read.
  reg [63:0] rd_left[0:NQ-1][0:NREQ-1];
  reg [63:0] rd_left_next[0:NQ-1][0:NREQ-1];
  reg [63:0] v0_left[0:NQ-1];
  reg [63:0] v0_left_next[0:NQ-1];
  reg [63:0] rdb_pend[0:NQ-1];
  reg [63:0] rdb_new[0:NQ-1];
  wire rdb_sel = (rdb_pend[q_head] != 64'd0) ? q_head : ~q_head;
  wire [2:0] rd_grant = imul_rd_valid & vrf_rd_grant;

  always @(*) begin : rdb_form
    integer e;
    integer r;
    reg [63:0] left_now;
    reg [63:0] left_next;
    for (e = 0; e < NQ; e = e + 1) begin
      left_now = v0_left[e];
      v0_left_next[e] = v0_left[e];
      if (job_done[REQ_VS2] && req_ptr[REQ_VS2] == e[0]) begin
        v0_left_next[e] = 64'd0;
      end
      left_next = v0_left_next[e];
      for (r = 0; r < NREQ; r = r + 1) begin
        rd_left_next[e][r] = rd_left[e][r];
        if (rd_grant[r] && req_ptr[r] == e[0]) begin
          rd_left_next[e][r][imul_rd_slice[r*6+:6]] = 1'b0;
        end
        left_now  = left_now | rd_left[e][r];
        left_next = left_next | rd_left_next[e][r];
      end
      rdb_new[e] = left_now & ~left_next;
    end
  end

  assign imul_rdb_valid  = (rdb_pend[0] != 64'd0) | (rdb_pend[1] != 64'd0);
  assign imul_rdb_tag    = q_tag[rdb_sel];
  assign imul_rdb_slices = rdb_pend[rdb_sel];

  // Issue stage
  reg iss_ptr;
  reg iss_started;
  reg [3:0] iss_k_q;
  reg [4:0] wres;
  reg div_busy;

  wire i_valid = q_valid[iss_ptr] & ~q_issued[iss_ptr];
  wire [3:0] i_k = iss_started ? iss_k_q : q_k0[iss_ptr];
  wire i_first = (i_k == q_k0[iss_ptr]);
  wire i_last = (i_k == q_kn[iss_ptr]);
  wire [1:0] i_lw = q_lw[iss_ptr];
  wire i_wide = q_wide[iss_ptr];
  wire i_part = i_wide & i_k[0];
  wire i_src_pop = ~i_wide | i_k[0] | i_last;
  wire need_vs1 = q_vs1_en[iss_ptr];
  wire need_vs2 = q_vs2_en[iss_ptr];
  wire need_vd = q_vd_rd[iss_ptr];
  wire i_fire = i_valid & ~div_busy & (wres < WBUF_LIMIT) &
      (~need_vs1 | (opq_count[REQ_VS1] != 3'd0)) & (~need_vs2 | (opq_count[REQ_VS2] != 3'd0)) &
      (~need_vd | (opq_count[REQ_VD] != 3'd0));

  assign opq_pop[REQ_VS1] = i_fire & need_vs1 & i_src_pop;
  assign opq_pop[REQ_VS2] = i_fire & need_vs2 & i_src_pop;
  assign opq_pop[REQ_VD]  = i_fire & need_vd;

  // Element activity from v0, vstart and vl
  wire [ 4:0] i_nmask = 5'd31 >> i_lw;
  wire [ 4:0] i_lo = i_first ? (q_vstart[iss_ptr][4:0] & i_nmask) : 5'd0;
  wire [ 4:0] i_hi = i_last ? (q_vl_last[iss_ptr][4:0] & i_nmask) : i_nmask;
  wire [31:0] i_mbits = opq_mask[REQ_VS2] >> ({4'd0, i_part} << (3'd5 - {1'b0, i_lw}));
  reg  [31:0] i_be;

  always @(*) begin : act_form
    integer j;
    reg [4:0] elem;
    for (j = 0; j < 32; j = j + 1) begin
      elem = j[4:0] >> i_lw;
      i_be[j] = (elem >= i_lo) && (elem <= i_hi) && (q_vm[iss_ptr] | i_mbits[elem]);
    end
  end

  // Operand routing
  wire [255:0] route_vs1;
  wire [255:0] route_vs2;

  bv_imul_route u_route_vs1 (
      .slice(opq_data[REQ_VS1]),
      .wide (i_wide),
      .part (i_part),
      .sew  (q_sew[iss_ptr]),
      .sgn  (q_sgn_b[iss_ptr]),
      .lanes(route_vs1)
  );

  bv_imul_route u_route_vs2 (
      .slice(opq_data[REQ_VS2]),
      .wide (i_wide),
      .part (i_part),
      .sew  (q_sew[iss_ptr]),
      .sgn  (q_sgn_a[iss_ptr]),
      .lanes(route_vs2)
  );

  // Operand registers
  reg [255:0] opa_s1;
  reg [255:0] opb_s1;
  reg [255:0] opc_s1;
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
      opa_s1 <= q_swap[iss_ptr] ? opq_data[REQ_VD] : route_vs2;
      opb_s1 <= q_scalar_en[iss_ptr] ? {4{q_scalar[iss_ptr]}} : route_vs1;
      opc_s1 <= q_swap[iss_ptr] ? opq_data[REQ_VS2] : opq_data[REQ_VD];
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
      sgn_a_s1 <= q_sgn_a[iss_ptr];
      sgn_b_s1 <= q_sgn_b[iss_ptr];
      high_s1 <= q_high[iss_ptr];
      smul_s1 <= q_smul[iss_ptr];
      neg_s1 <= q_neg[iss_ptr];
      acc_s1 <= q_acc[iss_ptr];
      vxrm_s1 <= q_vxrm[iss_ptr];
      div_sgn_s1 <= q_div_sgn[iss_ptr];
      div_rem_s1 <= q_div_rem[iss_ptr];
    end
  end

  // Multiply lanes
  wire [255:0] mul_res_s7;
  wire [ 31:0] mul_sat_s7;

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_lane
      bv_imul_lane u_lane (
          .clk(clk),
          .lane_a_s1(opa_s1[g*64+:64]),
          .lane_b_s1(opb_s1[g*64+:64]),
          .lane_c_s1(opc_s1[g*64+:64]),
          .lane_lw_s1(lw_s1),
          .lane_sgn_a_s1(sgn_a_s1),
          .lane_sgn_b_s1(sgn_b_s1),
          .lane_high_s1(high_s1),
          .lane_smul_s1(smul_s1),
          .lane_neg_s1(neg_s1),
          .lane_acc_s1(acc_s1),
          .lane_vxrm_s1(vxrm_s1),
          .lane_res_s7(mul_res_s7[g*64+:64]),
          .lane_sat_s7(mul_sat_s7[g*8+:8])
      );
    end
  endgenerate

  // Step information down the multiply pipeline
  localparam integer META_W = 1 + 4 + 6 + 32 + 1;
  reg [META_W-1:0] meta[0:PIPE_DEPTH-1];
  reg [META_W-1:0] div_meta;
  wire i_div = q_div[iss_ptr];
  wire [5:0] i_slice = {q_vd[iss_ptr], 1'b0} + {2'd0, i_k};
  wire [META_W-1:0] meta_in = {i_fire & ~i_div, q_tag[iss_ptr], i_slice, i_be, i_last};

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
  wire [255:0] div_res;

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
    for (g = 0; g < 4; g = g + 1) begin : g_div
      bv_imul_div u_div (
          .clk(clk),
          .div_load(div_load),
          .div_step(div_run),
          .div_fix(div_fix),
          .div_lw(lw_s1),
          .div_sgn(div_sgn_s1),
          .div_rem(div_rem_s1),
          .div_a(opa_s1[g*64+:64]),
          .div_b(opb_s1[g*64+:64]),
          .div_res(div_res[g*64+:64])
      );
    end
  endgenerate

  // Results into the write buffer, vxsat gathered over the micro-op
  wire [META_W-1:0] m_out = div_done ? div_meta : meta[PIPE_DEPTH-1];
  wire m_valid = div_done | m_out[META_W-1];
  wire [3:0] m_tag = m_out[META_W-2-:4];
  wire [5:0] m_slice = m_out[META_W-6-:6];
  wire [31:0] m_be = m_out[32:1];
  wire m_last = m_out[0];
  wire [255:0] m_data = div_done ? div_res : mul_res_s7;
  wire step_sat = ~div_done & (|(mul_sat_s7 & m_be));
  reg sat_acc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_acc <= 1'b0;
    end else if (m_valid) begin
      sat_acc <= m_last ? 1'b0 : (sat_acc | step_sat);
    end
  end

  // Elastic write buffer
  localparam integer WB_W = 6 + 256 + 32 + 4 + 1 + 1;
  reg [WB_W-1:0] wbuf[0:WBUF_DEPTH-1];
  reg [3:0] wb_rd;
  reg [3:0] wb_wr;
  reg [4:0] wb_count;
  reg wr_hold;
  wire [WB_W-1:0] wb_head = wbuf[wb_rd];
  wire wb_last = wb_head[1];
  wire wb_sat = wb_head[0];
  wire wb_pop = imul_wr_valid & vrf_wr_grant;

  assign imul_wr_slice = wb_head[WB_W-1-:6];
  assign imul_wr_data = wb_head[WB_W-7-:256];
  assign imul_wr_be = wb_head[WB_W-263-:32];
  assign imul_wr_tag = wb_head[WB_W-295-:4];
  assign imul_wr_valid = (wb_count != 5'd0) & (wr_hold | seq_wr_ok[{imul_wr_tag, imul_wr_slice}]);

  always @(posedge clk) begin
    if (m_valid) begin
      wbuf[wb_wr] <= {m_slice, m_data, m_be, m_tag, m_last, sat_acc | step_sat};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_rd <= 4'd0;
      wb_wr <= 4'd0;
      wb_count <= 5'd0;
      wr_hold <= 1'b0;
      wres <= 5'd0;
    end else begin
      wr_hold <= imul_wr_valid & ~vrf_wr_grant;
      if (m_valid) begin
        wb_wr <= (wb_wr == WBUF_LAST) ? 4'd0 : wb_wr + 4'd1;
      end
      if (wb_pop) begin
        wb_rd <= (wb_rd == WBUF_LAST) ? 4'd0 : wb_rd + 4'd1;
      end
      wb_count <= wb_count + {4'd0, m_valid} - {4'd0, wb_pop};
      wres <= wres + {4'd0, i_fire} - {4'd0, wb_pop};
    end
  end

  // Write broadcast, then completion
  reg cmp_pend;
  reg [3:0] cmp_pend_tag;
  reg cmp_pend_sat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      imul_wrb_valid <= 1'b0;
      imul_wrb_tag <= 4'd0;
      imul_wrb_slices <= 64'd0;
      cmp_pend <= 1'b0;
      cmp_pend_tag <= 4'd0;
      cmp_pend_sat <= 1'b0;
      imul_cmp_valid <= 1'b0;
      imul_cmp_tag <= 4'd0;
      imul_cmp_vxsat <= 1'b0;
    end else begin
      imul_wrb_valid <= wb_pop;
      imul_wrb_tag <= imul_wr_tag;
      imul_wrb_slices <= 64'd1 << imul_wr_slice;
      cmp_pend <= wb_pop & wb_last;
      cmp_pend_tag <= imul_wr_tag;
      cmp_pend_sat <= wb_sat;
      imul_cmp_valid <= cmp_pend;
      imul_cmp_tag <= cmp_pend_tag;
      imul_cmp_vxsat <= cmp_pend_sat;
    end
  end

  // Queue control and read tracking
  wire head_free = q_valid[q_head] & q_issued[q_head] & (&q_req_done[q_head]) &
      (rdb_pend[q_head] == 64'd0) & (rdb_new[q_head] == 64'd0);

  always @(posedge clk or negedge rst_n) begin : queue_ctl
    integer e;
    integer r;
    if (!rst_n) begin
      for (e = 0; e < NQ; e = e + 1) begin
        q_valid[e] <= 1'b0;
        q_issued[e] <= 1'b0;
        q_req_done[e] <= {NREQ{1'b0}};
        rdb_pend[e] <= 64'd0;
        v0_left[e] <= 64'd0;
        for (r = 0; r < NREQ; r = r + 1) begin
          rd_left[e][r] <= 64'd0;
        end
      end
      for (r = 0; r < NREQ; r = r + 1) begin
        req_ptr[r] <= 1'b0;
      end
      q_wr_ptr <= 1'b0;
      q_head <= 1'b0;
      iss_ptr <= 1'b0;
      iss_started <= 1'b0;
      iss_k_q <= 4'd0;
    end else begin
      // Read progress
      for (e = 0; e < NQ; e = e + 1) begin
        for (r = 0; r < NREQ; r = r + 1) begin
          rd_left[e][r] <= rd_left_next[e][r];
        end
        v0_left[e]  <= v0_left_next[e];
        rdb_pend[e] <= ((imul_rdb_valid && rdb_sel == e[0]) ? 64'd0 : rdb_pend[e]) | rdb_new[e];
      end
      for (r = 0; r < NREQ; r = r + 1) begin
        if (job_done[r]) begin
          q_req_done[req_ptr[r]][r] <= 1'b1;
          req_ptr[r] <= ~req_ptr[r];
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
          iss_k_q <= i_k + 4'd1;
        end
      end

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
        rd_left[q_wr_ptr][REQ_VS1] <= uop_vs1_en ? range_mask(dec_vs1_first, dec_vs1_last) : 64'd0;
        rd_left[q_wr_ptr][REQ_VS2] <= uop_vs2_en ? range_mask(dec_vs2_first, dec_vs2_last) : 64'd0;
        rd_left[q_wr_ptr][REQ_VD] <= uop_vd_rd ? range_mask(dec_vd_first, dec_vd_last) : 64'd0;
        v0_left[q_wr_ptr] <= {62'd0, dec_v0_set};
      end
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      q_tag[q_wr_ptr] <= seq_alu_tag;
      q_sew[q_wr_ptr] <= uop_sew;
      q_lw[q_wr_ptr] <= dec_lw;
      q_wide[q_wr_ptr] <= uop_wide;
      q_sgn_a[q_wr_ptr] <= dec_sgn_a;
      q_sgn_b[q_wr_ptr] <= dec_sgn_b;
      q_high[q_wr_ptr] <= dec_high;
      q_smul[q_wr_ptr] <= dec_smul;
      q_neg[q_wr_ptr] <= dec_neg;
      q_acc[q_wr_ptr] <= dec_acc;
      q_swap[q_wr_ptr] <= dec_swap;
      q_div[q_wr_ptr] <= dec_div;
      q_div_sgn[q_wr_ptr] <= dec_div_sgn;
      q_div_rem[q_wr_ptr] <= dec_div_rem;
      q_vm[q_wr_ptr] <= uop_vm;
      q_vs1_en[q_wr_ptr] <= uop_vs1_en;
      q_vs2_en[q_wr_ptr] <= uop_vs2_en;
      q_vd_rd[q_wr_ptr] <= uop_vd_rd;
      q_scalar_en[q_wr_ptr] <= uop_scalar_en;
      q_scalar[q_wr_ptr] <= dec_scalar;
      q_vxrm[q_wr_ptr] <= uop_vxrm;
      q_vd[q_wr_ptr] <= uop_vd;
      q_vs2[q_wr_ptr] <= uop_vs2;
      q_vl_last[q_wr_ptr] <= dec_vl_last;
      q_vstart[q_wr_ptr] <= uop_vstart;
      q_k0[q_wr_ptr] <= dec_k0;
      q_kn[q_wr_ptr] <= dec_kn;
      q_first[q_wr_ptr][REQ_VS1] <= dec_vs1_first;
      q_last[q_wr_ptr][REQ_VS1] <= dec_vs1_last;
      q_first[q_wr_ptr][REQ_VS2] <= dec_vs2_first;
      q_last[q_wr_ptr][REQ_VS2] <= dec_vs2_last;
      q_first[q_wr_ptr][REQ_VD] <= dec_vd_first;
      q_last[q_wr_ptr][REQ_VD] <= dec_vd_last;
      q_v0_set[q_wr_ptr] <= dec_v0_set;
    end
  end

endmodule
