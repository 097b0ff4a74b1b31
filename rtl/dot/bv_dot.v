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
    input wire clk,
    input wire rst_n,

    // Launch
    input wire seq_dot_valid,
    output wire dot_ready,
    // The unit takes only its operation, registers, SEW, vl and vstart from the micro-op
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [UOP_W-1:0] seq_alu_uop,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [3:0] seq_alu_tag,

    // Permissions
    input wire [16*64-1:0] seq_rd_ok,
    input wire [16*64-1:0] seq_wr_ok,

    // Register file reads: vs2, vs1
    output wire [1:0] dot_rd_valid,
    output wire [1:0] dot_rd_mask_en,
    output wire [2*6-1:0] dot_rd_slice,
    output wire [2*4-1:0] dot_rd_tag,
    output wire [2*9-1:0] dot_rd_mask_idx,
    input wire [1:0] vrf_rd_grant,
    input wire [1:0] vrf_rd_valid,
    input wire [2*256-1:0] vrf_rd_data,
    input wire [2*32-1:0] vrf_rd_mask,

    // Register file write
    output wire dot_wr_valid,
    output wire [5:0] dot_wr_slice,
    output wire [3:0] dot_wr_tag,
    output wire [255:0] dot_wr_data,
    output wire [31:0] dot_wr_be,
    input wire vrf_wr_grant,

    // Broadcasts and completion
    output wire dot_rdb_valid,
    output wire [3:0] dot_rdb_tag,
    output wire [63:0] dot_rdb_slices,
    output wire dot_wrb_valid,
    output wire [3:0] dot_wrb_tag,
    output wire [63:0] dot_wrb_slices,
    output wire dot_cmp_valid,
    output wire [3:0] dot_cmp_tag,
    output wire [4:0] dot_cmp_fflags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  `include "bv_dot_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NQ = 2;
  localparam integer NREQ = 2;
  localparam integer REQ_VS2 = 0;
  localparam integer REQ_VS1 = 1;
  localparam integer NTREE = 4;
  localparam integer DEPTH = 6;

  integer i;
  integer j;
  genvar g;

  // Launch fields
  wire [5:0] uop_op = seq_alu_uop[BV_UOP_OP_LSB+:BV_UOP_OP_W];
  wire [1:0] uop_sew = seq_alu_uop[BV_UOP_SEW_LSB+:BV_SEW_W];
  wire [4:0] uop_vd = seq_alu_uop[BV_UOP_VD_LSB+:5];
  wire [4:0] uop_vs1 = seq_alu_uop[BV_UOP_VS1_LSB+:5];
  wire [4:0] uop_vs2 = seq_alu_uop[BV_UOP_VS2_LSB+:5];
  wire [9:0] uop_vl = seq_alu_uop[BV_UOP_VL_LSB+:BV_VL_W];
  wire [8:0] uop_vstart = seq_alu_uop[BV_UOP_VSTART_LSB+:BV_VSTART_W];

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

  // Micro-op queue
  reg q_valid[0:NQ-1];
  reg [3:0] q_tag[0:NQ-1];
  reg q_trv[0:NQ-1];
  reg q_quad[0:NQ-1];
  reg [1:0] q_fmt[0:NQ-1];
  reg [4:0] q_vd[0:NQ-1];
  reg [5:0] q_src_first[0:NQ-1];
  reg [5:0] q_src_last[0:NQ-1];
  reg [5:0] q_mat_first[0:NQ-1];
  reg [5:0] q_mat_last[0:NQ-1];
  reg [9:0] q_vl[0:NQ-1];
  reg [8:0] q_vstart[0:NQ-1];
  reg [4:0] q_s0[0:NQ-1];
  reg [4:0] q_sn[0:NQ-1];
  reg q_issued[0:NQ-1];
  reg q_loaded[0:NQ-1];
  reg [NREQ-1:0] q_req_done[0:NQ-1];
  reg q_wr_ptr;
  reg q_head;
  reg out_of_reset;

  wire launch = seq_dot_valid & dot_ready;
  assign dot_ready = out_of_reset & ~(q_valid[0] & q_valid[1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  // Requester jobs, each walking the queue in order
  reg req_ptr[0:NREQ-1];
  reg job_valid[0:NREQ-1];
  reg [5:0] job_first[0:NREQ-1];
  reg [5:0] job_last[0:NREQ-1];
  reg [3:0] job_tag[0:NREQ-1];
  wire [NREQ-1:0] job_done;
  wire [NREQ-1:0] opq_pop;
  wire [255:0] opq_data[0:NREQ-1];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] opq_mask[0:NREQ-1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] opq_count[0:NREQ-1];

  always @(*) begin
    for (i = 0; i < NREQ; i = i + 1) begin
      job_valid[i] = q_valid[req_ptr[i]] & ~q_req_done[req_ptr[i]][i];
      job_tag[i]   = q_tag[req_ptr[i]];
      if (i == REQ_VS2) begin
        job_first[i] = q_src_first[req_ptr[i]];
        job_last[i]  = q_src_last[req_ptr[i]];
      end else begin
        job_first[i] = q_mat_first[req_ptr[i]];
        job_last[i]  = q_mat_last[req_ptr[i]];
      end
    end
  end

  generate
    for (g = 0; g < NREQ; g = g + 1) begin : g_req
      bv_vrf_req #(
          .DEPTH(DEPTH)
      ) u_req (
          .clk(clk),
          .rst_n(rst_n),
          .job_valid(job_valid[g]),
          .job_need(1'b1),
          .job_first(job_first[g]),
          .job_last(job_last[g]),
          .job_tag(job_tag[g]),
          .job_mask_en(1'b0),
          .job_base(job_first[g]),
          .job_mask_shift(3'd0),
          .job_v0_set(2'd0),
          .job_done(job_done[g]),
          .seq_rd_ok(seq_rd_ok),
          .req_valid(dot_rd_valid[g]),
          .req_slice(dot_rd_slice[g*6+:6]),
          .req_tag(dot_rd_tag[g*4+:4]),
          .req_mask_en(dot_rd_mask_en[g]),
          .req_mask_idx(dot_rd_mask_idx[g*9+:9]),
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

  // Read broadcasts once both requesters are past a slice, since vs1 may lie in vs2
  reg [63:0] rem[0:NREQ-1][0:NQ-1];
  reg [63:0] rem_next[0:NREQ-1][0:NQ-1];
  reg [63:0] rdb_pend[0:NQ-1];
  reg [63:0] rdb_new[0:NQ-1];
  reg [63:0] union_now;
  reg [63:0] union_next;
  wire rdb_sel = (rdb_pend[q_head] != 64'd0) ? q_head : ~q_head;
  wire [NREQ-1:0] rd_grant = dot_rd_valid & vrf_rd_grant;

  function automatic [63:0] range_mask;
    input [5:0] first;
    input [5:0] last;
    begin
      range_mask = ({64{1'b1}} << first) & ({64{1'b1}} >> (6'd63 - last));
    end
  endfunction

  always @(*) begin
    for (j = 0; j < NQ; j = j + 1) begin
      union_now  = 64'd0;
      union_next = 64'd0;
      for (i = 0; i < NREQ; i = i + 1) begin
        rem_next[i][j] = rem[i][j];
        if (rd_grant[i] && req_ptr[i] == j[0]) begin
          rem_next[i][j][dot_rd_slice[i*6+:6]] = 1'b0;
        end
        union_now  = union_now | rem[i][j];
        union_next = union_next | rem_next[i][j];
      end
      rdb_new[j] = union_now & ~union_next;
    end
  end

  assign dot_rdb_valid = (rdb_pend[0] != 64'd0) | (rdb_pend[1] != 64'd0);
  assign dot_rdb_tag = q_tag[rdb_sel];
  assign dot_rdb_slices = rdb_pend[rdb_sel];

  // Matrix latches, one per queue entry, filled from requester 1 in queue order
  reg [511:0] mat[0:NQ-1];
  reg mat_ptr;
  reg mat_half;
  wire mat_pop = q_valid[mat_ptr] & q_trv[mat_ptr] & ~q_loaded[mat_ptr] &
      (opq_count[REQ_VS1] != 3'd0);
  wire mat_skip = q_valid[mat_ptr] & ~q_trv[mat_ptr] & q_issued[mat_ptr];

  always @(posedge clk) begin
    if (mat_pop) begin
      mat[mat_ptr][mat_half*256+:256] <= opq_data[REQ_VS1];
    end
  end

  // Issue stage
  wire wb_room;
  reg iss_ptr;
  reg iss_started;
  reg [4:0] iss_s_q;

  wire i_valid = q_valid[iss_ptr] & ~q_issued[iss_ptr];
  wire i_trv = q_trv[iss_ptr];
  wire i_quad = q_quad[iss_ptr];
  wire [4:0] i_s = iss_started ? iss_s_q : q_s0[iss_ptr];
  wire i_last = (i_s == q_sn[iss_ptr]);
  wire [6:0] i_base = i_quad ? {i_s, 2'd0} : {1'b0, i_s, 1'b0};
  wire i_write = i_last | (i_quad ? i_s[0] : (i_s[1:0] == 2'd3));
  wire i_ops = (opq_count[REQ_VS2] != 3'd0) &
      (i_trv ? q_loaded[iss_ptr] : (opq_count[REQ_VS1] != 3'd0));
  wire i_fire = i_valid & i_ops & (~i_write | wb_room);

  assign opq_pop[REQ_VS2] = i_fire & (~i_trv | i_s[0] | i_last);
  assign opq_pop[REQ_VS1] = (i_fire & ~i_trv) | mat_pop;

  // Results of the step inside vstart and vl
  reg [NTREE-1:0] i_act;
  reg [9:0] elem_idx;

  always @(*) begin
    for (j = 0; j < NTREE; j = j + 1) begin
      elem_idx = {3'd0, i_base} + j[9:0];
      i_act[j] = (i_quad || j < 2) && elem_idx >= {1'b0, q_vstart[iss_ptr]} &&
          elem_idx < q_vl[iss_ptr];
    end
  end

  // Operand routing: a matrix row against the vertex, or groups of the two sources
  reg [127:0] route_a[0:NTREE-1];
  reg [127:0] route_b[0:NTREE-1];
  wire [127:0] vertex = i_s[0] ? opq_data[REQ_VS2][255:128] : opq_data[REQ_VS2][127:0];

  always @(*) begin
    for (j = 0; j < NTREE; j = j + 1) begin
      if (i_trv) begin
        route_a[j] = mat[iss_ptr][j*128+:128];
        route_b[j] = vertex;
      end else if (i_quad) begin
        for (i = 0; i < 4; i = i + 1) begin
          route_a[j][i*32+:32] = {16'd0, opq_data[REQ_VS2][j*64+i*16+:16]};
          route_b[j][i*32+:32] = {16'd0, opq_data[REQ_VS1][j*64+i*16+:16]};
        end
      end else begin
        route_a[j] = opq_data[REQ_VS2][(j&1)*128+:128];
        route_b[j] = opq_data[REQ_VS1][(j&1)*128+:128];
      end
    end
  end

  // Stage 0 operand registers, loaded only for trees with work
  reg [127:0] opa_s0[0:NTREE-1];
  reg [127:0] opb_s0[0:NTREE-1];
  reg [1:0] fmt_s0;
  reg [NTREE-1:0] act_s0;

  always @(posedge clk) begin
    for (j = 0; j < NTREE; j = j + 1) begin
      if (i_fire && i_act[j]) begin
        opa_s0[j] <= route_a[j];
        opb_s0[j] <= route_b[j];
      end
    end
    if (i_fire) begin
      fmt_s0 <= q_fmt[iss_ptr];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_s0 <= {NTREE{1'b0}};
    end else begin
      act_s0 <= i_fire ? i_act : {NTREE{1'b0}};
    end
  end

  // Trees
  wire [31:0] res_s6  [0:NTREE-1];
  wire [ 4:0] flags_s6[0:NTREE-1];

  generate
    for (g = 0; g < NTREE; g = g + 1) begin : g_tree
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
  wire [5:0] i_slice = {q_vd[iss_ptr], 1'b0} + {2'd0, i_base[6:3]};
  wire [NTREE*32-1:0] res_flat;
  wire [NTREE*5-1:0] flags_flat;

  generate
    for (g = 0; g < NTREE; g = g + 1) begin : g_flat
      assign res_flat[g*32+:32] = res_s6[g];
      assign flags_flat[g*5+:5] = flags_s6[g];
    end
  endgenerate

  bv_dot_wb u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .step_valid(i_fire),
      .step_tag(q_tag[iss_ptr]),
      .step_slice(i_slice),
      .step_pos(i_base[2:0]),
      .step_act(i_act),
      .step_write(i_write),
      .step_last(i_last),
      .wb_room(wb_room),
      .tree_res_s6(res_flat),
      .tree_flags_s6(flags_flat),
      .seq_wr_ok(seq_wr_ok),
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

  // Queue, pointers and read tracking
  wire head_free = q_valid[q_head] & q_issued[q_head] & (&q_req_done[q_head]) &
      (rdb_pend[q_head] == 64'd0) & (rdb_new[q_head] == 64'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NQ; i = i + 1) begin
        q_valid[i] <= 1'b0;
        q_issued[i] <= 1'b0;
        q_loaded[i] <= 1'b0;
        q_req_done[i] <= {NREQ{1'b0}};
        rdb_pend[i] <= 64'd0;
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
      iss_s_q <= 5'd0;
      mat_ptr <= 1'b0;
      mat_half <= 1'b0;
    end else begin
      // Read progress
      for (i = 0; i < NQ; i = i + 1) begin
        for (j = 0; j < NREQ; j = j + 1) begin
          rem[j][i] <= rem_next[j][i];
        end
        rdb_pend[i] <= ((dot_rdb_valid && rdb_sel == i[0]) ? 64'd0 : rdb_pend[i]) | rdb_new[i];
      end
      for (i = 0; i < NREQ; i = i + 1) begin
        if (job_done[i]) begin
          q_req_done[req_ptr[i]][i] <= 1'b1;
          req_ptr[i] <= ~req_ptr[i];
        end
      end

      // Matrix load, then issue progress
      if (mat_pop) begin
        mat_half <= ~mat_half;
        if (mat_half) begin
          q_loaded[mat_ptr] <= 1'b1;
          mat_ptr <= ~mat_ptr;
        end
      end else if (mat_skip) begin
        mat_ptr <= ~mat_ptr;
      end
      if (i_fire) begin
        if (i_last) begin
          q_issued[iss_ptr] <= 1'b1;
          iss_ptr <= ~iss_ptr;
          iss_started <= 1'b0;
        end else begin
          iss_started <= 1'b1;
          iss_s_q <= i_s + 5'd1;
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
        q_loaded[q_wr_ptr] <= 1'b0;
        q_req_done[q_wr_ptr] <= {NREQ{1'b0}};
        q_wr_ptr <= ~q_wr_ptr;
        rem[REQ_VS2][q_wr_ptr] <= range_mask(
            {uop_vs2, 1'b0} + {2'd0, dec_src_first}, {uop_vs2, 1'b0} + {2'd0, dec_src_last}
        );
        rem[REQ_VS1][q_wr_ptr] <= dec_trv ? range_mask(
            {uop_vs1, 1'b0}, {uop_vs1, 1'b1}
        ) : range_mask(
            {uop_vs1, 1'b0} + {2'd0, dec_src_first}, {uop_vs1, 1'b0} + {2'd0, dec_src_last}
        );
      end
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      q_tag[q_wr_ptr] <= seq_alu_tag;
      q_trv[q_wr_ptr] <= dec_trv;
      q_quad[q_wr_ptr] <= dec_quad;
      q_fmt[q_wr_ptr] <= dec_fmt;
      q_vd[q_wr_ptr] <= uop_vd;
      q_src_first[q_wr_ptr] <= {uop_vs2, 1'b0} + {2'd0, dec_src_first};
      q_src_last[q_wr_ptr] <= {uop_vs2, 1'b0} + {2'd0, dec_src_last};
      q_mat_first[q_wr_ptr] <= {uop_vs1, 1'b0} + (dec_trv ? 6'd0 : {2'd0, dec_src_first});
      q_mat_last[q_wr_ptr] <= {uop_vs1, 1'b0} + (dec_trv ? 6'd1 : {2'd0, dec_src_last});
      q_vl[q_wr_ptr] <= uop_vl;
      q_vstart[q_wr_ptr] <= uop_vstart;
      q_s0[q_wr_ptr] <= dec_s0;
      q_sn[q_wr_ptr] <= dec_sn;
    end
  end

endmodule
