// Permutation, reduction and mask unit behind a two-entry micro-op queue
//
// One micro-op runs at a time. Its three requesters first load the short operands
// (mask registers, the scalar element of vs1, element 0 of vs2) into local
// buffers, then a step engine produces one destination slice, one mask slice or one
// reduced source slice a cycle. Results leave through a single write register.
// Every read and write is broadcast when the micro-op completes, because mask
// producers and reductions do not finish their slices in order.
module bv_perm #(
    parameter integer UOP_W = 330
) (
    input wire clk,
    input wire rst_n,

    // Launch
    input wire seq_perm_valid,
    output wire perm_ready,
    input wire [UOP_W-1:0] seq_alu_uop,
    input wire [3:0] seq_alu_tag,

    // Permissions
    input wire [16*64-1:0] seq_rd_ok,
    input wire [16*64-1:0] seq_wr_ok,

    // Register file reads: vs1 or v0, vs2, old vd
    output wire [2:0] perm_rd_valid,
    output wire [2:0] perm_rd_mask_en,
    output wire [3*6-1:0] perm_rd_slice,
    output wire [3*4-1:0] perm_rd_tag,
    output wire [3*9-1:0] perm_rd_mask_idx,
    input wire [2:0] vrf_rd_grant,
    input wire [2:0] vrf_rd_valid,
    input wire [3*256-1:0] vrf_rd_data,
    input wire [3*32-1:0] vrf_rd_mask,

    // Register file write
    output wire perm_wr_valid,
    output wire [5:0] perm_wr_slice,
    output wire [3:0] perm_wr_tag,
    output wire [255:0] perm_wr_data,
    output wire [31:0] perm_wr_be,
    input wire vrf_wr_grant,

    // Broadcasts and completion
    output reg perm_rdb_valid,
    output reg [3:0] perm_rdb_tag,
    output reg [63:0] perm_rdb_slices,
    output reg perm_wrb_valid,
    output reg [3:0] perm_wrb_tag,
    output reg [63:0] perm_wrb_slices,
    output reg perm_cmp_valid,
    output reg [3:0] perm_cmp_tag,
    output wire [4:0] perm_cmp_fflags,

    // Scalar result to bv_disp
    output reg perm_xres_valid,
    output reg [63:0] perm_xres_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NREQ = 3;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_RUN = 3'd1;
  localparam [2:0] S_TAIL = 3'd2;
  localparam [2:0] S_DRAIN = 3'd3;
  localparam [2:0] S_BCAST = 3'd4;
  localparam [2:0] S_CMP = 3'd5;

  // Micro-op queue
  reg q_valid[0:1];
  reg [UOP_W-1:0] q_uop[0:1];
  reg [3:0] q_tag[0:1];
  reg q_wr_ptr;
  reg q_head;
  reg out_of_reset;
  reg [2:0] state;

  wire launch = seq_perm_valid & perm_ready;
  wire retire = (state == S_CMP);
  assign perm_ready = out_of_reset & ~(q_valid[0] & q_valid[1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
      q_valid[0] <= 1'b0;
      q_valid[1] <= 1'b0;
      q_wr_ptr <= 1'b0;
      q_head <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
      if (launch) begin
        q_valid[q_wr_ptr] <= 1'b1;
        q_wr_ptr <= ~q_wr_ptr;
      end
      if (retire) begin
        q_valid[q_head] <= 1'b0;
        q_head <= ~q_head;
      end
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      q_uop[q_wr_ptr] <= seq_alu_uop;
      q_tag[q_wr_ptr] <= seq_alu_tag;
    end
  end

  // Head decode
  wire [UOP_W-1:0] head = q_uop[q_head];
  wire [5:0] h_op = head[BV_UOP_OP_LSB+:BV_UOP_OP_W];
  wire [1:0] h_sew = head[BV_UOP_SEW_LSB+:BV_SEW_W];
  wire [4:0] h_vd = head[BV_UOP_VD_LSB+:5];
  wire [4:0] h_vs1 = head[BV_UOP_VS1_LSB+:5];
  wire [4:0] h_vs2 = head[BV_UOP_VS2_LSB+:5];
  wire h_vm = head[BV_UOP_VM_BIT];
  wire h_vd_wr = head[BV_UOP_VD_WR_BIT];
  wire [9:0] h_vl = head[BV_UOP_VL_LSB+:BV_VL_W];
  wire [8:0] h_vstart = head[BV_UOP_VSTART_LSB+:BV_VSTART_W];
  wire [63:0] h_scalar = head[BV_UOP_SCALAR_LSB+:64];
  wire [63:0] h_rdset = head[BV_UOP_RDSET_LSB+:64];
  wire [63:0] h_wrset = head[BV_UOP_WRSET_LSB+:64];

  wire [9:0] h_vl_m1 = h_vl - 10'd1;
  wire h_m0 = h_vstart[8];
  wire h_m1 = h_vl_m1[8];
  wire [1:0] h_mask_n = {1'b0, h_m1} - {1'b0, h_m0} + 2'd1;
  // A legal group has at most 16 slices, so only four bits of the offsets are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] h_first_bytes = {4'd0, h_vstart} << h_sew;
  wire [12:0] h_last_bytes = {3'd0, h_vl_m1} << h_sew;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] h_off_first = h_first_bytes[8:5];
  wire [3:0] h_off_last = h_last_bytes[8:5];

  wire h_mlog = (h_op >= BV_PERM_MANDN) && (h_op <= BV_PERM_MXNOR);
  wire h_msxf = (h_op == BV_PERM_MSBF) || (h_op == BV_PERM_MSIF) || (h_op == BV_PERM_MSOF);
  wire h_cnt = (h_op == BV_PERM_CPOP) || (h_op == BV_PERM_FIRST);
  wire h_iota = (h_op == BV_PERM_IOTA);
  wire h_id = (h_op == BV_PERM_ID);
  wire h_mvxs = (h_op == BV_PERM_MV_X_S) || (h_op == BV_PERM_FMV_F_S);
  wire h_mvsx = (h_op == BV_PERM_MV_S_X) || (h_op == BV_PERM_FMV_S_F);
  wire h_red = (h_op >= BV_PERM_REDSUM) && (h_op <= BV_PERM_WREDSUM);
  wire h_mask_kind = h_mlog | h_msxf | h_cnt | h_iota;
  wire h_mask_steps = h_mlog | h_msxf | h_cnt;
  wire h_v0_pre = (h_msxf | h_cnt | h_iota | h_id) & ~h_vm;
  wire h_built = h_mask_kind | h_id | h_mvxs | h_mvsx | h_red;

  // Current micro-op
  reg [3:0] cur_tag;
  reg [5:0] cur_op;
  reg [1:0] cur_sew;
  reg [4:0] cur_vd;
  reg cur_vm;
  reg cur_vd_wr;
  reg [9:0] cur_vl;
  reg [8:0] cur_vstart;
  reg [63:0] cur_scalar;
  reg [63:0] cur_rdset;
  reg [63:0] cur_wrset;
  reg cur_mlog;
  reg cur_msxf;
  reg cur_cnt;
  reg cur_iota;
  reg cur_id;
  reg cur_mvxs;
  reg cur_mvsx;
  reg cur_red;
  reg [3:0] cur_step_last;
  reg [1:0] pre_n[0:NREQ-1];
  reg pre_slot[0:NREQ-1];
  reg [1:0] pre_cnt[0:NREQ-1];

  // Requester jobs
  reg job_need_q[0:NREQ-1];
  reg [5:0] job_first_q[0:NREQ-1];
  reg [5:0] job_last_q[0:NREQ-1];
  reg job_mask_en_q;
  reg [5:0] job_base_q;
  reg [2:0] job_shift_q;
  reg [1:0] job_v0_set_q;
  reg [NREQ-1:0] job_done_q;
  wire [NREQ-1:0] job_done;
  reg [NREQ-1:0] opq_pop;
  wire [255:0] opq_data[0:NREQ-1];
  wire [31:0] opq_mask[0:NREQ-1];
  wire [2:0] opq_count[0:NREQ-1];

  genvar g;
  generate
    for (g = 0; g < NREQ; g = g + 1) begin : g_req
      bv_vrf_req #(
          .DEPTH(6)
      ) u_req (
          .clk(clk),
          .rst_n(rst_n),
          .job_valid((state == S_RUN) & ~job_done_q[g]),
          .job_need(job_need_q[g]),
          .job_first(job_first_q[g]),
          .job_last(job_last_q[g]),
          .job_tag(cur_tag),
          .job_mask_en((g == 1) & job_mask_en_q),
          .job_base(job_base_q),
          .job_mask_shift(job_shift_q),
          .job_v0_set((g == 1) ? job_v0_set_q : 2'd0),
          .job_done(job_done[g]),
          .seq_rd_ok(seq_rd_ok),
          .req_valid(perm_rd_valid[g]),
          .req_slice(perm_rd_slice[g*6+:6]),
          .req_tag(perm_rd_tag[g*4+:4]),
          .req_mask_en(perm_rd_mask_en[g]),
          .req_mask_idx(perm_rd_mask_idx[g*9+:9]),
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

  // Operand buffers
  reg [255:0] buf_lo[0:NREQ-1];
  reg [255:0] buf_hi[0:NREQ-1];
  reg [NREQ-1:0] pre_take;
  integer r;

  always @(*) begin
    for (r = 0; r < NREQ; r = r + 1) begin
      pre_take[r] = (state == S_RUN) && (pre_cnt[r] != pre_n[r]) && (opq_count[r] != 3'd0);
    end
  end
  wire preloaded = (pre_cnt[0] == pre_n[0]) && (pre_cnt[1] == pre_n[1]) && (pre_cnt[2] == pre_n[2]);

  always @(posedge clk) begin
    for (r = 0; r < NREQ; r = r + 1) begin
      if (pre_take[r]) begin
        if (pre_slot[r] ^ pre_cnt[r][0]) buf_hi[r] <= opq_data[r];
        else buf_lo[r] <= opq_data[r];
      end
    end
  end

  // Step engine
  reg [3:0] step;
  reg steps_done;
  wire step_sel = step[0];
  wire step_writes = cur_mlog | cur_msxf | cur_iota | cur_id | cur_mvsx;
  reg wr_v_q;
  reg [5:0] wr_slice_q;
  reg [255:0] wr_data_q;
  reg [31:0] wr_be_q;
  wire wr_ok = seq_wr_ok[{cur_tag, wr_slice_q}];
  assign perm_wr_valid = wr_v_q & wr_ok;
  wire wr_free = ~wr_v_q | (perm_wr_valid & vrf_wr_grant);
  wire step_go = (state == S_RUN) && preloaded && !steps_done && (!step_writes || wr_free) &&
      (!cur_red || (opq_count[1] != 3'd0));
  wire step_end = step_go && (step == cur_step_last);

  always @(*) begin
    for (r = 0; r < NREQ; r = r + 1) opq_pop[r] = pre_take[r];
    if (step_go && cur_red) opq_pop[1] = 1'b1;
  end

  // Body of the mask registers
  wire [511:0] body_all = ({512{1'b1}} << cur_vstart) & ~({512{1'b1}} << cur_vl);
  wire [255:0] body_slice = step_sel ? body_all[511:256] : body_all[255:0];

  // Mask slice
  reg found_q;
  wire [255:0] mask_res;
  wire mask_found;
  wire [8:0] mask_pop;
  wire mask_any;
  wire [7:0] mask_first;

  bv_perm_mask u_mask (
      .op(cur_op),
      .vm(cur_vm),
      .body(body_slice),
      .v0(step_sel ? buf_hi[0] : buf_lo[0]),
      .vs1(step_sel ? buf_hi[0] : buf_lo[0]),
      .vs2(step_sel ? buf_hi[1] : buf_lo[1]),
      .old(step_sel ? buf_hi[2] : buf_lo[2]),
      .found_in(found_q),
      .res(mask_res),
      .found_out(mask_found),
      .pop(mask_pop),
      .any(mask_any),
      .first_idx(mask_first)
  );

  // viota and vid slice
  reg  [  9:0] iota_cnt_q;
  wire [255:0] elem_data;
  wire [ 31:0] elem_be;
  wire [  9:0] elem_cnt;

  bv_perm_elem u_elem (
      .sew(cur_sew),
      .iota(cur_iota),
      .vm(cur_vm),
      .step(step),
      .vstart(cur_vstart),
      .vl(cur_vl),
      .v0({buf_hi[0], buf_lo[0]}),
      .src({buf_hi[1], buf_lo[1]}),
      .cnt_in(iota_cnt_q),
      .data(elem_data),
      .be(elem_be),
      .cnt_out(elem_cnt)
  );

  // Integer reduction
  reg [63:0] acc_q;
  reg [63:0] part_q;
  reg part_v_q;
  wire [63:0] red_part;
  wire [63:0] red_acc_next;
  reg [31:0] red_act;
  wire [2:0] red_shift = 3'd5 - {1'b0, cur_sew};
  wire [9:0] red_base = {6'd0, step} << red_shift;
  integer j;

  always @(*) begin
    for (j = 0; j < 32; j = j + 1) begin
      red_act[j] = ((red_base + j[9:0]) < cur_vl) && (cur_vm || opq_mask[1][j]);
    end
  end

  bv_perm_red u_red (
      .op(cur_op),
      .sew(cur_sew),
      .data(opq_data[1]),
      .act(red_act),
      .part(red_part),
      .acc(acc_q),
      .acc_part(part_q),
      .acc_next(red_acc_next)
  );

  // Start value: element 0 of vs1 at the destination width
  wire red_wide = (cur_op == BV_PERM_WREDSUMU) || (cur_op == BV_PERM_WREDSUM);
  wire [1:0] red_wsew = cur_sew + {1'b0, red_wide};
  wire red_sign = (cur_op == BV_PERM_REDMIN) || (cur_op == BV_PERM_REDMAX);
  reg [63:0] red_init;
  always @(*) begin
    case (red_wsew)
      2'd0: red_init = {{56{red_sign & opq_data[0][7]}}, opq_data[0][7:0]};
      2'd1: red_init = {{48{red_sign & opq_data[0][15]}}, opq_data[0][15:0]};
      2'd2: red_init = {{32{red_sign & opq_data[0][31]}}, opq_data[0][31:0]};
      default: red_init = opq_data[0][63:0];
    endcase
  end

  // Element 0 size and scalar forms
  function automatic [31:0] elem0_be;
    input [1:0] width;
    begin
      elem0_be = (32'd1 << (6'd1 << width)) - 32'd1;
    end
  endfunction

  reg [63:0] move_in;
  always @(*) begin
    move_in = cur_scalar;
    if (cur_op == BV_PERM_FMV_S_F) begin
      case (cur_sew)
        2'd1: if (cur_scalar[63:16] != {48{1'b1}}) move_in = 64'h7e00;
        2'd2: if (cur_scalar[63:32] != {32{1'b1}}) move_in = 64'h7fc0_0000;
        default: move_in = cur_scalar;
      endcase
    end
  end

  reg [63:0] move_out;
  always @(*) begin
    if (cur_op == BV_PERM_FMV_F_S) begin
      case (cur_sew)
        2'd0: move_out = {{56{1'b1}}, buf_lo[1][7:0]};
        2'd1: move_out = {{48{1'b1}}, buf_lo[1][15:0]};
        2'd2: move_out = {{32{1'b1}}, buf_lo[1][31:0]};
        default: move_out = buf_lo[1][63:0];
      endcase
    end else begin
      case (cur_sew)
        2'd0: move_out = {{56{buf_lo[1][7]}}, buf_lo[1][7:0]};
        2'd1: move_out = {{48{buf_lo[1][15]}}, buf_lo[1][15:0]};
        2'd2: move_out = {{32{buf_lo[1][31]}}, buf_lo[1][31:0]};
        default: move_out = buf_lo[1][63:0];
      endcase
    end
  end

  // Counts of vcpop and vfirst
  reg [9:0] pop_q;
  reg first_found_q;
  reg [8:0] first_pos_q;

  // Control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      job_done_q <= {NREQ{1'b0}};
      steps_done <= 1'b0;
      step <= 4'd0;
      part_v_q <= 1'b0;
      wr_v_q <= 1'b0;
      found_q <= 1'b0;
      first_found_q <= 1'b0;
      perm_rdb_valid <= 1'b0;
      perm_wrb_valid <= 1'b0;
      perm_cmp_valid <= 1'b0;
      perm_xres_valid <= 1'b0;
      for (r = 0; r < NREQ; r = r + 1) begin
        pre_cnt[r] <= 2'd0;
        pre_n[r]   <= 2'd0;
      end
    end else begin
      perm_rdb_valid <= 1'b0;
      perm_wrb_valid <= 1'b0;
      perm_cmp_valid <= 1'b0;
      perm_xres_valid <= 1'b0;
      job_done_q <= job_done_q | ((state == S_RUN) ? job_done : {NREQ{1'b0}});
      for (r = 0; r < NREQ; r = r + 1) begin
        if (pre_take[r]) pre_cnt[r] <= pre_cnt[r] + 2'd1;
      end
      if (perm_wr_valid && vrf_wr_grant) wr_v_q <= 1'b0;
      part_v_q <= step_go & cur_red;

      case (state)
        S_IDLE: begin
          if (q_valid[q_head]) begin
            state <= S_RUN;
            job_done_q <= {NREQ{1'b0}};
            steps_done <= !h_built;
            step <= h_mask_steps ? {3'd0, h_m0} : (h_id | h_iota) ? h_off_first : 4'd0;
            found_q <= 1'b0;
            first_found_q <= 1'b0;
            pre_cnt[0] <= 2'd0;
            pre_cnt[1] <= 2'd0;
            pre_cnt[2] <= 2'd0;
            pre_n[0] <= h_red ? 2'd1 : (h_mlog | h_v0_pre) ? h_mask_n : 2'd0;
            pre_n[1] <= h_mask_kind ? h_mask_n : h_mvxs ? 2'd1 : 2'd0;
            pre_n[2] <= (h_mlog | h_msxf) ? h_mask_n : 2'd0;
          end
        end
        S_RUN: begin
          if (step_go) begin
            if (step_end) begin
              steps_done <= 1'b1;
              state <= S_TAIL;
            end else begin
              step <= step + 4'd1;
            end
            if (step_writes) wr_v_q <= 1'b1;
            if (cur_msxf) found_q <= mask_found;
            if (cur_cnt && mask_any && !first_found_q) begin
              first_found_q <= 1'b1;
            end
            if (cur_mvxs) perm_xres_valid <= 1'b1;
          end else if (steps_done) begin
            state <= S_TAIL;
          end
        end
        S_TAIL: begin
          if (cur_red) begin
            if (!part_v_q && wr_free) begin
              wr_v_q <= 1'b1;
              state  <= S_DRAIN;
            end
          end else begin
            if (cur_cnt) perm_xres_valid <= 1'b1;
            state <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          if (!wr_v_q && (job_done_q == {NREQ{1'b0}} - 1'b1)) begin
            state <= S_BCAST;
            perm_rdb_valid <= (cur_rdset != 64'd0);
            perm_wrb_valid <= cur_vd_wr && (cur_wrset != 64'd0);
          end
        end
        S_BCAST: begin
          state <= S_CMP;
          perm_cmp_valid <= 1'b1;
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  // Payload registers
  always @(posedge clk) begin
    if (state == S_IDLE && q_valid[q_head]) begin
      cur_tag <= q_tag[q_head];
      cur_op <= h_op;
      cur_sew <= h_sew;
      cur_vd <= h_vd;
      cur_vm <= h_vm;
      cur_vd_wr <= h_vd_wr;
      cur_vl <= h_vl;
      cur_vstart <= h_vstart;
      cur_scalar <= h_scalar;
      cur_rdset <= h_rdset;
      cur_wrset <= h_wrset;
      cur_mlog <= h_mlog;
      cur_msxf <= h_msxf;
      cur_cnt <= h_cnt;
      cur_iota <= h_iota;
      cur_id <= h_id;
      cur_mvxs <= h_mvxs;
      cur_mvsx <= h_mvsx;
      cur_red <= h_red;
      cur_step_last <= h_mask_steps ? {3'd0, h_m1} : (h_id | h_iota | h_red) ? h_off_last : 4'd0;
      pre_slot[0] <= h_red ? 1'b0 : h_m0;
      pre_slot[1] <= h_mask_kind ? h_m0 : 1'b0;
      pre_slot[2] <= h_m0;
      job_need_q[0] <= h_red | h_mlog | h_v0_pre;
      job_first_q[0] <= h_red ? {h_vs1, 1'b0} : h_mlog ? {h_vs1, h_m0} : {5'd0, h_m0};
      job_last_q[0] <= h_red ? {h_vs1, 1'b0} : h_mlog ? {h_vs1, h_m1} : {5'd0, h_m1};
      job_need_q[1] <= h_mask_kind | h_mvxs | h_red;
      job_first_q[1] <= {h_vs2, h_mask_kind & h_m0};
      job_last_q[1] <= h_mask_kind ? {h_vs2, h_m1} : h_red ? {h_vs2, 1'b0} + {2'd0, h_off_last}
          : {h_vs2, 1'b0};
      job_need_q[2] <= h_mlog | h_msxf;
      job_first_q[2] <= {h_vd, h_m0};
      job_last_q[2] <= {h_vd, h_m1};
      job_mask_en_q <= h_red & ~h_vm;
      job_base_q <= {h_vs2, 1'b0};
      job_shift_q <= 3'd5 - {1'b0, h_sew};
      job_v0_set_q <= (h_red & ~h_vm) ? {h_m1, 1'b1} : 2'd0;
    end

    if (pre_take[0] && cur_red) acc_q <= red_init;
    if (part_v_q) acc_q <= red_acc_next;
    if (step_go && cur_red) part_q <= red_part;
    if (state == S_IDLE) begin
      iota_cnt_q <= 10'd0;
      pop_q <= 10'd0;
    end
    if (step_go && cur_iota) iota_cnt_q <= elem_cnt;
    if (step_go && cur_cnt) begin
      pop_q <= pop_q + {1'b0, mask_pop};
      if (mask_any && !first_found_q) first_pos_q <= {step_sel, mask_first};
    end

    // Write register
    if (step_go && step_writes) begin
      wr_slice_q <= {cur_vd, 1'b0} + {2'd0, step};
      if (cur_mlog || cur_msxf) begin
        wr_data_q <= mask_res;
        wr_be_q   <= {32{1'b1}};
      end else if (cur_mvsx) begin
        wr_data_q <= {192'd0, move_in};
        wr_be_q   <= elem0_be(cur_sew);
      end else begin
        wr_data_q <= elem_data;
        wr_be_q   <= elem_be;
      end
    end
    if (state == S_TAIL && cur_red && !part_v_q && wr_free) begin
      wr_slice_q <= {cur_vd, 1'b0};
      wr_data_q  <= {192'd0, acc_q};
      wr_be_q    <= elem0_be(red_wsew);
    end

    // Scalar result
    if (step_go && cur_mvxs) perm_xres_data <= move_out;
    if (state == S_TAIL && cur_cnt) begin
      if (cur_op == BV_PERM_CPOP) perm_xres_data <= {54'd0, pop_q};
      else perm_xres_data <= first_found_q ? {55'd0, first_pos_q} : {64{1'b1}};
    end

    // Broadcast payload
    if (state == S_DRAIN) begin
      perm_rdb_tag <= cur_tag;
      perm_rdb_slices <= cur_rdset;
      perm_wrb_tag <= cur_tag;
      perm_wrb_slices <= cur_wrset;
      perm_cmp_tag <= cur_tag;
    end
  end

  assign perm_wr_slice = wr_slice_q;
  assign perm_wr_tag = cur_tag;
  assign perm_wr_data = wr_data_q;
  assign perm_wr_be = wr_be_q;
  assign perm_cmp_fflags = 5'd0;

endmodule
