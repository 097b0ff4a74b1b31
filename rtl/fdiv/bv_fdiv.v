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
    input wire clk,
    input wire rst_n,

    // Launch
    input wire seq_fdiv_valid,
    output wire fdiv_ready,
    input wire [UOP_W-1:0] seq_alu_uop,
    input wire [3:0] seq_alu_tag,

    // Permissions
    input wire [16*64-1:0] seq_rd_ok,
    input wire [16*64-1:0] seq_wr_ok,

    // Register file reads: vs1, vs2
    output wire [1:0] fdiv_rd_valid,
    output wire [1:0] fdiv_rd_mask_en,
    output wire [2*6-1:0] fdiv_rd_slice,
    output wire [2*4-1:0] fdiv_rd_tag,
    output wire [2*9-1:0] fdiv_rd_mask_idx,
    input wire [1:0] vrf_rd_grant,
    input wire [1:0] vrf_rd_valid,
    input wire [2*256-1:0] vrf_rd_data,
    input wire [2*32-1:0] vrf_rd_mask,

    // Register file write
    output wire fdiv_wr_valid,
    output wire [5:0] fdiv_wr_slice,
    output wire [3:0] fdiv_wr_tag,
    output wire [255:0] fdiv_wr_data,
    output wire [31:0] fdiv_wr_be,
    input wire vrf_wr_grant,

    // Broadcasts and completion
    output wire fdiv_rdb_valid,
    output wire [3:0] fdiv_rdb_tag,
    output wire [63:0] fdiv_rdb_slices,
    output reg fdiv_wrb_valid,
    output reg [3:0] fdiv_wrb_tag,
    output reg [63:0] fdiv_wrb_slices,
    output reg fdiv_cmp_valid,
    output reg [3:0] fdiv_cmp_tag,
    output reg [4:0] fdiv_cmp_fflags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NQ = 2;
  localparam integer NREQ = 2;
  localparam integer REQ_VS1 = 0;
  localparam integer REQ_VS2 = 1;
  localparam integer WBUF_DEPTH = 2;
  localparam [1:0] WBUF_LIMIT = 2'd2;
  localparam integer MW = (BV_HAS_FP64 != 0) ? 53 : 24;

  integer i;
  integer j;

  // Launch fields
  wire [5:0] uop_op = seq_alu_uop[BV_UOP_OP_LSB+:BV_UOP_OP_W];
  wire [1:0] uop_sew = seq_alu_uop[BV_UOP_SEW_LSB+:BV_SEW_W];
  wire [4:0] uop_vd = seq_alu_uop[BV_UOP_VD_LSB+:5];
  wire [4:0] uop_vs1 = seq_alu_uop[BV_UOP_VS1_LSB+:5];
  wire [4:0] uop_vs2 = seq_alu_uop[BV_UOP_VS2_LSB+:5];
  wire uop_vm = seq_alu_uop[BV_UOP_VM_BIT];
  wire uop_vs1_en = seq_alu_uop[BV_UOP_VS1_EN_BIT];
  wire uop_vs2_en = seq_alu_uop[BV_UOP_VS2_EN_BIT];
  wire uop_scalar_en = seq_alu_uop[BV_UOP_SCALAR_EN_BIT];
  wire [9:0] uop_vl = seq_alu_uop[BV_UOP_VL_LSB+:BV_VL_W];
  wire [8:0] uop_vstart = seq_alu_uop[BV_UOP_VSTART_LSB+:BV_VSTART_W];
  wire [2:0] uop_frm = seq_alu_uop[BV_UOP_FRM_LSB+:BV_RM_W];
  wire [63:0] uop_scalar = seq_alu_uop[BV_UOP_SCALAR_LSB+:64];
  wire [1:0] uop_v0_set = seq_alu_uop[BV_UOP_RDSET_LSB+:2];

  // An f-register value that is not NaN-boxed reads as the canonical NaN,
  // then the scalar is copied into every element position of a lane
  reg [63:0] dec_scalar;
  always @(*) begin
    case (uop_sew)
      BV_SEW_16: dec_scalar = {4{(&uop_scalar[63:16]) ? uop_scalar[15:0] : 16'h7e00}};
      BV_SEW_32: dec_scalar = {2{(&uop_scalar[63:32]) ? uop_scalar[31:0] : 32'h7fc0_0000}};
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

  // Micro-op queue
  reg q_valid[0:NQ-1];
  reg [3:0] q_tag[0:NQ-1];
  reg [5:0] q_op[0:NQ-1];
  reg [1:0] q_sew[0:NQ-1];
  reg [2:0] q_frm[0:NQ-1];
  reg q_vm[0:NQ-1];
  reg q_vs1_en[0:NQ-1];
  reg q_vs2_en[0:NQ-1];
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
  wire launch = seq_fdiv_valid & fdiv_ready;
  assign fdiv_ready = out_of_reset & ~(q_valid[0] & q_valid[1]);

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
  reg p;

  always @(*) begin
    for (i = 0; i < NREQ; i = i + 1) begin
      p = req_ptr[i];
      job_valid[i] = q_valid[p] & ~q_req_done[p][i];
      job_tag[i] = q_tag[p];
      if (i == REQ_VS1) begin
        job_need[i] = q_vs1_en[p];
        jreg = q_vs1[p];
        job_mask_en[i] = 1'b0;
        job_v0_set[i] = 2'd0;
      end else begin
        job_need[i] = q_vs2_en[p];
        jreg = q_vs2[p];
        job_mask_en[i] = ~q_vm[p];
        job_v0_set[i] = q_vm[p] ? 2'd0 : q_v0_set[p];
      end
      job_base[i] = {jreg, 1'b0};
      job_first[i] = {jreg, 1'b0} + {1'b0, q_k0[p]};
      job_last[i] = {jreg, 1'b0} + {1'b0, q_kn[p]};
      job_mask_shift[i] = 3'd5 - {1'b0, q_sew[p]};
    end
  end

  genvar g;
  generate
    for (g = 0; g < NREQ; g = g + 1) begin : g_req
      bv_vrf_req #(
          .DEPTH(2)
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
          .req_valid(fdiv_rd_valid[g]),
          .req_slice(fdiv_rd_slice[g*6+:6]),
          .req_tag(fdiv_rd_tag[g*4+:4]),
          .req_mask_en(fdiv_rd_mask_en[g]),
          .req_mask_idx(fdiv_rd_mask_idx[g*9+:9]),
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
  wire [1:0] rd_grant = fdiv_rd_valid & vrf_rd_grant;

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
          rem_next[i][j][fdiv_rd_slice[i*6+:6]] = 1'b0;
        end
      end
      v0_rem_next[j] = v0_rem[j];
      if (job_done[REQ_VS2] && req_ptr[REQ_VS2] == j[0]) begin
        v0_rem_next[j] = 64'd0;
      end
      union_now  = v0_rem[j] | rem[REQ_VS1][j] | rem[REQ_VS2][j];
      union_next = v0_rem_next[j] | rem_next[REQ_VS1][j] | rem_next[REQ_VS2][j];
      rdb_new[j] = union_now & ~union_next;
    end
  end

  assign fdiv_rdb_valid = (rdb_pend[0] != 64'd0) | (rdb_pend[1] != 64'd0);
  assign fdiv_rdb_tag = q_tag[rdb_sel];
  assign fdiv_rdb_slices = rdb_pend[rdb_sel];

  // Issue of one step
  reg iss_ptr;
  reg iss_started;
  reg [4:0] iss_k_q;
  reg [1:0] wres;
  reg step_busy;
  reg step_new;
  wire [3:0] lane_busy;
  wire step_done = step_busy & ~step_new & (lane_busy == 4'd0);

  wire i_valid = q_valid[iss_ptr] & ~q_issued[iss_ptr];
  wire [4:0] i_k = iss_started ? iss_k_q : q_k0[iss_ptr];
  wire i_last = (i_k == q_kn[iss_ptr]);
  wire [1:0] i_sew = q_sew[iss_ptr];
  wire need_vs1 = q_vs1_en[iss_ptr];
  wire need_vs2 = q_vs2_en[iss_ptr];
  wire i_fire = i_valid & (~need_vs1 | (opq_count[REQ_VS1] != 3'd0)) &
      (~need_vs2 | (opq_count[REQ_VS2] != 3'd0)) & (~step_busy | step_done) &
      (wres < WBUF_LIMIT);

  assign opq_pop[REQ_VS1] = i_fire & need_vs1;
  assign opq_pop[REQ_VS2] = i_fire & need_vs2;

  // Element activity from v0, vstart and vl
  reg [15:0] slot_act;
  reg [31:0] i_be;
  reg [ 9:0] elem_idx;
  reg [ 4:0] n_elem;
  reg [ 3:0] ebytes;
  reg        act;
  reg [ 8:0] elem_base;
  // Byte positions stay below 32 for legal element counts
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ 7:0] byte_pos;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    n_elem = 5'd16 >> (i_sew - 2'd1);
    ebytes = 4'd1 << i_sew;
    elem_base = {i_k, 4'd0} >> (i_sew - 2'd1);
    slot_act = 16'd0;
    i_be = 32'd0;
    for (j = 0; j < 16; j = j + 1) begin
      elem_idx = {1'b0, elem_base} + j[9:0];
      act = (j < n_elem) && (elem_idx >= {1'b0, q_vstart[iss_ptr]}) &&
          (elem_idx < q_vl[iss_ptr]) && (q_vm[iss_ptr] || opq_mask[REQ_VS2][j]);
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
  wire i_rdiv = (q_op[iss_ptr] == BV_FDIV_RDIV);
  wire [255:0] scalar_slice = {4{q_scalar[iss_ptr]}};
  wire [255:0] dividend = i_rdiv ? scalar_slice : opq_data[REQ_VS2];
  wire [255:0] divisor = i_rdiv ? opq_data[REQ_VS2] :
      (q_scalar_en[iss_ptr] ? scalar_slice : opq_data[REQ_VS1]);

  // Step registers
  reg [3:0] step_tag;
  reg [5:0] step_slice;
  reg [31:0] step_be;
  reg step_last;
  reg [4:0] flag_acc;
  wire [255:0] step_res;
  wire [4:0] step_flags_lane[0:3];
  wire [4:0] step_flags = step_flags_lane[0] | step_flags_lane[1] | step_flags_lane[2] |
      step_flags_lane[3];

  always @(posedge clk) begin
    if (i_fire) begin
      step_tag <= q_tag[iss_ptr];
      step_slice <= {q_vd[iss_ptr], 1'b0} + {1'b0, i_k};
      step_be <= i_be;
      step_last <= i_last;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_busy <= 1'b0;
      step_new  <= 1'b0;
      flag_acc  <= 5'd0;
    end else begin
      step_new <= i_fire;
      if (i_fire) begin
        step_busy <= 1'b1;
      end else if (step_done) begin
        step_busy <= 1'b0;
      end
      if (step_done) begin
        flag_acc <= step_last ? 5'd0 : (flag_acc | step_flags);
      end
    end
  end

  // Lanes
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_lane
      bv_fdiv_lane #(
          .MW(MW),
          .HAS_FP64(BV_HAS_FP64),
          .HAS_FP16(BV_HAS_FP16)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .lane_start(i_fire),
          .lane_fmt(i_sew),
          .lane_sqrt(q_op[iss_ptr] == BV_FDIV_SQRT),
          .lane_rm(q_frm[iss_ptr]),
          .lane_a(dividend[g*64+:64]),
          .lane_b(divisor[g*64+:64]),
          .lane_act(slot_act[g*4+:4]),
          .lane_busy(lane_busy[g]),
          .lane_res(step_res[g*64+:64]),
          .lane_flags(step_flags_lane[g])
      );
    end
  endgenerate

  // Write buffer
  localparam integer WB_W = 6 + 256 + 32 + 4 + 1 + 5;
  reg [WB_W-1:0] wbuf[0:WBUF_DEPTH-1];
  reg wb_rd;
  reg wb_wr;
  reg [1:0] wb_count;
  reg wr_hold;
  wire [WB_W-1:0] wb_head = wbuf[wb_rd];
  wire wb_last = wb_head[5];
  wire [4:0] wb_flags = wb_head[4:0];
  wire wb_pop = fdiv_wr_valid & vrf_wr_grant;

  assign fdiv_wr_slice = wb_head[WB_W-1-:6];
  assign fdiv_wr_data = wb_head[WB_W-7-:256];
  assign fdiv_wr_be = wb_head[WB_W-263-:32];
  assign fdiv_wr_tag = wb_head[WB_W-295-:4];
  assign fdiv_wr_valid = (wb_count != 2'd0) & (wr_hold | seq_wr_ok[{fdiv_wr_tag, fdiv_wr_slice}]);

  always @(posedge clk) begin
    if (step_done) begin
      wbuf[wb_wr] <= {step_slice, step_res, step_be, step_tag, step_last, flag_acc | step_flags};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_rd <= 1'b0;
      wb_wr <= 1'b0;
      wb_count <= 2'd0;
      wr_hold <= 1'b0;
      wres <= 2'd0;
    end else begin
      wr_hold <= fdiv_wr_valid & ~vrf_wr_grant;
      if (step_done) begin
        wb_wr <= ~wb_wr;
      end
      if (wb_pop) begin
        wb_rd <= ~wb_rd;
      end
      wb_count <= wb_count + {1'b0, step_done} - {1'b0, wb_pop};
      wres <= wres + {1'b0, i_fire} - {1'b0, wb_pop};
    end
  end

  // Write broadcast, then completion
  reg cmp_pend;
  reg [3:0] cmp_pend_tag;
  reg [4:0] cmp_pend_flags;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdiv_wrb_valid <= 1'b0;
      fdiv_wrb_tag <= 4'd0;
      fdiv_wrb_slices <= 64'd0;
      cmp_pend <= 1'b0;
      cmp_pend_tag <= 4'd0;
      cmp_pend_flags <= 5'd0;
      fdiv_cmp_valid <= 1'b0;
      fdiv_cmp_tag <= 4'd0;
      fdiv_cmp_fflags <= 5'd0;
    end else begin
      fdiv_wrb_valid <= wb_pop;
      fdiv_wrb_tag <= fdiv_wr_tag;
      fdiv_wrb_slices <= 64'd1 << fdiv_wr_slice;
      cmp_pend <= wb_pop & wb_last;
      cmp_pend_tag <= fdiv_wr_tag;
      cmp_pend_flags <= wb_flags;
      fdiv_cmp_valid <= cmp_pend;
      fdiv_cmp_tag <= cmp_pend_tag;
      fdiv_cmp_fflags <= cmp_pend_flags;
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
    end else begin
      // Read progress
      for (i = 0; i < NQ; i = i + 1) begin
        for (j = 0; j < NREQ; j = j + 1) begin
          rem[j][i] <= rem_next[j][i];
        end
        v0_rem[i]   <= v0_rem_next[i];
        rdb_pend[i] <= ((fdiv_rdb_valid && rdb_sel == i[0]) ? 64'd0 : rdb_pend[i]) | rdb_new[i];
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
            {uop_vs1, 1'b0} + {1'b0, dec_k0}, {uop_vs1, 1'b0} + {1'b0, dec_kn}
        ) : 64'd0;
        rem[REQ_VS2][q_wr_ptr] <= uop_vs2_en ? range_mask(
            {uop_vs2, 1'b0} + {1'b0, dec_k0}, {uop_vs2, 1'b0} + {1'b0, dec_kn}
        ) : 64'd0;
        v0_rem[q_wr_ptr] <= uop_vm ? 64'd0 : {62'd0, uop_v0_set};
      end
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      q_tag[q_wr_ptr] <= seq_alu_tag;
      q_op[q_wr_ptr] <= uop_op;
      q_sew[q_wr_ptr] <= uop_sew;
      q_frm[q_wr_ptr] <= uop_frm;
      q_vm[q_wr_ptr] <= uop_vm;
      q_vs1_en[q_wr_ptr] <= uop_vs1_en;
      q_vs2_en[q_wr_ptr] <= uop_vs2_en;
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
