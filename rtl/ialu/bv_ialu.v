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
    input wire clk,
    input wire rst_n,

    // Launch
    input wire seq_ialu_valid,
    output wire ialu_ready,
    input wire [UOP_W-1:0] seq_alu_uop,
    input wire [3:0] seq_alu_tag,

    // Permissions
    input wire [16*64-1:0] seq_rd_ok,
    input wire [16*64-1:0] seq_wr_ok,

    // Register file reads: vs1, vs2, vd
    output wire [2:0] ialu_rd_valid,
    output wire [2:0] ialu_rd_mask_en,
    output wire [3*6-1:0] ialu_rd_slice,
    output wire [3*4-1:0] ialu_rd_tag,
    output wire [3*9-1:0] ialu_rd_mask_idx,
    input wire [2:0] vrf_rd_grant,
    input wire [2:0] vrf_rd_valid,
    input wire [3*256-1:0] vrf_rd_data,
    input wire [3*32-1:0] vrf_rd_mask,

    // Register file write
    output wire ialu_wr_valid,
    output wire [5:0] ialu_wr_slice,
    output wire [3:0] ialu_wr_tag,
    output wire [255:0] ialu_wr_data,
    output wire [31:0] ialu_wr_be,
    input wire vrf_wr_grant,

    // Broadcasts and completion
    output wire ialu_rdb_valid,
    output wire [3:0] ialu_rdb_tag,
    output wire [63:0] ialu_rdb_slices,
    output reg ialu_wrb_valid,
    output reg [3:0] ialu_wrb_tag,
    output reg [63:0] ialu_wrb_slices,
    output reg ialu_cmp_valid,
    output reg [3:0] ialu_cmp_tag,
    output reg ialu_cmp_vxsat
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ialu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NQ = 2;
  localparam integer NREQ = 3;
  localparam integer REQ_VS1 = 0;
  localparam integer REQ_VS2 = 1;
  localparam integer REQ_VD = 2;
  localparam integer WBUF_DEPTH = 8;
  localparam [3:0] WBUF_LIMIT = 4'd8;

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
  wire [1:0] uop_vxrm = seq_alu_uop[BV_UOP_VXRM_LSB+:BV_VXRM_W];
  wire [63:0] uop_scalar = seq_alu_uop[BV_UOP_SCALAR_LSB+:64];

  // Decode
  wire [IALU_CTL_W-1:0] dec_ctl;
  wire [1:0] dec_lw;
  wire [1:0] dec_ratio_a;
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
  reg [63:0] dec_scalar;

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

  function automatic [63:0] range_mask;
    input [5:0] first;
    input [5:0] last;
    begin
      range_mask = ({64{1'b1}} << first) & ({64{1'b1}} >> (6'd63 - last));
    end
  endfunction

  // Micro-op queue
  reg q_valid[0:NQ-1];
  reg [3:0] q_tag[0:NQ-1];
  reg [IALU_CTL_W-1:0] q_ctl[0:NQ-1];
  reg [1:0] q_lw[0:NQ-1];
  reg [1:0] q_ratio_a[0:NQ-1];
  reg q_ratio_b[0:NQ-1];
  reg q_sgn_a[0:NQ-1];
  reg q_sgn_b[0:NQ-1];
  reg q_narrow[0:NQ-1];
  reg q_mask_dst[0:NQ-1];
  reg q_v0_data[0:NQ-1];
  reg q_vm[0:NQ-1];
  reg q_vs1_en[0:NQ-1];
  reg q_vs2_en[0:NQ-1];
  reg q_vd_rd[0:NQ-1];
  reg q_scalar_en[0:NQ-1];
  reg [63:0] q_scalar[0:NQ-1];
  reg [4:0] q_vd[0:NQ-1];
  reg [4:0] q_vs2[0:NQ-1];
  reg [9:0] q_vl_last[0:NQ-1];
  reg [8:0] q_vstart[0:NQ-1];
  reg [3:0] q_k0[0:NQ-1];
  reg [3:0] q_kn[0:NQ-1];
  reg [5:0] q_first[0:NQ-1][0:NREQ-1];
  reg [5:0] q_last[0:NQ-1][0:NREQ-1];
  reg [1:0] q_v0_set[0:NQ-1];
  reg q_issued[0:NQ-1];
  reg [NREQ-1:0] q_req_done[0:NQ-1];
  reg q_wr_ptr;
  reg q_head;

  reg out_of_reset;
  wire launch = seq_ialu_valid & ialu_ready;
  assign ialu_ready = out_of_reset & ~(q_valid[0] & q_valid[1]);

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
      case (r)
        REQ_VS1: job_need[r] = q_vs1_en[p];
        REQ_VS2: begin
          job_need[r] = q_vs2_en[p];
          job_mask_en[r] = ~q_vm[p];
          job_v0_set[r] = q_v0_set[p];
          job_mask_shift[r] = 3'd5 - {1'b0, q_lw[p] - q_ratio_a[p]};
        end
        default: job_need[r] = q_vd_rd[p];
      endcase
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
          .req_valid(ialu_rd_valid[g]),
          .req_slice(ialu_rd_slice[g*6+:6]),
          .req_tag(ialu_rd_tag[g*4+:4]),
          .req_mask_en(ialu_rd_mask_en[g]),
          .req_mask_idx(ialu_rd_mask_idx[g*9+:9]),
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

  // Read broadcasts at the last use of each slice: a slice read by two
  // requesters, or v0 read with every vs2 slice, goes out when the last of them
  // is granted
  reg [63:0] rem[0:NQ-1][0:NREQ-1];
  reg [63:0] rem_next[0:NQ-1][0:NREQ-1];
  reg [63:0] v0_rem[0:NQ-1];
  reg [63:0] v0_rem_next[0:NQ-1];
  reg [63:0] rdb_pend[0:NQ-1];
  reg [63:0] rdb_new[0:NQ-1];
  wire rdb_sel = (rdb_pend[q_head] != 64'd0) ? q_head : ~q_head;
  wire [2:0] rd_grant = ialu_rd_valid & vrf_rd_grant;

  always @(*) begin : rdb_form
    integer e;
    integer r;
    reg [63:0] union_now;
    reg [63:0] union_next;
    for (e = 0; e < NQ; e = e + 1) begin
      for (r = 0; r < NREQ; r = r + 1) begin
        rem_next[e][r] = rem[e][r];
        if (rd_grant[r] && req_ptr[r] == e[0]) begin
          rem_next[e][r][ialu_rd_slice[r*6+:6]] = 1'b0;
        end
      end
      v0_rem_next[e] = v0_rem[e];
      if (job_done[REQ_VS2] && req_ptr[REQ_VS2] == e[0]) begin
        v0_rem_next[e] = 64'd0;
      end
      union_now  = v0_rem[e];
      union_next = v0_rem_next[e];
      for (r = 0; r < NREQ; r = r + 1) begin
        union_now  = union_now | rem[e][r];
        union_next = union_next | rem_next[e][r];
      end
      rdb_new[e] = union_now & ~union_next;
    end
  end

  assign ialu_rdb_valid  = (rdb_pend[0] != 64'd0) | (rdb_pend[1] != 64'd0);
  assign ialu_rdb_tag    = q_tag[rdb_sel];
  assign ialu_rdb_slices = rdb_pend[rdb_sel];

  // Issue stage
  reg iss_ptr;
  reg iss_started;
  reg [3:0] iss_k_q;
  reg [2:0] mwr_pend;
  reg [3:0] wres;

  wire i_valid = q_valid[iss_ptr] & ~q_issued[iss_ptr];
  wire [3:0] i_k = iss_started ? iss_k_q : q_k0[iss_ptr];
  wire i_first = (i_k == q_k0[iss_ptr]);
  wire i_last = (i_k == q_kn[iss_ptr]);
  wire [1:0] i_lw = q_lw[iss_ptr];
  wire [1:0] i_ratio_a = q_ratio_a[iss_ptr];
  wire i_ratio_b = q_ratio_b[iss_ptr];
  wire i_narrow = q_narrow[iss_ptr];
  wire i_mask = q_mask_dst[iss_ptr];
  wire [2:0] i_amask = (3'd1 << i_ratio_a) - 3'd1;
  wire [2:0] i_part_a = i_k[2:0] & i_amask;
  wire i_part_b = i_k[0] & i_ratio_b;
  wire [8:0] i_ebase = {5'd0, i_k} << (3'd5 - {1'b0, i_lw});
  wire i_mask_wr = i_last | (i_lw == BV_SEW_8 && i_k == 4'd7);
  wire i_write = i_mask ? i_mask_wr : (i_narrow ? (i_k[0] | i_last) : 1'b1);
  wire need_vs1 = q_vs1_en[iss_ptr];
  wire need_vs2 = q_vs2_en[iss_ptr];
  wire vd_ok = ~(i_mask & i_mask_wr) | (opq_count[REQ_VD] > mwr_pend);
  wire i_fire = i_valid & (~need_vs1 | (opq_count[REQ_VS1] != 3'd0)) &
      (~need_vs2 | (opq_count[REQ_VS2] != 3'd0)) & vd_ok & (~i_write | (wres < WBUF_LIMIT));

  assign opq_pop[REQ_VS1] = i_fire & need_vs1 & (~i_ratio_b | i_k[0] | i_last);
  assign opq_pop[REQ_VS2] = i_fire & need_vs2 & ((i_part_a == i_amask) | i_last);

  // Element activity from v0, vstart and vl
  wire [ 4:0] i_nmask = 5'd31 >> i_lw;
  wire [ 4:0] i_lo = i_first ? (q_vstart[iss_ptr][4:0] & i_nmask) : 5'd0;
  wire [ 4:0] i_hi = i_last ? (q_vl_last[iss_ptr][4:0] & i_nmask) : i_nmask;
  wire [31:0] i_mbits = opq_mask[REQ_VS2] >> ({2'd0, i_part_a} << (3'd5 - {1'b0, i_lw}));
  reg  [31:0] i_wen;
  reg  [31:0] i_vbit_b;
  reg  [31:0] i_wen_b;
  reg  [31:0] i_be;

  always @(*) begin : act_form
    integer j;
    reg [4:0] elem;
    for (j = 0; j < 32; j = j + 1) begin
      i_wen[j] = (j[4:0] >= i_lo) && (j[4:0] <= i_hi) &&
          (q_v0_data[iss_ptr] | q_vm[iss_ptr] | i_mbits[j]);
    end
    for (j = 0; j < 32; j = j + 1) begin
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
  wire [255:0] route_a;
  wire [255:0] route_b;

  bv_ialu_route u_route_a (
      .slice(opq_data[REQ_VS2]),
      .ratio(i_ratio_a),
      .part(i_part_a),
      .lw(i_lw),
      .sgn(q_sgn_a[iss_ptr]),
      .lanes(route_a)
  );

  bv_ialu_route u_route_b (
      .slice(opq_data[REQ_VS1]),
      .ratio({1'b0, i_ratio_b}),
      .part({2'd0, i_part_b}),
      .lw(i_lw),
      .sgn(q_sgn_b[iss_ptr]),
      .lanes(route_b)
  );

  // Operand registers
  reg [255:0] opa_s1;
  reg [255:0] opb_s1;
  reg [31:0] vbit_s1;
  reg [IALU_CTL_W-1:0] ctl_s1;

  always @(posedge clk) begin
    if (i_fire) begin
      opa_s1  <= route_a;
      opb_s1  <= q_scalar_en[iss_ptr] ? {4{q_scalar[iss_ptr]}} : route_b;
      vbit_s1 <= i_vbit_b;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s1 <= {IALU_CTL_W{1'b0}};
    end else if (i_fire) begin
      ctl_s1 <= q_ctl[iss_ptr];
    end
  end

  // Lanes
  wire [255:0] res_s3;
  wire [ 31:0] bits_s3;
  wire [ 31:0] sat_s3;

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_lane
      bv_ialu_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .lane_a_s1(opa_s1[g*64+:64]),
          .lane_b_s1(opb_s1[g*64+:64]),
          .lane_vbit_s1(vbit_s1[g*8+:8]),
          .lane_ctl_s1(ctl_s1),
          .lane_res_s3(res_s3[g*64+:64]),
          .lane_bits_s3(bits_s3[g*8+:8]),
          .lane_sat_s3(sat_s3[g*8+:8])
      );
    end
  endgenerate

  // Step information down the pipeline
  localparam integer META_W = 1 + 4 + 6 + 32 + 32 + 1 + 1 + 1 + 1 + 1 + 8 + 2;
  reg [META_W-1:0] meta[0:2];
  wire [5:0] i_slice = {q_vd[iss_ptr], 1'b0} + (i_mask ? {5'd0, i_ebase[8]} :
      (i_narrow ? {3'd0, i_k[3:1]} : {2'd0, i_k}));
  wire [META_W-1:0] meta_in = {
    i_fire,
    q_tag[iss_ptr],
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
      for (s = 0; s < 3; s = s + 1) begin
        meta[s] <= {META_W{1'b0}};
      end
    end else begin
      meta[0] <= meta_in;
      for (s = 1; s < 3; s = s + 1) begin
        meta[s] <= meta[s-1];
      end
    end
  end

  wire [META_W-1:0] m3 = meta[2];
  wire m_valid = m3[META_W-1];
  wire [3:0] m_tag = m3[META_W-2-:4];
  wire [5:0] m_slice = m3[META_W-6-:6];
  wire [31:0] m_be = m3[META_W-12-:32];
  wire [31:0] m_wen = m3[META_W-44-:32];
  wire m_write = m3[14];
  wire m_last = m3[13];
  wire m_narrow = m3[12];
  wire m_half = m3[11];
  wire m_mask = m3[10];
  wire [7:0] m_ebase = m3[9:2];
  wire [1:0] m_lw = m3[1:0];

  // Narrowing pack, mask assembly and vxsat
  reg [255:0] pack_data;
  reg [255:0] asm_data;
  reg [31:0] asm_be;
  reg [255:0] mask_bits;
  reg [255:0] mask_en;
  reg [255:0] mask_bits_next;
  reg [255:0] mask_en_next;
  reg [31:0] step_bits;
  reg [31:0] wen_b;
  reg sat_acc;
  reg [255:0] out_data;
  reg [31:0] out_be;
  wire step_sat = |(sat_s3 & wen_b);

  always @(*) begin : out_form
    integer j;
    reg [4:0] at;
    pack_data = 256'd0;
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
    for (j = 0; j < 32; j = j + 1) begin
      wen_b[j] = m_wen[j[4:0]>>m_lw];
      at = j[4:0] << m_lw;
      step_bits[j] = bits_s3[at] & m_wen[j];
    end
    mask_bits_next = (mask_bits & ~({224'd0, m_wen} << m_ebase)) | ({224'd0, step_bits} << m_ebase);
    mask_en_next = mask_en | ({224'd0, m_wen} << m_ebase);
    if (m_mask) begin
      out_data = (opq_data[REQ_VD] & ~mask_en_next) | (mask_bits_next & mask_en_next);
      out_be   = 32'hffff_ffff;
    end else if (m_narrow) begin
      for (j = 0; j < 32; j = j + 1) begin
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
      asm_be  <= 32'd0;
      sat_acc <= 1'b0;
      mask_en <= 256'd0;
    end else if (m_valid) begin
      asm_be  <= (m_narrow & ~m_write) ? m_be : 32'd0;
      sat_acc <= m_last ? 1'b0 : (sat_acc | step_sat);
      if (m_mask) begin
        mask_en <= m_write ? 256'd0 : mask_en_next;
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

  // Elastic write buffer
  localparam integer WB_W = 6 + 256 + 32 + 4 + 1 + 1;
  reg [WB_W-1:0] wbuf[0:WBUF_DEPTH-1];
  reg [2:0] wb_rd;
  reg [2:0] wb_wr;
  reg [3:0] wb_count;
  reg wr_hold;
  wire [WB_W-1:0] wb_head = wbuf[wb_rd];
  wire wb_last = wb_head[1];
  wire wb_sat = wb_head[0];
  wire wb_pop = ialu_wr_valid & vrf_wr_grant;

  assign ialu_wr_slice = wb_head[WB_W-1-:6];
  assign ialu_wr_data = wb_head[WB_W-7-:256];
  assign ialu_wr_be = wb_head[WB_W-263-:32];
  assign ialu_wr_tag = wb_head[WB_W-295-:4];
  assign ialu_wr_valid = (wb_count != 4'd0) & (wr_hold | seq_wr_ok[{ialu_wr_tag, ialu_wr_slice}]);

  always @(posedge clk) begin
    if (res_push) begin
      wbuf[wb_wr] <= {m_slice, out_data, out_be, m_tag, m_last, sat_acc | step_sat};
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
      wr_hold <= ialu_wr_valid & ~vrf_wr_grant;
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
  reg cmp_pend_sat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ialu_wrb_valid <= 1'b0;
      ialu_wrb_tag <= 4'd0;
      ialu_wrb_slices <= 64'd0;
      cmp_pend <= 1'b0;
      cmp_pend_tag <= 4'd0;
      cmp_pend_sat <= 1'b0;
      ialu_cmp_valid <= 1'b0;
      ialu_cmp_tag <= 4'd0;
      ialu_cmp_vxsat <= 1'b0;
    end else begin
      ialu_wrb_valid <= wb_pop;
      ialu_wrb_tag <= ialu_wr_tag;
      ialu_wrb_slices <= 64'd1 << ialu_wr_slice;
      cmp_pend <= wb_pop & wb_last;
      cmp_pend_tag <= ialu_wr_tag;
      cmp_pend_sat <= wb_sat;
      ialu_cmp_valid <= cmp_pend;
      ialu_cmp_tag <= cmp_pend_tag;
      ialu_cmp_vxsat <= cmp_pend_sat;
    end
  end

  // Queue, pointers and read tracking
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
        v0_rem[e] <= 64'd0;
        for (r = 0; r < NREQ; r = r + 1) begin
          rem[e][r] <= 64'd0;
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
      mwr_pend <= 3'd0;
    end else begin
      // Read progress
      for (e = 0; e < NQ; e = e + 1) begin
        for (r = 0; r < NREQ; r = r + 1) begin
          rem[e][r] <= rem_next[e][r];
        end
        v0_rem[e]   <= v0_rem_next[e];
        rdb_pend[e] <= ((ialu_rdb_valid && rdb_sel == e[0]) ? 64'd0 : rdb_pend[e]) | rdb_new[e];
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
      mwr_pend <= mwr_pend + {2'd0, i_fire & i_mask & i_write} - {2'd0, opq_pop[REQ_VD]};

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
        rem[q_wr_ptr][REQ_VS1] <= uop_vs1_en ? range_mask(dec_vs1_first, dec_vs1_last) : 64'd0;
        rem[q_wr_ptr][REQ_VS2] <= uop_vs2_en ? range_mask(dec_vs2_first, dec_vs2_last) : 64'd0;
        rem[q_wr_ptr][REQ_VD] <= uop_vd_rd ? range_mask(dec_vd_first, dec_vd_last) : 64'd0;
        v0_rem[q_wr_ptr] <= {62'd0, dec_v0_set};
      end
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      q_tag[q_wr_ptr] <= seq_alu_tag;
      q_ctl[q_wr_ptr] <= dec_ctl;
      q_lw[q_wr_ptr] <= dec_lw;
      q_ratio_a[q_wr_ptr] <= dec_ratio_a;
      q_ratio_b[q_wr_ptr] <= dec_ratio_b;
      q_sgn_a[q_wr_ptr] <= dec_sgn_a;
      q_sgn_b[q_wr_ptr] <= dec_sgn_b;
      q_narrow[q_wr_ptr] <= dec_narrow;
      q_mask_dst[q_wr_ptr] <= dec_mask_dst;
      q_v0_data[q_wr_ptr] <= dec_v0_data;
      q_vm[q_wr_ptr] <= uop_vm;
      q_vs1_en[q_wr_ptr] <= uop_vs1_en;
      q_vs2_en[q_wr_ptr] <= uop_vs2_en;
      q_vd_rd[q_wr_ptr] <= uop_vd_rd;
      q_scalar_en[q_wr_ptr] <= uop_scalar_en;
      q_scalar[q_wr_ptr] <= dec_scalar;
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
