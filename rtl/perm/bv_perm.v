// Permutation, reduction and mask unit behind a two-entry micro-op queue
//
// The step engine runs one micro-op at a time and produces one destination slice, one
// mask slice or one reduced source slice a cycle, while the three requesters walk
// the queue on their own and fetch the next micro-op's operands ahead of it. Results
// leave through the shared write buffer, which broadcasts each slice as it is written
// and completes a micro-op after its last entry. Slides, gathers, vcompress and integer
// reductions hand their micro-op over in the cycle of the last step, so the next one
// follows without a gap.
module bv_perm #(
    parameter integer UOP_W = 330
) (
    clk,
    rst_n,
    seq_perm_valid,
    perm_ready,
    seq_alu_uop,
    seq_alu_tag,
    seq_rd_ok,
    seq_wr_ok,
    perm_rd_valid,
    perm_rd_mask_en,
    perm_rd_slice,
    perm_rd_tag,
    perm_rd_mask_idx,
    vrf_rd_grant,
    vrf_rd_valid,
    vrf_rd_data,
    vrf_rd_mask,
    perm_wr_valid,
    perm_wr_slice,
    perm_wr_tag,
    perm_wr_data,
    perm_wr_be,
    vrf_wr_grant,
    perm_rdb_valid,
    perm_rdb_tag,
    perm_rdb_slices,
    perm_wrb_valid,
    perm_wrb_tag,
    perm_wrb_slices,
    perm_cmp_valid,
    perm_cmp_tag,
    perm_cmp_fflags,
    perm_xres_valid,
    perm_xres_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NREQ = 3;

  input wire clk;
  input wire rst_n;

  // Launch
  input wire seq_perm_valid;
  output wire perm_ready;
  input wire [UOP_W-1:0] seq_alu_uop;
  input wire [BV_TAG_W-1:0] seq_alu_tag;

  // Permissions
  input wire [BV_NUM_TAGS*BV_NUM_SLICES-1:0] seq_rd_ok;
  input wire [BV_NUM_TAGS*BV_NUM_SLICES-1:0] seq_wr_ok;

  // Register file reads: vs1 or v0, vs2, old vd
  output wire [NREQ-1:0] perm_rd_valid;
  output wire [NREQ-1:0] perm_rd_mask_en;
  output wire [NREQ*BV_SLICE_IDX_W-1:0] perm_rd_slice;
  output wire [NREQ*BV_TAG_W-1:0] perm_rd_tag;
  output wire [NREQ*BV_ELEM_IDX_W-1:0] perm_rd_mask_idx;
  input wire [NREQ-1:0] vrf_rd_grant;
  input wire [NREQ-1:0] vrf_rd_valid;
  input wire [NREQ*BV_SLICE_W-1:0] vrf_rd_data;
  input wire [NREQ*BV_MASK_BITS_W-1:0] vrf_rd_mask;

  // Register file write
  output wire perm_wr_valid;
  output wire [BV_SLICE_IDX_W-1:0] perm_wr_slice;
  output wire [BV_TAG_W-1:0] perm_wr_tag;
  output wire [BV_SLICE_W-1:0] perm_wr_data;
  output wire [BV_SLICE_BYTES-1:0] perm_wr_be;
  input wire vrf_wr_grant;

  // Broadcasts and completion
  output reg perm_rdb_valid;
  output reg [BV_TAG_W-1:0] perm_rdb_tag;
  output reg [BV_NUM_SLICES-1:0] perm_rdb_slices;
  output wire perm_wrb_valid;
  output wire [BV_TAG_W-1:0] perm_wrb_tag;
  output wire [BV_NUM_SLICES-1:0] perm_wrb_slices;
  output reg perm_cmp_valid;
  output reg [BV_TAG_W-1:0] perm_cmp_tag;
  output reg [BV_FFLAGS_W-1:0] perm_cmp_fflags;

  // Scalar result to bv_disp
  output reg perm_xres_valid;
  output reg [BV_XLEN-1:0] perm_xres_data;

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_RUN = 2'd1;
  localparam [1:0] S_TAIL = 2'd2;

  // Write buffer entry status: scalar result flag and value, fflags
  localparam integer WB_DEPTH = 8;
  localparam integer STAT_FLAGS_LSB = 0;
  localparam integer STAT_XRES_LSB = STAT_FLAGS_LSB + BV_FFLAGS_W;
  localparam integer STAT_XRES_BIT = STAT_XRES_LSB + BV_XLEN;
  localparam integer STAT_W = STAT_XRES_BIT + 1;

  // Reduction fields beside each tree slice: tag, vd, destination SEW
  localparam integer RMETA_SEW_LSB = 0;
  localparam integer RMETA_VD_LSB = RMETA_SEW_LSB + BV_SEW_W;
  localparam integer RMETA_TAG_LSB = RMETA_VD_LSB + 5;
  localparam integer RMETA_W = RMETA_TAG_LSB + BV_TAG_W;

  // Micro-op queue. The step engine works on the head entry; the other one is decoded
  // for the requesters that run ahead and for the next hand-over.
  reg q_valid[0:1];
  reg [UOP_W-1:0] q_uop[0:1];
  reg [BV_TAG_W-1:0] q_tag[0:1];
  reg q_wr_ptr;
  reg q_head;
  reg out_of_reset;
  reg [1:0] state;
  wire release_op;

  wire launch = seq_perm_valid & perm_ready;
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
      if (release_op) begin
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

  // Decode of the next micro-op: the head while the engine is idle, else the other entry
  wire dec_ptr = (state == S_IDLE) ? q_head : ~q_head;
  wire dec_valid = q_valid[dec_ptr];
  wire [UOP_W-1:0] head = q_uop[dec_ptr];
  wire [5:0] h_op = head[BV_UOP_OP_LSB+:BV_UOP_OP_W];
  wire [1:0] h_sew = head[BV_UOP_SEW_LSB+:BV_SEW_W];
  wire [2:0] h_lmul = head[BV_UOP_LMUL_LSB+:BV_LMUL_W];
  wire [4:0] h_vd = head[BV_UOP_VD_LSB+:5];
  wire [4:0] h_vs1 = head[BV_UOP_VS1_LSB+:5];
  wire [4:0] h_vs2 = head[BV_UOP_VS2_LSB+:5];
  wire h_vm = head[BV_UOP_VM_BIT];
  wire [9:0] h_vl = head[BV_UOP_VL_LSB+:BV_VL_W];
  wire [8:0] h_vstart = head[BV_UOP_VSTART_LSB+:BV_VSTART_W];
  wire [63:0] h_scalar = head[BV_UOP_SCALAR_LSB+:64];
  wire [63:0] h_rdset = head[BV_UOP_RDSET_LSB+:64];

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
  wire h_fred = (h_op >= BV_PERM_FREDUSUM) && (h_op <= BV_PERM_FWREDOSUM);
  wire h_anyred = h_red | h_fred;
  wire h_slide = (h_op <= BV_PERM_FSLIDE1DOWN);
  wire h_gather = (h_op == BV_PERM_RGATHER) || (h_op == BV_PERM_RGATHEREI16);
  wire h_compress = (h_op == BV_PERM_COMPRESS);
  wire h_scalar_en = head[BV_UOP_SCALAR_EN_BIT];
  wire h_mask_kind = h_mlog | h_msxf | h_cnt | h_iota;
  wire h_mask_steps = h_mlog | h_msxf | h_cnt;
  wire h_built = h_mask_kind | h_id | h_mvxs | h_mvsx | h_anyred | h_slide | h_gather | h_compress;

  // Slide geometry. The offset is clamped to VLMAX, which keeps its byte count within
  // one group and gives the same result: nothing written up, zeros down.
  wire h_slide1 = (h_op >= BV_PERM_SLIDE1UP) && (h_op <= BV_PERM_FSLIDE1DOWN);
  wire h_up = (h_op == BV_PERM_SLIDEUP) || (h_op == BV_PERM_SLIDE1UP) ||
      (h_op == BV_PERM_FSLIDE1UP);
  reg [9:0] h_vlmax_bytes;
  always @(*) begin
    case (h_lmul)
      3'd5: h_vlmax_bytes = 10'd8;
      3'd6: h_vlmax_bytes = 10'd16;
      3'd7: h_vlmax_bytes = 10'd32;
      default: h_vlmax_bytes = 10'd64 << h_lmul[1:0];
    endcase
  end
  wire [9:0] h_vlmax = h_vlmax_bytes >> h_sew;
  wire [9:0] h_off = h_slide1 ? 10'd1 : (h_scalar >= {54'd0, h_vlmax}) ? h_vlmax : h_scalar[9:0];
  wire [9:0] h_off_bytes = h_off << h_sew;
  wire [9:0] h_sl_first = (h_up && !h_slide1 && h_off > {1'b0, h_vstart}) ? h_off
      : {1'b0, h_vstart};
  wire h_sl_none = (h_sl_first >= h_vl);
  wire h_v0_pre = (h_msxf | h_cnt | h_iota | h_id | h_gather | (h_slide & ~h_sl_none)) & ~h_vm;
  // Only the slice bits of an element that exists are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] h_sl_first_bytes = {3'd0, h_sl_first} << h_sew;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] h_sl_k_first = h_sl_first_bytes[8:5];
  wire signed [6:0] h_sl_dq = h_up ? -$signed(
      {2'b00, h_off_bytes[9:5]}
  ) - 7'sd1 : $signed(
      {2'b00, h_off_bytes[9:5]}
  );
  wire signed [6:0] h_sl_lo = $signed({3'd0, h_sl_k_first}) + h_sl_dq;
  wire signed [6:0] h_sl_hi_last = $signed({3'd0, h_off_last}) + h_sl_dq + 7'sd1;
  // Only the slice bits of the last VLMAX byte are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] h_vlmax_bytes_m1 = h_vlmax_bytes - 10'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] h_sl_src_last = (h_op == BV_PERM_SLIDEDOWN) ? h_vlmax_bytes_m1[8:5] : h_off_last;
  wire signed [6:0] h_sl_src_first = (h_sl_lo < 7'sd0) ? 7'sd0 : h_sl_lo;
  wire signed [6:0] h_sl_src_end = (h_sl_hi_last > $signed(
      {3'd0, h_sl_src_last}
  )) ? $signed(
      {3'd0, h_sl_src_last}
  ) : h_sl_hi_last;
  wire h_sl_read = h_slide && !h_sl_none && (h_sl_src_first <= h_sl_src_end);
  wire [5:0] h_sl_shift = h_up ? 6'd32 - {1'b0, h_off_bytes[4:0]} : {1'b0, h_off_bytes[4:0]};
  // Source bytes at or past VLMAX read as zero, which matters for fractional LMUL only
  wire [31:0] h_sl_keep = ((h_op == BV_PERM_SLIDEDOWN) && h_vlmax_bytes < 10'd32) ?
      ((32'd1 << h_vlmax_bytes[4:0]) - 32'd1) : {32{1'b1}};

  wire h_lo_raw = (h_sl_lo >= 7'sd0) && (h_sl_lo <= $signed({3'd0, h_sl_src_last}));
  wire h_ei16 = (h_op == BV_PERM_RGATHEREI16);
  wire [2:0] h_frm = head[BV_UOP_FRM_LSB+:BV_RM_W];
  wire [4:0] h_idx_min = h_ei16 ? h_vstart[8:4] : {1'b0, h_off_first};
  wire [4:0] h_idx_max = h_vl_m1[8:4];

  // Requester jobs of the decoded micro-op
  wire [NREQ-1:0] hj_need = {
    h_mlog | h_msxf | (h_gather & ~h_scalar_en),
    h_mask_kind | h_mvxs | h_anyred | h_sl_read | h_gather | h_compress,
    h_anyred | h_mlog | h_compress | h_v0_pre
  };
  wire [5:0] hj_first[0:NREQ-1];
  wire [5:0] hj_last[0:NREQ-1];
  assign hj_first[0] = h_anyred ? {h_vs1, 1'b0} : (h_mlog | h_compress) ? {h_vs1, h_m0}
      : {5'd0, h_m0};
  assign hj_last[0] = h_anyred ? {h_vs1, 1'b0} : (h_mlog | h_compress) ? {h_vs1, h_m1}
      : {5'd0, h_m1};
  assign hj_first[1] = h_slide ? {h_vs2, 1'b0} + h_sl_src_first[5:0] : {h_vs2, h_mask_kind & h_m0};
  assign hj_last[1] = h_mask_kind ? {h_vs2, h_m1}
      : (h_anyred | h_compress) ? {h_vs2, 1'b0} + {2'd0, h_off_last}
      : h_slide ? {h_vs2, 1'b0} + h_sl_src_end[5:0]
      : h_gather ? {h_vs2, 1'b0} + {2'd0, h_vlmax_bytes_m1[8:5]} : {h_vs2, 1'b0};
  assign hj_first[2] = {h_vd, h_m0};
  assign hj_last[2] = {h_vd, h_m1};
  wire hj_mask_en = h_anyred & ~h_vm;
  wire [5:0] hj_base = {h_vs2, 1'b0};
  wire [2:0] hj_shift = 3'd5 - {1'b0, h_sew};
  wire [1:0] hj_v0_set = (h_anyred & ~h_vm) ? {h_m1, 1'b1} : 2'd0;

  // The requesters that run ahead take these jobs from registers, a cycle after the
  // entry is decoded, so the decode never reaches the register file arbiters
  reg dec_ptr_q;
  reg dec_valid_q;
  reg [NREQ-1:0] nxj_need;
  reg [5:0] nxj_first[0:NREQ-1];
  reg [5:0] nxj_last[0:NREQ-1];
  reg nxj_mask_en;
  reg [5:0] nxj_base;
  reg [2:0] nxj_shift;
  reg [1:0] nxj_v0_set;
  reg [BV_TAG_W-1:0] nxj_tag;
  reg nxj_gather;
  reg nxj_ei16;
  reg [1:0] nxj_sew;
  reg [3:0] nxj_off_first;
  reg [3:0] nxj_off_last;
  reg [4:0] nxj_idx_min;
  reg [4:0] nxj_idx_max;
  reg [4:0] nxj_vs1;
  wire nxj_ok = dec_valid_q && dec_valid && (dec_ptr_q == dec_ptr);
  integer rj;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_ptr_q   <= 1'b0;
      dec_valid_q <= 1'b0;
    end else begin
      dec_ptr_q   <= dec_ptr;
      dec_valid_q <= dec_valid;
    end
  end

  always @(posedge clk) begin
    nxj_need <= hj_need;
    for (rj = 0; rj < NREQ; rj = rj + 1) begin
      nxj_first[rj] <= hj_first[rj];
      nxj_last[rj]  <= hj_last[rj];
    end
    nxj_mask_en <= hj_mask_en;
    nxj_base <= hj_base;
    nxj_shift <= hj_shift;
    nxj_v0_set <= hj_v0_set;
    nxj_tag <= q_tag[dec_ptr];
    nxj_gather <= h_gather;
    nxj_ei16 <= h_ei16;
    nxj_sew <= h_sew;
    nxj_off_first <= h_off_first;
    nxj_off_last <= h_off_last;
    nxj_idx_min <= h_idx_min;
    nxj_idx_max <= h_idx_max;
    nxj_vs1 <= h_vs1;
  end

  // Current micro-op
  reg [BV_TAG_W-1:0] cur_tag;
  reg [5:0] cur_op;
  reg [1:0] cur_sew;
  reg [4:0] cur_vd;
  reg cur_vm;
  reg [9:0] cur_vl;
  reg [8:0] cur_vstart;
  reg [63:0] cur_scalar;
  reg [63:0] cur_rdset;
  reg cur_mlog;
  reg cur_msxf;
  reg cur_cnt;
  reg cur_iota;
  reg cur_id;
  reg cur_mvxs;
  reg cur_mvsx;
  reg cur_red;
  reg cur_slide;
  reg cur_fred;
  reg cur_gather;
  reg cur_compress;
  reg cur_gather_vx;
  reg cur_ei16;
  reg [4:0] cur_vs1;
  reg [3:0] cur_k_last;
  reg [3:0] cur_src_last;
  reg [4:0] cur_idx_min;
  reg [4:0] cur_idx_max;
  reg [9:0] cur_vlmax;
  reg [1:0] cur_fred_kind;
  reg cur_fred_widen;
  reg [2:0] cur_frm;
  reg cur_fp_scalar;
  reg [8:0] cur_sl_first;
  reg signed [6:0] cur_sl_idx;
  reg [3:0] cur_sl_src_last;
  reg [5:0] cur_sl_shift;
  reg [31:0] cur_sl_keep;
  reg cur_sl_ins;
  reg [8:0] cur_sl_ins_idx;
  reg [3:0] cur_step_last;
  reg [1:0] pre_n[0:NREQ-1];
  reg pre_slot[0:NREQ-1];
  reg [1:0] pre_cnt[0:NREQ-1];

  reg [3:0] cur_off_first;

  // Requester jobs of the current micro-op
  reg job_need_q[0:NREQ-1];
  reg [5:0] job_first_q[0:NREQ-1];
  reg [5:0] job_last_q[0:NREQ-1];
  reg job_mask_en_q;
  reg [5:0] job_base_q;
  reg [2:0] job_shift_q;
  reg [1:0] job_v0_set_q;
  wire [NREQ-1:0] job_done;
  reg [NREQ-1:0] opq_pop;
  wire fred_src_pop;
  wire gather_fin;
  wire gather_src_pop;
  wire gather_idx_pop;

  // Index bytes of destination slice k: SEW-wide indices sit in slice k of vs1, 16-bit
  // ones in 64 >> SEW bytes from byte k x (64 >> SEW)
  function automatic [13:0] index_span;
    input ei16;
    input [1:0] width;
    input [3:0] k;
    input [4:0] min_slice;
    input [4:0] max_slice;
    reg [9:0] first_byte;
    // Only the slice bits of the last byte are used
    /* verilator lint_off UNUSEDSIGNAL */
    reg [9:0] last_byte;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [4:0] lo;
    reg [4:0] lo_clamped;
    // A group has at most 16 slices
    /* verilator lint_off UNUSEDSIGNAL */
    reg [4:0] hi_clamped;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      first_byte = {6'd0, k} << (3'd6 - {1'b0, width});
      last_byte = first_byte + (10'd64 >> width) - 10'd1;
      lo = ei16 ? first_byte[9:5] : {1'b0, k};
      lo_clamped = (ei16 && lo < min_slice) ? min_slice : lo;
      hi_clamped = (ei16 && last_byte[9:5] > max_slice) ? max_slice : last_byte[9:5];
      // lo_clamped, last slice, first byte offset, position of the first read
      index_span = {
        lo_clamped[3:0], ei16 ? hi_clamped[3:0] : k, ei16 ? first_byte[4:0] : 5'd0, lo_clamped != lo
      };
    end
  endfunction

  // A requester that has finished the current micro-op (job_done_q) works on the
  // decoded one, whose finished jobs collect in nx_done until it is taken. Gathers
  // repeat the jobs of requesters 1 and 2 once per destination slice (rq_pass).
  reg [NREQ-1:0] job_done_q;
  reg [NREQ-1:0] nx_done;
  reg [3:0] rq_pass[0:NREQ-1];
  wire [NREQ-1:0] rq_repeat;
  wire [NREQ-1:0] cur_fin;
  wire [NREQ-1:0] nx_fin;
  wire take;

  wire [BV_SLICE_W-1:0] opq_data[0:NREQ-1];
  wire [31:0] opq_mask[0:NREQ-1];
  wire [2:0] opq_count[0:NREQ-1];

  genvar g;
  generate
    for (g = 0; g < NREQ; g = g + 1) begin : g_req
      wire on_nx = job_done_q[g];
      wire is_gather = on_nx ? nxj_gather : cur_gather;
      wire [3:0] pass_k = (on_nx ? nxj_off_first : cur_off_first) + rq_pass[g];
      wire [3:0] pass_last = on_nx ? nxj_off_last : cur_k_last;
      // Fields of a span: first slice read, last slice, byte offset, buffer half
      /* verilator lint_off UNUSEDSIGNAL */
      wire [13:0] span = on_nx ? index_span(
          nxj_ei16, nxj_sew, pass_k, nxj_idx_min, nxj_idx_max
      ) : index_span(
          cur_ei16, cur_sew, pass_k, cur_idx_min, cur_idx_max
      );
      /* verilator lint_on UNUSEDSIGNAL */
      wire [5:0] span_base = {on_nx ? nxj_vs1 : cur_vs1, 1'b0};
      wire use_span = (g == 2) && is_gather;
      wire [5:0] first = use_span ? span_base + {2'd0, span[13:10]}
          : on_nx ? nxj_first[g] : job_first_q[g];
      wire [5:0] last = use_span ? span_base + {2'd0, span[9:6]}
          : on_nx ? nxj_last[g] : job_last_q[g];

      assign rq_repeat[g] = (g != 0) && is_gather && (pass_k != pass_last);
      assign cur_fin[g] = job_done_q[g] | (job_done[g] & ~rq_repeat[g]);
      assign nx_fin[g] = nx_done[g] | (job_done[g] & on_nx & ~rq_repeat[g]);

      bv_vrf_req #(
          .DEPTH(6)
      ) u_req (
          .clk(clk),
          .rst_n(rst_n),
          .job_valid(on_nx ? (nxj_ok & ~nx_done[g]) : (state != S_IDLE)),
          .job_need(on_nx ? nxj_need[g] : job_need_q[g]),
          .job_first(first),
          .job_last(last),
          .job_tag(on_nx ? nxj_tag : cur_tag),
          .job_mask_en((g == 1) & (on_nx ? nxj_mask_en : job_mask_en_q)),
          .job_base(on_nx ? nxj_base : job_base_q),
          .job_mask_shift(on_nx ? nxj_shift : job_shift_q),
          .job_v0_set((g == 1) ? (on_nx ? nxj_v0_set : job_v0_set_q) : 2'd0),
          .job_done(job_done[g]),
          .seq_rd_ok(seq_rd_ok),
          .req_valid(perm_rd_valid[g]),
          .req_slice(perm_rd_slice[g*BV_SLICE_IDX_W+:BV_SLICE_IDX_W]),
          .req_tag(perm_rd_tag[g*BV_TAG_W+:BV_TAG_W]),
          .req_mask_en(perm_rd_mask_en[g]),
          .req_mask_idx(perm_rd_mask_idx[g*BV_ELEM_IDX_W+:BV_ELEM_IDX_W]),
          .vrf_grant(vrf_rd_grant[g]),
          .vrf_valid(vrf_rd_valid[g]),
          .vrf_data(vrf_rd_data[g*BV_SLICE_W+:BV_SLICE_W]),
          .vrf_mask(vrf_rd_mask[g*BV_MASK_BITS_W+:BV_MASK_BITS_W]),
          .opq_pop(opq_pop[g]),
          .opq_data(opq_data[g]),
          .opq_mask(opq_mask[g]),
          .opq_count(opq_count[g])
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rq_pass[g] <= 4'd0;
        end else if (job_done[g]) begin
          rq_pass[g] <= rq_repeat[g] ? rq_pass[g] + 4'd1 : 4'd0;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_done_q <= {NREQ{1'b1}};
      nx_done <= {NREQ{1'b0}};
    end else if (take) begin
      job_done_q <= nx_fin;
      nx_done <= {NREQ{1'b0}};
    end else begin
      job_done_q <= cur_fin;
      nx_done <= nx_fin;
    end
  end


  // Operand buffers
  reg [BV_SLICE_W-1:0] buf_lo[0:NREQ-1];
  reg [BV_SLICE_W-1:0] buf_hi[0:NREQ-1];
  reg [NREQ-1:0] pre_take;
  integer r;

  always @(*) begin
    for (r = 0; r < NREQ; r = r + 1) begin
      pre_take[r] = (state == S_RUN) && (pre_cnt[r] != pre_n[r]) && (opq_count[r] != 3'd0);
    end
  end
  wire preloaded = (pre_cnt[0] == pre_n[0]) && (pre_cnt[1] == pre_n[1]) && (pre_cnt[2] == pre_n[2]);
  // The start value of an integer reduction is only needed at the end of the tree, so
  // the first step may take it in its own cycle. The first vcompress step takes the last
  // selection mask slice from the queue in the same way, bypassing the buffer.
  wire pre_slot_hi0 = pre_slot[0] ^ pre_cnt[0][0];
  wire cmp_pre_last = cur_compress && pre_take[0] && (pre_cnt[0] + 2'd1 == pre_n[0]);
  wire pre_done = ((pre_cnt[0] == pre_n[0]) || (cur_red && pre_take[0]) || cmp_pre_last) &&
      (pre_cnt[1] == pre_n[1]) && (pre_cnt[2] == pre_n[2]);

  always @(posedge clk) begin
    for (r = 0; r < NREQ; r = r + 1) begin
      if (pre_take[r]) begin
        if (pre_slot[r] ^ pre_cnt[r][0]) buf_hi[r] <= opq_data[r];
        else buf_lo[r] <= opq_data[r];
      end
    end
  end

  // Write buffer room and the compress remainder that waits for it
  wire wb_room;
  reg flush_pend;
  reg mask_push_q;

  // Step engine
  reg [3:0] step;
  reg steps_done;
  wire step_sel = step[0];
  wire step_writes = cur_mlog | cur_msxf | cur_iota | cur_id | cur_mvsx | cur_slide | cur_gather |
      cur_compress;
  wire step_is_last = (step == cur_step_last);
  wire cmp_emit;
  wire step_push = step_writes & (~cur_compress | cmp_emit);
  wire step_needs_room = step_push | ((cur_red | cur_compress) & step_is_last);
  wire step_room = ~step_needs_room | (wb_room & ~flush_pend);

  // Slide window: the source slice below the next destination slice's upper source
  reg sl_primed;
  reg [BV_SLICE_W-1:0] sl_lo;
  wire signed [6:0] sl_hi_idx = cur_sl_idx + 7'sd1;
  wire sl_lo_need = (cur_sl_idx >= 7'sd0) && (cur_sl_idx <= $signed({3'd0, cur_sl_src_last}));
  wire sl_hi_need = (sl_hi_idx >= 7'sd0) && (sl_hi_idx <= $signed({3'd0, cur_sl_src_last}));

  function automatic [BV_SLICE_W-1:0] byte_mask;
    input [BV_SLICE_BYTES-1:0] keep;
    integer kb;
    begin
      for (kb = 0; kb < BV_SLICE_BYTES; kb = kb + 1) byte_mask[kb*8+:8] = {8{keep[kb]}};
    end
  endfunction

  wire [BV_SLICE_W-1:0] sl_src = opq_data[1] & byte_mask(cur_sl_keep);
  wire [BV_SLICE_W-1:0] sl_hi = sl_hi_need ? sl_src : {BV_SLICE_W{1'b0}};
  wire sl_prime_go = (state == S_RUN) && preloaded && cur_slide && !sl_primed && !steps_done &&
      (!sl_lo_need || (opq_count[1] != 3'd0));
  wire step_go = (state == S_RUN) && pre_done && !steps_done && step_room &&
      !cur_fred && (!cur_red || (opq_count[1] != 3'd0)) && (!cur_gather || gather_fin) &&
      (!cur_compress || (opq_count[1] != 3'd0)) &&
      (!cur_slide || (sl_primed && (!sl_hi_need || (opq_count[1] != 3'd0))));
  wire step_end = step_go && step_is_last;

  // Hand-over in the cycle of the last step. Integer reductions follow each other
  // through the tree, and any other micro-op waits until the tree is empty, so the
  // results enter the write buffer in order.
  wire cur_stream = cur_red | cur_slide | cur_gather | cur_compress;
  wire switch_now = step_end && cur_stream && dec_valid && (!cur_red || h_red) && (&cur_fin);
  reg [NREQ-1:0] opq_pop_cur;

  always @(*) begin
    for (r = 0; r < NREQ; r = r + 1) opq_pop_cur[r] = pre_take[r];
    if (step_go && cur_red) opq_pop_cur[1] = 1'b1;
    if (sl_prime_go && sl_lo_need) opq_pop_cur[1] = 1'b1;
    if (step_go && cur_slide && sl_hi_need) opq_pop_cur[1] = 1'b1;
    if (fred_src_pop) opq_pop_cur[1] = 1'b1;
    if (gather_src_pop) opq_pop_cur[1] = 1'b1;
    if (step_go && cur_compress) opq_pop_cur[1] = 1'b1;
    if (gather_idx_pop) opq_pop_cur[2] = 1'b1;
  end

  // A slide taken at the hand-over loads its lower window slice in the same cycle when
  // the slice is not needed or the last step leaves the queue to it
  wire sw_prime = switch_now && h_slide && !h_sl_none &&
      (!h_lo_raw || (!opq_pop_cur[1] && (opq_count[1] != 3'd0)));

  always @(*) begin
    opq_pop = opq_pop_cur;
    if (sw_prime && h_lo_raw) opq_pop[1] = 1'b1;
  end

  // Body of the mask registers
  wire [511:0] body_all = ({512{1'b1}} << cur_vstart) & ~({512{1'b1}} << cur_vl);
  wire [BV_SLICE_W-1:0] body_slice = step_sel ? body_all[511:256] : body_all[BV_SLICE_W-1:0];

  // Mask slice
  wire [BV_SLICE_W-1:0] mask_res;
  wire count_busy;
  wire [9:0] count_total;
  wire first_found;
  wire [8:0] first_pos;

  bv_perm_mask u_mask (
      .clk(clk),
      .rst_n(rst_n),
      .clear(take),
      .step_en(step_go),
      .count_en(cur_cnt),
      .search_en(cur_msxf),
      .slice_sel(step_sel),
      .op(cur_op),
      .vm(cur_vm),
      .body(body_slice),
      .v0(step_sel ? buf_hi[0] : buf_lo[0]),
      .vs1(step_sel ? buf_hi[0] : buf_lo[0]),
      .vs2(step_sel ? buf_hi[1] : buf_lo[1]),
      .old(step_sel ? buf_hi[2] : buf_lo[2]),
      .res(mask_res),
      .count_busy(count_busy),
      .count_total(count_total),
      .first_found(first_found),
      .first_pos(first_pos)
  );

  // viota and vid slice
  reg [9:0] iota_cnt_q;
  wire [BV_SLICE_W-1:0] elem_data;
  wire [31:0] elem_be;
  wire [9:0] elem_cnt;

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

  // Start value: element 0 of vs1 at the destination width
  wire red_wide = (cur_op == BV_PERM_WREDSUMU) || (cur_op == BV_PERM_WREDSUM) || cur_fred_widen;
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

  // Integer reduction
  wire red_out_valid;
  wire [63:0] red_out_acc;
  wire [RMETA_W-1:0] red_out_meta;
  wire red_busy;
  reg [63:0] red_init_q;
  reg [31:0] red_act;
  wire [2:0] red_shift = 3'd5 - {1'b0, cur_sew};
  wire [9:0] red_base = {6'd0, step} << red_shift;
  integer j;

  always @(*) begin
    for (j = 0; j < 32; j = j + 1) begin
      red_act[j] = ((red_base + j[9:0]) < cur_vl) && (cur_vm || opq_mask[1][j]);
    end
  end

  bv_perm_red #(
      .META_W(RMETA_W)
  ) u_red (
      .clk(clk),
      .rst_n(rst_n),
      .op(cur_op),
      .sew(cur_sew),
      .in_valid(step_go & cur_red),
      .in_first(step == 4'd0),
      .in_last(step_is_last),
      .in_init(pre_take[0] ? red_init : red_init_q),
      .in_meta({cur_tag, cur_vd, red_wsew}),
      .data(opq_data[1]),
      .act(red_act),
      .out_valid(red_out_valid),
      .out_acc(red_out_acc),
      .out_meta(red_out_meta),
      .busy(red_busy)
  );

  // FP reductions
  reg fred_started;
  reg [63:0] fred_init_q;
  wire fred_ready;
  wire fred_busy;
  wire fred_in_done;
  wire fred_in_last;
  wire fred_res_valid;
  wire [RMETA_W-1:0] fred_res_meta;
  wire [63:0] fred_result;
  wire [4:0] fred_flags;
  wire fred_room = wb_room && !flush_pend && fred_ready;
  wire fred_start_own = (state == S_RUN) && cur_fred && preloaded && !fred_started && fred_room;

  // A tree reduction of the same operation, format, rounding mode and vl follows the
  // previous one into the trees in the cycle of its last slice. It takes its start
  // value later, and its slices wait for it.
  wire fred_switch = (state == S_RUN) && cur_fred && fred_started && fred_in_last &&
      (cur_fred_kind != 2'd0) && dec_valid && (h_op == cur_op) && (h_sew == cur_sew) &&
      (h_frm == cur_frm) && (h_vl == cur_vl) && (&cur_fin) && fred_room;
  wire fred_start = fred_start_own | fred_switch;
  wire fred_init_valid = fred_start_own | (pre_take[0] && cur_fred && fred_started);

  bv_perm_fred #(
      .META_W(RMETA_W)
  ) u_fred (
      .clk(clk),
      .rst_n(rst_n),
      .fred_start(fred_start),
      .fred_kind(cur_fred_kind),
      .fred_widen(cur_fred_widen),
      .fred_sew(cur_sew),
      .fred_rm(cur_frm),
      .fred_vl(cur_vl),
      .fred_vm(fred_switch ? h_vm : cur_vm),
      .fred_init(fred_start_own ? fred_init_q : opq_data[0][63:0]),
      .fred_init_valid(fred_init_valid),
      .fred_meta({cur_tag, cur_vd, red_wsew}),
      .fred_ready(fred_ready),
      .fred_busy(fred_busy),
      .fred_in_done(fred_in_done),
      .fred_in_last(fred_in_last),
      .fred_src_valid((opq_count[1] != 3'd0) && ((pre_cnt[0] == pre_n[0]) || pre_take[0])),
      .fred_src_data(opq_data[1]),
      .fred_src_mask(opq_mask[1]),
      .fred_src_pop(fred_src_pop),
      .fred_res_valid(fred_res_valid),
      .fred_res_meta(fred_res_meta),
      .fred_result(fred_result),
      .fred_flags(fred_flags)
  );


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
    if (cur_fp_scalar) begin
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

  // Slide step
  wire [BV_SLICE_W-1:0] slide_data;
  wire [31:0] slide_be;

  bv_perm_slide u_slide (
      .sew(cur_sew),
      .step(step),
      .first(cur_sl_first),
      .vl(cur_vl),
      .vm(cur_vm),
      .v0({buf_hi[0], buf_lo[0]}),
      .src_hi(sl_hi),
      .src_lo(sl_lo),
      .shift(cur_sl_shift),
      .ins_en(cur_sl_ins),
      .ins_idx(cur_sl_ins_idx),
      .ins_val(move_in),
      .data(slide_data),
      .be(slide_be)
  );

  // Gather. The index slices of a pass are taken beside its first source slice, so a
  // pass takes exactly one cycle per source slice.
  wire [13:0] gather_span = index_span(cur_ei16, cur_sew, step, cur_idx_min, cur_idx_max);
  wire [1:0] gather_idx_n = cur_gather_vx ? 2'd0
      : {1'b0, gather_span[9:6] != gather_span[13:10]} + 2'd1;
  reg [1:0] gather_idx_cnt;
  reg [3:0] gather_s;
  reg [BV_SLICE_W-1:0] gather_acc;
  reg [2*BV_SLICE_W-1:0] gather_idx;
  wire gather_run = (state == S_RUN) && cur_gather && preloaded && !steps_done;
  assign gather_idx_pop = gather_run && (gather_s == 4'd0) && (gather_idx_cnt != gather_idx_n) &&
      (opq_count[2] != 3'd0);
  wire gather_idx_ok = (gather_idx_cnt == gather_idx_n) ||
      (gather_idx_pop && (gather_idx_cnt + 2'd1 == gather_idx_n));
  wire gather_idx_pos = gather_span[0] ^ gather_idx_cnt[0];
  wire [2*BV_SLICE_W-1:0] gather_idx_now = !gather_idx_pop ? gather_idx
      : gather_idx_pos ? {opq_data[2], gather_idx[BV_SLICE_W-1:0]}
      : {gather_idx[2*BV_SLICE_W-1:BV_SLICE_W], opq_data[2]};
  wire gather_src_ok = gather_run && (opq_count[1] != 3'd0) && ((gather_s != 4'd0) || gather_idx_ok);
  assign gather_fin = gather_src_ok && (gather_s == cur_src_last);
  assign gather_src_pop = gather_src_ok && ((gather_s != cur_src_last) || step_go);
  wire [BV_SLICE_W-1:0] gather_out;

  bv_perm_gather u_gather (
      .sew(cur_sew),
      .ei16(cur_ei16),
      .use_scalar(cur_gather_vx),
      .scalar(cur_scalar),
      .index_buf(gather_idx_now),
      .index_off(gather_span[5:1]),
      .vlmax(cur_vlmax),
      .src_slice(gather_s),
      .src(opq_data[1]),
      .acc_in(gather_acc),
      .acc_out(gather_out)
  );

  always @(posedge clk) begin
    if (gather_idx_pop) begin
      gather_idx_cnt <= gather_idx_cnt + 2'd1;
      gather_idx <= gather_idx_now;
    end
    if (gather_src_pop) begin
      if (gather_s == cur_src_last) begin
        gather_idx_cnt <= 2'd0;
        gather_s <= 4'd0;
        gather_acc <= {BV_SLICE_W{1'b0}};
      end else begin
        gather_s   <= gather_s + 4'd1;
        gather_acc <= gather_out;
      end
    end
    if (take) begin
      gather_idx_cnt <= 2'd0;
      gather_s <= 4'd0;
      gather_acc <= {BV_SLICE_W{1'b0}};
    end
  end

  // vcompress
  reg [2*BV_SLICE_W-1:0] cmp_pending;
  reg [5:0] cmp_fill;
  reg [3:0] cmp_out;
  wire [2*BV_SLICE_W-1:0] cmp_appended;
  wire [6:0] cmp_total;
  wire [6:0] cmp_elems = 7'd32 >> cur_sew;
  assign cmp_emit = (cmp_total >= cmp_elems);
  wire [5:0] cmp_left = cmp_total[5:0] - cmp_elems[5:0];

  wire [BV_SLICE_W-1:0] cmp_sel_lo = (pre_take[0] && !pre_slot_hi0) ? opq_data[0] : buf_lo[0];
  wire [BV_SLICE_W-1:0] cmp_sel_hi = (pre_take[0] && pre_slot_hi0) ? opq_data[0] : buf_hi[0];

  bv_perm_compress u_compress (
      .sew(cur_sew),
      .step(step),
      .vl(cur_vl),
      .sel_bits({cmp_sel_hi, cmp_sel_lo}),
      .src(opq_data[1]),
      .pending(cmp_pending),
      .fill(cmp_fill),
      .appended(cmp_appended),
      .total(cmp_total)
  );

  always @(posedge clk) begin
    if (step_go && cur_compress) begin
      if (cmp_emit) begin
        cmp_pending <= {{BV_SLICE_W{1'b0}}, cmp_appended[2*BV_SLICE_W-1:BV_SLICE_W]};
        cmp_fill <= cmp_left;
        cmp_out <= cmp_out + 4'd1;
      end else begin
        cmp_pending <= cmp_appended;
        cmp_fill <= cmp_total[5:0];
      end
    end
    if (take) begin
      cmp_pending <= {2 * BV_SLICE_W{1'b0}};
      cmp_fill <= 6'd0;
      cmp_out <= 4'd0;
    end
  end

  // The elements left after the last step are written next with byte enables for them
  // alone, so every element from the count of selected bits on keeps its value
  wire [5:0] cmp_rest = cmp_emit ? cmp_left : cmp_total[5:0];
  wire [BV_SLICE_W-1:0] cmp_rest_data = cmp_emit ? cmp_appended[2*BV_SLICE_W-1:BV_SLICE_W]
      : cmp_appended[BV_SLICE_W-1:0];
  wire [3:0] cmp_rest_slice = cmp_out + {3'd0, cmp_emit};
  wire cmp_last = step_end && cur_compress;
  wire cmp_done_empty = cmp_last && switch_now && !cmp_emit && (cmp_rest == 6'd0);
  reg [BV_SLICE_BYTES-1:0] cmp_rest_be;
  integer fb;
  always @(*) begin
    for (fb = 0; fb < BV_SLICE_BYTES; fb = fb + 1) begin
      cmp_rest_be[fb] = ({1'b0, fb[4:0]} >> cur_sew) < cmp_rest;
    end
  end

  reg [5:0] flush_slice_q;
  reg [BV_TAG_W-1:0] flush_tag_q;
  reg [BV_SLICE_W-1:0] flush_data_q;
  reg [BV_SLICE_BYTES-1:0] flush_be_q;
  reg flush_last_q;
  wire flush_go = flush_pend && wb_room;

  always @(posedge clk) begin
    if (cmp_last && (cmp_rest != 6'd0)) begin
      flush_slice_q <= {cur_vd, 1'b0} + {2'd0, cmp_rest_slice};
      flush_tag_q <= cur_tag;
      flush_data_q <= cmp_rest_data;
      flush_be_q <= cmp_rest_be;
      flush_last_q <= switch_now;
    end
  end

  // Mask results come out of bv_perm_mask a cycle after their step
  reg [5:0] mask_slice_q;
  always @(posedge clk) begin
    if (step_go) mask_slice_q <= {cur_vd, 1'b0} + {2'd0, step};
  end

  // Tail and hand-over of a micro-op that does not stream
  reg [BV_XLEN-1:0] xres_q;
  wire tail_wait = ~(&cur_fin) | mask_push_q | flush_pend | (cur_red & red_busy) |
      (cur_fred & fred_busy) | (cur_cnt & count_busy);
  wire tail_go = (state == S_TAIL) && !tail_wait && (cur_red || cur_fred || wb_room);
  wire tail_push = tail_go && !cur_red && !cur_fred;
  assign release_op = switch_now | fred_switch | tail_go;
  assign take = ((state == S_IDLE) && dec_valid) || switch_now || fred_switch;

  reg [BV_XLEN-1:0] xres_now;
  always @(*) begin
    if (!cur_cnt) xres_now = xres_q;
    else if (cur_op == BV_PERM_CPOP) xres_now = {54'd0, count_total};
    else xres_now = first_found ? {55'd0, first_pos} : {64{1'b1}};
  end

  // Write buffer pushes: at most one source a cycle by construction
  reg push_valid;
  reg push_nowr;
  reg push_last;
  reg [5:0] push_slice;
  reg [BV_TAG_W-1:0] push_tag;
  reg [BV_SLICE_W-1:0] push_data;
  reg [BV_SLICE_BYTES-1:0] push_be;
  reg [STAT_W-1:0] push_stat;
  wire step_stream_last = switch_now & (cur_slide | cur_gather | (cur_compress & (cmp_rest == 6'd0)));

  always @(*) begin
    push_valid = 1'b0;
    push_nowr = 1'b0;
    push_last = 1'b0;
    push_slice = {cur_vd, 1'b0} + {2'd0, step};
    push_tag = cur_tag;
    push_data = {BV_SLICE_W{1'b0}};
    push_be = {BV_SLICE_BYTES{1'b1}};
    push_stat = {STAT_W{1'b0}};
    if (red_out_valid) begin
      push_valid = 1'b1;
      push_last = 1'b1;
      push_slice = {red_out_meta[RMETA_VD_LSB+:5], 1'b0};
      push_tag = red_out_meta[RMETA_TAG_LSB+:BV_TAG_W];
      push_data = {{(BV_SLICE_W - 64) {1'b0}}, red_out_acc};
      push_be = elem0_be(red_out_meta[RMETA_SEW_LSB+:BV_SEW_W]);
    end else if (fred_res_valid) begin
      push_valid = 1'b1;
      push_last = 1'b1;
      push_slice = {fred_res_meta[RMETA_VD_LSB+:5], 1'b0};
      push_tag = fred_res_meta[RMETA_TAG_LSB+:BV_TAG_W];
      push_data = {{(BV_SLICE_W - 64) {1'b0}}, fred_result};
      push_be = elem0_be(fred_res_meta[RMETA_SEW_LSB+:BV_SEW_W]);
      push_stat[STAT_FLAGS_LSB+:BV_FFLAGS_W] = fred_flags;
    end else if (mask_push_q) begin
      push_valid = 1'b1;
      push_slice = mask_slice_q;
      push_data  = mask_res;
    end else if (flush_go) begin
      push_valid = 1'b1;
      push_last = flush_last_q;
      push_slice = flush_slice_q;
      push_tag = flush_tag_q;
      push_data = flush_data_q;
      push_be = flush_be_q;
    end else if (step_go && step_push && !cur_mlog && !cur_msxf) begin
      push_valid = 1'b1;
      push_last  = step_stream_last;
      if (cur_mvsx) begin
        push_data = {{(BV_SLICE_W - 64) {1'b0}}, move_in};
        push_be   = elem0_be(cur_sew);
      end else if (cur_slide) begin
        push_data = slide_data;
        push_be   = slide_be;
      end else if (cur_gather) begin
        push_data = gather_out;
        push_be   = slide_be;
      end else if (cur_compress) begin
        push_slice = {cur_vd, 1'b0} + {2'd0, cmp_out};
        push_data  = cmp_appended[BV_SLICE_W-1:0];
      end else begin
        push_data = elem_data;
        push_be   = elem_be;
      end
    end else if (cmp_done_empty) begin
      push_valid = 1'b1;
      push_nowr  = 1'b1;
      push_last  = 1'b1;
    end else if (tail_push) begin
      push_valid = 1'b1;
      push_last = 1'b1;
      push_nowr = 1'b1;
      push_stat[STAT_XRES_BIT] = cur_mvxs | cur_cnt;
      push_stat[STAT_XRES_LSB+:BV_XLEN] = xres_now;
    end
  end

  // Every push but the tree's and the delayed mask result reserves its place as it
  // goes; those two reserve at their step
  wire wb_reserve = (step_go && (step_push || (cur_red && step_is_last) || cmp_done_empty)) ||
      flush_go || tail_push || fred_start;
  wire wb_cmp_valid;
  wire [BV_TAG_W-1:0] wb_cmp_tag;
  wire [STAT_W-1:0] wb_cmp_stat;

  bv_wr_buf #(
      .DEPTH (WB_DEPTH),
      .STAT_W(STAT_W),
      .NOWR  (1)
  ) u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .wb_reserve(wb_reserve),
      .wb_room(wb_room),
      .wb_push(push_valid),
      .wb_push_slice(push_slice),
      .wb_push_tag(push_tag),
      .wb_push_data(push_data),
      .wb_push_be(push_be),
      .wb_push_last(push_last),
      .wb_push_stat(push_stat),
      .wb_push_nowr(push_nowr),
      .seq_wr_ok(seq_wr_ok),
      .wr_valid(perm_wr_valid),
      .wr_slice(perm_wr_slice),
      .wr_tag(perm_wr_tag),
      .wr_data(perm_wr_data),
      .wr_be(perm_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .wrb_valid(perm_wrb_valid),
      .wrb_tag(perm_wrb_tag),
      .wrb_slices(perm_wrb_slices),
      .cmp_valid(wb_cmp_valid),
      .cmp_tag(wb_cmp_tag),
      .cmp_stat(wb_cmp_stat)
  );

  // The scalar result goes out with its completion

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perm_cmp_valid <= 1'b0;
      perm_xres_valid <= 1'b0;
      perm_cmp_tag <= {BV_TAG_W{1'b0}};
      perm_cmp_fflags <= {BV_FFLAGS_W{1'b0}};
      perm_rdb_valid <= 1'b0;
      perm_rdb_tag <= {BV_TAG_W{1'b0}};
      perm_rdb_slices <= {BV_NUM_SLICES{1'b0}};
    end else begin
      perm_cmp_valid <= wb_cmp_valid;
      perm_xres_valid <= wb_cmp_valid & wb_cmp_stat[STAT_XRES_BIT];
      perm_cmp_tag <= wb_cmp_tag;
      perm_cmp_fflags <= wb_cmp_stat[STAT_FLAGS_LSB+:BV_FFLAGS_W];
      perm_rdb_valid <= release_op && (cur_rdset != 64'd0);
      perm_rdb_tag <= cur_tag;
      perm_rdb_slices <= cur_rdset;
    end
  end

  // Control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      steps_done <= 1'b0;
      step <= 4'd0;
      sl_primed <= 1'b0;
      fred_started <= 1'b0;
      flush_pend <= 1'b0;
      mask_push_q <= 1'b0;
      for (r = 0; r < NREQ; r = r + 1) begin
        pre_cnt[r] <= 2'd0;
        pre_n[r]   <= 2'd0;
      end
    end else begin
      for (r = 0; r < NREQ; r = r + 1) begin
        if (pre_take[r]) pre_cnt[r] <= pre_cnt[r] + 2'd1;
      end
      mask_push_q <= step_go & (cur_mlog | cur_msxf);
      if (flush_go) flush_pend <= 1'b0;
      if (cmp_last && (cmp_rest != 6'd0)) flush_pend <= 1'b1;

      case (state)
        S_RUN: begin
          if (step_go) begin
            if (step_end) begin
              steps_done <= 1'b1;
              state <= S_TAIL;
            end else begin
              step <= step + 4'd1;
            end
          end else if (sl_prime_go) begin
            sl_primed <= 1'b1;
          end else if (fred_start) begin
            fred_started <= 1'b1;
          end else if (cur_fred && fred_started && fred_in_done) begin
            steps_done <= 1'b1;
            state <= S_TAIL;
          end else if (steps_done) begin
            state <= S_TAIL;
          end
        end
        S_TAIL: begin
          if (tail_go) state <= S_IDLE;
        end
        default: ;
      endcase

      if (take) begin
        state <= S_RUN;
        steps_done <= !h_built || (h_slide && h_sl_none);
        sl_primed <= sw_prime;
        fred_started <= fred_switch;
        step <= h_mask_steps ? {3'd0, h_m0} : (h_id | h_iota | h_gather | h_compress) ? h_off_first
            : h_slide ? h_sl_k_first : 4'd0;
        pre_cnt[0] <= 2'd0;
        pre_cnt[1] <= 2'd0;
        pre_cnt[2] <= 2'd0;
        pre_n[0] <= h_anyred ? 2'd1 : (h_mlog | h_compress | h_v0_pre) ? h_mask_n : 2'd0;
        pre_n[1] <= h_mask_kind ? h_mask_n : h_mvxs ? 2'd1 : 2'd0;
        pre_n[2] <= (h_mlog | h_msxf) ? h_mask_n : 2'd0;
      end
    end
  end


  // Payload registers
  always @(posedge clk) begin
    if (take) begin
      cur_tag <= q_tag[dec_ptr];
      cur_op <= h_op;
      cur_sew <= h_sew;
      cur_vd <= h_vd;
      cur_vm <= h_vm;
      cur_vl <= h_vl;
      cur_vstart <= h_vstart;
      cur_scalar <= h_scalar;
      cur_rdset <= h_rdset;
      cur_mlog <= h_mlog;
      cur_msxf <= h_msxf;
      cur_cnt <= h_cnt;
      cur_iota <= h_iota;
      cur_id <= h_id;
      cur_mvxs <= h_mvxs;
      cur_mvsx <= h_mvsx;
      cur_red <= h_red;
      cur_slide <= h_slide;
      cur_fred <= h_fred;
      cur_gather <= h_gather;
      cur_compress <= h_compress;
      cur_gather_vx <= h_gather & h_scalar_en;
      cur_ei16 <= h_ei16;
      cur_vs1 <= h_vs1;
      cur_k_last <= h_off_last;
      cur_off_first <= h_off_first;
      cur_src_last <= h_vlmax_bytes_m1[8:5];
      cur_idx_min <= h_idx_min;
      cur_idx_max <= h_idx_max;
      cur_vlmax <= h_vlmax;
      case (h_op)
        BV_PERM_FREDOSUM, BV_PERM_FWREDOSUM: cur_fred_kind <= 2'd0;
        BV_PERM_FREDUSUM, BV_PERM_FWREDUSUM: cur_fred_kind <= 2'd1;
        BV_PERM_FREDMIN: cur_fred_kind <= 2'd2;
        default: cur_fred_kind <= 2'd3;
      endcase
      cur_fred_widen <= (h_op == BV_PERM_FWREDUSUM) || (h_op == BV_PERM_FWREDOSUM);
      cur_frm <= h_frm;
      cur_fp_scalar <= (h_op == BV_PERM_FMV_S_F) || (h_op == BV_PERM_FSLIDE1UP) ||
          (h_op == BV_PERM_FSLIDE1DOWN);
      cur_sl_first <= h_sl_first[8:0];
      cur_sl_src_last <= h_sl_src_last;
      cur_sl_shift <= h_sl_shift;
      cur_sl_keep <= h_sl_keep;
      cur_sl_ins <= h_slide1;
      cur_sl_ins_idx <= h_up ? 9'd0 : h_vl_m1[8:0];
      cur_step_last <= h_mask_steps ? {3'd0, h_m1}
          : (h_id | h_iota | h_red | h_slide | h_gather | h_compress) ? h_off_last
          : 4'd0;
      pre_slot[0] <= h_anyred ? 1'b0 : h_m0;
      pre_slot[1] <= h_mask_kind ? h_m0 : 1'b0;
      pre_slot[2] <= h_m0;
      for (r = 0; r < NREQ; r = r + 1) begin
        job_need_q[r]  <= hj_need[r];
        job_first_q[r] <= hj_first[r];
        job_last_q[r]  <= hj_last[r];
      end
      job_mask_en_q <= hj_mask_en;
      job_base_q <= hj_base;
      job_shift_q <= hj_shift;
      job_v0_set_q <= hj_v0_set;
    end

    if (pre_take[0] && cur_fred) fred_init_q <= opq_data[0][63:0];
    if (pre_take[0] && cur_red) red_init_q <= red_init;
    if (step_go && cur_iota) iota_cnt_q <= elem_cnt;
    if (step_go && cur_mvxs) xres_q <= move_out;
    if (wb_cmp_valid) perm_xres_data <= wb_cmp_stat[STAT_XRES_LSB+:BV_XLEN];
    if (sl_prime_go) sl_lo <= sl_lo_need ? sl_src : {BV_SLICE_W{1'b0}};
    if (step_go && cur_slide) begin
      sl_lo <= sl_hi;
      cur_sl_idx <= sl_hi_idx;
    end
    if (take) begin
      iota_cnt_q <= 10'd0;
      cur_sl_idx <= h_sl_lo;
      if (sw_prime) sl_lo <= h_lo_raw ? opq_data[1] & byte_mask(h_sl_keep) : {BV_SLICE_W{1'b0}};
    end
  end

endmodule
