// Load pipe: op queue, address generator and load reorder buffer
//
// The address generator walks each op in program order, in bursts of up to four beats
// from the first beat still needed, or one beat per element for the element forms, and
// issues every read into the next reorder buffer entry once its bytes clear the ranges
// of older unacknowledged stores. The last beat of a load can be kept for the next load,
// and the drain writes the register file in op order.
module bv_lsu_ld #(
    parameter integer UOP_W = 330,
    parameter integer TAG_W = 5
) (
    clk,
    rst_n,
    ld_launch_valid,
    ld_launch_uop,
    ld_launch_tag,
    ld_launch_ready,
    ld_launch_entry,
    ld_launch_elem,
    ld_dist_valid,
    ld_dist_entry,
    ld_dist_page,
    ld_dist_state,
    ld_dist_ppn,
    ld_elem_valid,
    ld_elem_entry,
    ld_elem_data,
    ld_elem_take,
    st_live,
    st_retire,
    st_piece_valid,
    st_piece_lo,
    st_piece_hi,
    st_wr_valid,
    st_wr_lo,
    st_wr_hi,
    st_dist_valid,
    st_dist_lo,
    st_dist_hi,
    ld_live,
    ld_recv,
    ld_piece_valid,
    ld_piece_lo,
    ld_piece_hi,
    ld_ar_valid,
    ld_ar_ready,
    ld_ar_id,
    ld_ar_addr,
    ld_ar_len,
    ld_r_valid,
    ld_r_id,
    ld_r_data,
    ld_r_resp,
    ld_bus_lost,
    ld_reads_open,
    ld_err_valid,
    ld_err_resp,
    ld_err_addr,
    seq_rdp_ok,
    seq_wrp_ok,
    ld_rd_valid,
    ld_rd_slice,
    ld_rd_tag,
    ld_rd_mask_idx,
    ld_rd_grant,
    ld_rd_data_valid,
    ld_rd_mask,
    ld_wr_valid,
    ld_wr_slice,
    ld_wr_tag,
    ld_wr_data,
    ld_wr_be,
    ld_wr_grant,
    ld_wrb_valid,
    ld_wrb_tag,
    ld_wrb_slices,
    ld_cmp_valid,
    ld_cmp_tag,
    ld_fence_drop,
    ld_idle
);

  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_lsu_defs.vh"

  input wire clk;
  input wire rst_n;

  // launch
  input wire ld_launch_valid;
  input wire [UOP_W-1:0] ld_launch_uop;
  input wire [TAG_W-1:0] ld_launch_tag;
  output wire ld_launch_ready;
  output wire [LSU_OP_W-1:0] ld_launch_entry;
  output wire ld_launch_elem;

  // page slots
  input wire ld_dist_valid;
  input wire [LSU_OP_W-1:0] ld_dist_entry;
  input wire ld_dist_page;
  input wire [LSU_SLOT_W-1:0] ld_dist_state;
  input wire [LSU_PPN_W-1:0] ld_dist_ppn;

  // page queue head of an element form
  input wire ld_elem_valid;
  input wire [LSU_OP_W-1:0] ld_elem_entry;

  // The last flag is implied by a SKIP or STOP entry
  // verilator lint_off UNUSEDSIGNAL
  input wire [LSU_PQ_W-1:0] ld_elem_data;
  // verilator lint_on UNUSEDSIGNAL
  output wire ld_elem_take;

  // store side
  input wire [LSU_OPS-1:0] st_live;
  input wire [LSU_OPS-1:0] st_retire;
  input wire [2*LSU_OPS-1:0] st_piece_valid;
  input wire [2*LSU_OPS*LSU_PA_W-1:0] st_piece_lo;
  input wire [2*LSU_OPS*LSU_PA_W-1:0] st_piece_hi;
  input wire [LSU_MAX_WRITES-1:0] st_wr_valid;
  input wire [LSU_MAX_WRITES*LSU_PA_W-1:0] st_wr_lo;
  input wire [LSU_MAX_WRITES*LSU_PA_W-1:0] st_wr_hi;
  input wire st_dist_valid;
  input wire [LSU_PA_W-1:0] st_dist_lo;
  input wire [LSU_PA_W-1:0] st_dist_hi;

  // load side for the store pipe
  output wire [LSU_OPS-1:0] ld_live;
  output reg [LSU_OPS-1:0] ld_recv;
  output wire [2*LSU_OPS-1:0] ld_piece_valid;
  output wire [2*LSU_OPS*LSU_PA_W-1:0] ld_piece_lo;
  output wire [2*LSU_OPS*LSU_PA_W-1:0] ld_piece_hi;

  // read address
  output wire ld_ar_valid;
  input wire ld_ar_ready;
  output wire [LSU_LRB_ID_W-1:0] ld_ar_id;
  output wire [LSU_PA_W-1:0] ld_ar_addr;
  output wire [BV_AXI_LEN_W-1:0] ld_ar_len;

  // read data
  input wire ld_r_valid;
  input wire [LSU_LRB_ID_W-1:0] ld_r_id;
  input wire [BV_SLICE_W-1:0] ld_r_data;
  input wire [BV_AXI_RESP_W-1:0] ld_r_resp;

  // bus-side reset
  input wire ld_bus_lost;
  output wire ld_reads_open;
  output wire ld_err_valid;
  output wire [BV_AXI_RESP_W-1:0] ld_err_resp;
  output wire [LSU_PA_W-1:0] ld_err_addr;

  // register file
  input wire [BV_NUM_SLICES-1:0] seq_rdp_ok;
  input wire [BV_NUM_SLICES-1:0] seq_wrp_ok;
  output wire ld_rd_valid;
  output wire [BV_SLICE_IDX_W-1:0] ld_rd_slice;
  output wire [TAG_W-1:0] ld_rd_tag;
  output wire [BV_ELEM_IDX_W-1:0] ld_rd_mask_idx;
  input wire ld_rd_grant;
  input wire ld_rd_data_valid;
  input wire [BV_MASK_BITS_W-1:0] ld_rd_mask;
  output wire ld_wr_valid;
  output wire [BV_SLICE_IDX_W-1:0] ld_wr_slice;
  output wire [TAG_W-1:0] ld_wr_tag;
  output wire [BV_SLICE_W-1:0] ld_wr_data;
  output wire [BV_SLICE_BYTES-1:0] ld_wr_be;
  input wire ld_wr_grant;
  output wire ld_wrb_valid;
  output wire [TAG_W-1:0] ld_wrb_tag;
  output wire [BV_NUM_SLICES-1:0] ld_wrb_slices;
  output wire ld_cmp_valid;
  output wire [TAG_W-1:0] ld_cmp_tag;

  // fence
  input wire ld_fence_drop;
  output wire ld_idle;

  // Op queue
  reg [LSU_OPS-1:0] op_valid_q;
  reg [BV_TAG_W-1:0] op_tag_q[0:LSU_OPS-1];
  reg [BV_VREG_IDX_W-1:0] op_vd_q[0:LSU_OPS-1];
  reg [1:0] op_eew_q[0:LSU_OPS-1];
  reg [LSU_OPS-1:0] op_vm_q;
  reg [LSU_BYTES_W-1:0] op_lo_q[0:LSU_OPS-1];
  reg [LSU_BYTES_W-1:0] op_bytes_q[0:LSU_OPS-1];
  reg [BV_PAGE_OFFSET_W-1:0] op_start_q[0:LSU_OPS-1];
  reg [BV_PAGE_OFFSET_W-1:0] op_end_q[0:LSU_OPS-1];
  reg [7:0] op_burst_q[0:LSU_OPS-1];
  reg [LSU_OPS-1:0] op_two_q;
  reg [4:0] op_rot_q[0:LSU_OPS-1];
  reg [1:0] op_slot_q[0:2*LSU_OPS-1];
  reg [LSU_PPN_W-1:0] op_ppn_q[0:2*LSU_OPS-1];
  reg [LSU_OPS-1:0] op_older_q[0:LSU_OPS-1];
  reg [LSU_OPS-1:0] op_gen_q;
  reg [LSU_OPS-1:0] op_elem_q;
  reg [LSU_OPS-1:0] op_ord_q;
  reg [LSU_OPS-1:0] op_seg_q;
  reg [LSU_OPS-1:0] op_sblk_q;
  reg [2:0] op_nf_q[0:LSU_OPS-1];
  reg [BV_VSTART_W-1:0] op_vstart_q[0:LSU_OPS-1];
  reg [BV_VL_W-1:0] op_vlim_q[0:LSU_OPS-1];
  reg [1:0] op_flog_q[0:LSU_OPS-1];
  reg [LSU_OPS-1:0] op_range_q;
  reg [LSU_PA_W-1:0] op_min_q[0:LSU_OPS-1];
  reg [LSU_PA_W-1:0] op_max_q[0:LSU_OPS-1];
  reg [5:0] op_issued_q[0:LSU_OPS-1];
  reg [5:0] op_done_q[0:LSU_OPS-1];
  reg [LSU_OP_W-1:0] op_tail_q;
  reg [LSU_OP_W-1:0] op_recv_q;

  // Address generator
  reg [LSU_OP_W-1:0] ag_ptr_q;
  reg ag_first_q;
  reg [12:0] ag_va_q;
  reg [7:0] ag_last_q;
  reg ag_kept_q;
  reg ag_estart_q;

  // Kept beat candidate
  reg cand_valid_q;
  reg cand_usable_q;
  reg [LSU_PPN_W-1:0] cand_ppn_q;
  reg [6:0] cand_beat_q;

  // Reorder buffer owner of each entry
  reg [LSU_OP_W-1:0] lrb_owner_q[0:LSU_LRB_ENTRIES-1];

  // launch fields
  // Indexed data has the element width SEW, the encoded width is the index's
  wire [1:0] launch_eew = ld_launch_uop[BV_UOP_MOP_LSB] ? ld_launch_uop[BV_UOP_SEW_LSB+:2] :
      ld_launch_uop[BV_UOP_EEW_LSB+:2];
  wire [BV_VL_W-1:0] launch_vl = ld_launch_uop[BV_UOP_VL_LSB+:BV_VL_W];
  wire [BV_VSTART_W-1:0] launch_vstart = ld_launch_uop[BV_UOP_VSTART_LSB+:BV_VSTART_W];
  wire [BV_PAGE_OFFSET_W-1:0] launch_base = ld_launch_uop[BV_UOP_SCALAR_LSB+:BV_PAGE_OFFSET_W];
  wire [2:0] launch_nf = ld_launch_uop[BV_UOP_NF_LSB+:3];
  wire launch_seg = launch_nf != 3'd0 && !(ld_launch_uop[BV_UOP_MOP_LSB+:2] == BV_MOP_UNIT &&
      ld_launch_uop[BV_UOP_UMOP_LSB+:5] == BV_UMOP_WHOLE);
  // A unit-stride segment load is walked in blocks over NFIELDS x EEW bytes per segment
  wire launch_sblk = launch_seg && ld_launch_uop[BV_UOP_MOP_LSB+:2] == BV_MOP_UNIT;
  wire [3:0] launch_fields = launch_sblk ? {1'b0, launch_nf} + 4'd1 : 4'd1;
  wire [12:0] launch_lo = ({4'd0, launch_vstart} * {9'd0, launch_fields}) << launch_eew;
  wire [12:0] launch_hi = ({3'd0, launch_vl} * {9'd0, launch_fields}) << launch_eew;
  wire [12:0] launch_bytes = launch_hi - launch_lo;
  wire [BV_PAGE_OFFSET_W-1:0] launch_start = launch_base + launch_lo[BV_PAGE_OFFSET_W-1:0];
  wire [12:0] launch_stop = {1'b0, launch_start} + launch_bytes;
  wire [12:0] launch_last = launch_stop - 13'd1;
  wire [7:0] launch_burst = burst_end({1'b0, launch_start[11:5]});
  wire launch_fire = ld_launch_valid && ld_launch_ready;

  // Last beat of a burst from a given beat: four beats, or up to the page end
  function automatic [7:0] burst_end;
    input [7:0] first;
    begin
      burst_end = first[6:0] > 7'd124 ? {first[7], 7'h7f} : first + 8'd3;
    end
  endfunction

  // Register count of one segment field: EMUL = LMUL x EEW / SEW (LMUL for indexed)
  // verilator lint_off UNUSEDSIGNAL
  wire [3:0] launch_emul = {ld_launch_uop[BV_UOP_LMUL_LSB+2], ld_launch_uop[BV_UOP_LMUL_LSB+:3]} +
      (ld_launch_uop[BV_UOP_MOP_LSB] ? 4'd0 : {2'd0, ld_launch_uop[BV_UOP_EEW_LSB+:2]} -
      {2'd0, ld_launch_uop[BV_UOP_SEW_LSB+:2]});
  // verilator lint_on UNUSEDSIGNAL
  wire [1:0] launch_flog = launch_emul[3] ? 2'd0 : launch_emul[1:0];

  assign ld_launch_elem = ld_launch_uop[BV_UOP_MOP_LSB+:2] != BV_MOP_UNIT;

  // current op of the address generator
  wire [LSU_OP_W-1:0] ag_e = ag_ptr_q;
  wire ag_elem = op_elem_q[ag_e];
  wire ag_active = op_valid_q[ag_e] && !op_gen_q[ag_e] && !ag_elem;
  wire ag_eactive = op_valid_q[ag_e] && !op_gen_q[ag_e] && ag_elem;
  // The address and last beat of a burst are held as registers (the first burst's
  // from launch), so that its page select and range reach the ordering compares
  // without an adder.
  wire [12:0] ag_va = ag_first_q ? {1'b0, op_start_q[ag_e]} : ag_va_q;
  wire ag_page = !ag_first_q && ag_va_q[12];
  wire [1:0] ag_slot = op_slot_q[{ag_e, ag_page}];
  wire [LSU_PPN_W-1:0] ag_ppn = op_ppn_q[{ag_e, ag_page}];
  wire [12:0] ag_op_last = {op_two_q[ag_e], op_end_q[ag_e]};
  wire [12:0] ag_blk_last = {ag_first_q ? op_burst_q[ag_e] : ag_last_q, 5'h1f};
  // An op without bytes at offset 0 wraps its last byte to 0x1fff and ends at once
  wire ag_op_wrap = ag_op_last[12:11] == 2'b11;
  wire ag_req_final = ag_op_last <= ag_blk_last || ag_op_wrap;
  wire [12:0] ag_req_last = ag_req_final ? ag_op_last : ag_blk_last;
  wire [7:0] ag_beats_m1 = ag_req_last[12:5] - ag_va[12:5];
  wire ag_kept_final = ag_va[12:5] >= ag_op_last[12:5] || ag_op_wrap;
  // offset of a stop within the op
  // verilator lint_off UNUSEDSIGNAL
  wire [12:0] ag_off = ag_first_q ? 13'd0 : ag_va_q - {1'b0, op_start_q[ag_e]};
  // verilator lint_on UNUSEDSIGNAL
  // A store range distributed by the store pipe is registered before the kept-beat
  // check, to keep the store's own ordering compare out of this path. A take waits in
  // the cycle the registered range overlaps the candidate, before it is marked unusable.
  // A take waits in the bus reset cycle as well, which drops the candidate.
  reg dist_valid_q;
  reg [LSU_PA_W-1:0] dist_lo_q;
  reg [LSU_PA_W-1:0] dist_hi_q;
  wire dist_hit;
  wire                         ag_take = ag_first_q && cand_valid_q && !ld_bus_lost &&
      cand_usable_q && cand_ppn_q == ag_ppn && cand_beat_q == ag_va[11:5] && !dist_hit;

  // descriptors to the drain
  wire desc_room;
  wire mdesc_room;
  wire eq_room;
  wire ag_room = desc_room && mdesc_room;

  // element form: page queue head
  wire [1:0] ag_estate = ld_elem_data[LSU_PQ_STATE_LSB+:2];
  wire [LSU_PA_W-1:0] ag_epa = {
    ld_elem_data[LSU_PQ_PPN_LSB+:LSU_PPN_W], ld_elem_data[LSU_PQ_OFF_LSB+:LSU_OFF_W]
  };
  wire [LSU_PA_W-1:0] ag_epa_last = {
    ag_epa[LSU_PA_W-1:3], ag_epa[2:0] | ((3'd1 << op_eew_q[ag_e]) - 3'd1)
  };
  wire ag_ehere = ag_eactive && ag_estart_q && ld_elem_valid && ld_elem_entry == ag_e;
  wire ag_eok = ag_estate == LSU_SLOT_OK;

  // request range for the ordering checks
  wire [LSU_PA_W-1:0] ag_req_lo = ag_elem ? ag_epa : {ag_ppn, ag_va[11:0]};
  wire [LSU_PA_W-1:0] ag_req_hi = ag_elem ? ag_epa_last : {ag_ppn, ag_req_last[11:0]};

  // ordering against older stores
  reg [LSU_OPS-1:0] ag_st_match;
  reg ag_wr_match;
  reg cand_conflict;
  wire ag_hazard = |(op_older_q[ag_e] & ag_st_match) || ag_wr_match;

  wire lrb_alloc_ready;
  wire [LSU_LRB_ID_W-1:0] lrb_alloc_id;
  wire lrb_done_valid;
  wire [LSU_LRB_ID_W-1:0] lrb_done_id;

  // actions
  wire ag_stop = ag_active && ag_room && ag_slot == LSU_SLOT_STOP;
  wire ag_null = ag_active && ag_room && ag_slot == LSU_SLOT_SKIP && lrb_alloc_ready;
  wire ag_kept = ag_active && ag_room && ag_slot == LSU_SLOT_OK && ag_take;
  wire                         ag_read = ag_active && ag_room && ag_slot == LSU_SLOT_OK &&
      !ag_take && lrb_alloc_ready && ld_ar_ready && !ag_hazard;
  wire ag_step = ag_null || ag_read;
  wire [7:0] ag_next_beat = ag_kept ? ag_va[12:5] + 8'd1 : ag_blk_last[12:5] + 8'd1;
  wire ag_finish = ag_stop || (ag_step && ag_req_final) || (ag_kept && ag_kept_final);
  wire [LSU_BYTES_W-1:0] ag_eff = ag_stop ? ag_off[LSU_BYTES_W-1:0] : op_bytes_q[ag_e];

  // element form actions: descriptor first, then one entry a cycle
  wire ag_edesc = ag_eactive && !ag_estart_q && desc_room;
  wire ag_ereq = ag_ehere && ag_eok && lrb_alloc_ready && eq_room && !ag_hazard;
  wire ag_eread = ag_ereq && ld_ar_ready;
  wire ag_eend = ag_ehere && !ag_eok && eq_room;

  assign ld_elem_take = ag_eread || ag_eend;

  // received in order
  wire [LSU_OP_W-1:0] recv_e = op_recv_q;
  wire                         recv_fire = op_valid_q[recv_e] && op_gen_q[recv_e] &&
      op_issued_q[recv_e] == op_done_q[recv_e];

  function automatic overlap;
    input [LSU_PA_W-1:0] lo_a;
    input [LSU_PA_W-1:0] hi_a;
    input [LSU_PA_W-1:0] lo_b;
    input [LSU_PA_W-1:0] hi_b;
    begin
      overlap = lo_a <= hi_b && lo_b <= hi_a;
    end
  endfunction

  // Store overlap compares
  wire [LSU_PA_W-1:0] cand_lo = {ag_ppn, ag_req_last[11:5], 5'd0};
  wire [LSU_PA_W-1:0] cand_hi = {ag_ppn, ag_req_last[11:5], 5'h1f};
  integer s;
  always @(*) begin
    ag_st_match   = {LSU_OPS{1'b0}};
    cand_conflict = 1'b0;
    for (s = 0; s < 2 * LSU_OPS; s = s + 1) begin
      if (st_piece_valid[s] && overlap(
              st_piece_lo[s*LSU_PA_W+:LSU_PA_W],
              st_piece_hi[s*LSU_PA_W+:LSU_PA_W],
              ag_req_lo,
              ag_req_hi
          )) begin
        ag_st_match[s/2] = 1'b1;
      end
      if (st_piece_valid[s] && st_live[s/2] && overlap(
              st_piece_lo[s*LSU_PA_W+:LSU_PA_W], st_piece_hi[s*LSU_PA_W+:LSU_PA_W], cand_lo, cand_hi
          )) begin
        cand_conflict = 1'b1;
      end
    end

    // A write that overlaps the load is always from an older store, because a
    // younger one waits for the load to be received before it sends the write.
    ag_wr_match = 1'b0;
    for (s = 0; s < LSU_MAX_WRITES; s = s + 1) begin
      if (st_wr_valid[s] && overlap(
              st_wr_lo[s*LSU_PA_W+:LSU_PA_W], st_wr_hi[s*LSU_PA_W+:LSU_PA_W], ag_req_lo, ag_req_hi
          )) begin
        ag_wr_match = 1'b1;
      end
      if (st_wr_valid[s] && overlap(
              st_wr_lo[s*LSU_PA_W+:LSU_PA_W], st_wr_hi[s*LSU_PA_W+:LSU_PA_W], cand_lo, cand_hi
          )) begin
        cand_conflict = 1'b1;
      end
    end

    if (dist_valid_q && overlap(dist_lo_q, dist_hi_q, cand_lo, cand_hi)) begin
      cand_conflict = 1'b1;
    end
  end

  assign dist_hit = dist_valid_q && overlap(
      dist_lo_q, dist_hi_q, {cand_ppn_q, cand_beat_q, 5'd0}, {cand_ppn_q, cand_beat_q, 5'h1f}
  );

  // Pieces for the store pipe, one range per page, or the element range of a strided op
  genvar g;
  generate
    for (g = 0; g < LSU_OPS; g = g + 1) begin : g_piece
      assign ld_piece_valid[2*g] = op_valid_q[g] && (op_elem_q[g] ? op_range_q[g] :
          op_slot_q[2*g] == LSU_SLOT_OK);
      assign ld_piece_lo[2*g*LSU_PA_W+:LSU_PA_W] = op_elem_q[g] ? op_min_q[g] :
          {op_ppn_q[2*g], op_start_q[g]};
      assign ld_piece_hi[2*g*LSU_PA_W+:LSU_PA_W] = op_elem_q[g] ? op_max_q[g] :
          {op_ppn_q[2*g], op_two_q[g] ? 12'hfff : op_end_q[g]};
      assign ld_piece_valid[2*g+1] = op_valid_q[g] && !op_elem_q[g] && op_two_q[g] &&
          op_slot_q[2*g+1] == LSU_SLOT_OK;
      assign ld_piece_lo[(2*g+1)*LSU_PA_W+:LSU_PA_W] = {op_ppn_q[2*g+1], 12'd0};
      assign ld_piece_hi[(2*g+1)*LSU_PA_W+:LSU_PA_W] = {op_ppn_q[2*g+1], op_end_q[g]};
    end
  endgenerate

  assign ld_live = op_valid_q;
  assign ld_launch_ready = !op_valid_q[op_tail_q];
  assign ld_launch_entry = op_tail_q;

  // Read request
  assign ld_ar_valid = (ag_active && ag_room && ag_slot == LSU_SLOT_OK && !ag_take &&
      lrb_alloc_ready && !ag_hazard) || ag_ereq;
  // An ordered indexed load reads on ARID 0, which the subordinate answers (and, for a
  // device, performs) in issue order. Reorder buffer entry 0 reads on ARID 0 as well,
  // so every ARID 0 read queues its entry, and ARID 0 data goes to the oldest one.
  // Block forms read on ARID 0 too. Their beats drain in order, so data answered ahead
  // of an older read would only hold entries that later reads need.
  assign ld_ar_id = !ag_elem || op_ord_q[ag_e] ? LSU_ORD_ID : lrb_alloc_id;

  wire ord_push = (ag_read || ag_eread) && ld_ar_id == LSU_ORD_ID;
  wire [LSU_LRB_ID_W-1:0] ord_entry;
  // the checker reads the queue state
  // verilator lint_off UNUSEDSIGNAL
  wire ord_valid;
  wire [LSU_LRB_ID_W:0] ord_count;
  // verilator lint_on UNUSEDSIGNAL
  wire [LSU_LRB_ID_W-1:0] fill_id = ld_r_id == LSU_ORD_ID ? ord_entry : ld_r_id;

  // Entries of the ARID 0 reads in issue order. A bus reset loses them all, so the
  // queue is emptied then.
  bv_lsu_fifo #(
      .DEPTH(LSU_LRB_ENTRIES),
      .WIDTH(LSU_LRB_ID_W)
  ) u_ord (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (ld_bus_lost),
      .push      (ord_push),
      .push_data (lrb_alloc_id),
      .pop       (ld_r_valid && ld_r_id == LSU_ORD_ID && lrb_done_valid),
      .head_valid(ord_valid),
      .head_data (ord_entry),
      .count     (ord_count)
  );

  assign ld_ar_addr = ag_elem ? {ag_epa[LSU_PA_W-1:5], 5'd0} : {ag_ppn, ag_va[11:5], 5'd0};
  assign ld_ar_len  = ag_elem ? 8'd0 : ag_beats_m1;

  // Op queue state
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_beat_q   <= 7'd0;
      cand_ppn_q    <= 44'd0;
      op_valid_q    <= {LSU_OPS{1'b0}};
      op_gen_q      <= {LSU_OPS{1'b0}};
      op_tail_q     <= {LSU_OP_W{1'b0}};
      op_recv_q     <= {LSU_OP_W{1'b0}};
      ag_ptr_q      <= {LSU_OP_W{1'b0}};
      ag_first_q    <= 1'b1;
      ag_va_q       <= 13'd0;
      ag_last_q     <= 8'd0;
      ag_kept_q     <= 1'b0;
      ag_estart_q   <= 1'b0;
      op_elem_q     <= {LSU_OPS{1'b0}};
      op_ord_q      <= {LSU_OPS{1'b0}};
      op_seg_q      <= {LSU_OPS{1'b0}};
      op_sblk_q     <= {LSU_OPS{1'b0}};
      op_range_q    <= {LSU_OPS{1'b0}};
      cand_valid_q  <= 1'b0;
      cand_usable_q <= 1'b0;
      dist_valid_q  <= 1'b0;
      ld_recv       <= {LSU_OPS{1'b0}};
      for (e = 0; e < LSU_OPS; e = e + 1) begin
        op_older_q[e] <= {LSU_OPS{1'b0}};
        op_issued_q[e] <= 6'd0;
        op_done_q[e] <= 6'd0;
        op_slot_q[2*e] <= LSU_SLOT_PEND;
        op_slot_q[2*e+1] <= LSU_SLOT_PEND;
      end
    end else begin
      ld_recv <= {LSU_OPS{1'b0}};

      // Reads lost at a bus reset count as returned. A launch in the same cycle
      // clears its own counts below.
      if (ld_bus_lost) begin
        for (e = 0; e < LSU_OPS; e = e + 1) begin
          op_done_q[e] <= op_issued_q[e];
        end
      end

      // launch
      if (launch_fire) begin
        op_valid_q[op_tail_q]        <= 1'b1;
        op_gen_q[op_tail_q]          <= 1'b0;
        op_older_q[op_tail_q]        <= st_live & ~st_retire;
        op_elem_q[op_tail_q]         <= ld_launch_elem;
        op_ord_q[op_tail_q]          <= ld_launch_uop[BV_UOP_MOP_LSB+:2] == BV_MOP_INDEX_ORD;
        op_seg_q[op_tail_q]          <= launch_seg && !launch_sblk;
        op_sblk_q[op_tail_q]         <= launch_sblk;
        op_range_q[op_tail_q]        <= 1'b0;
        op_issued_q[op_tail_q]       <= 6'd0;
        op_done_q[op_tail_q]         <= 6'd0;
        op_slot_q[{op_tail_q, 1'b0}] <= LSU_SLOT_PEND;
        op_slot_q[{op_tail_q, 1'b1}] <= LSU_SLOT_PEND;
        op_tail_q                    <= op_tail_q + 1'b1;
      end

      // older stores retire
      for (e = 0; e < LSU_OPS; e = e + 1) begin
        if (!(launch_fire && op_tail_q == e[LSU_OP_W-1:0])) begin
          op_older_q[e] <= op_older_q[e] & ~st_retire;
        end
      end

      // page slots
      if (ld_dist_valid) begin
        op_slot_q[{ld_dist_entry, ld_dist_page}] <= ld_dist_state;
      end

      // address generator
      // the next burst starts at the beat after the kept beat or the last burst
      if (ag_step || ag_kept) begin
        ag_first_q <= 1'b0;
        ag_va_q    <= {ag_next_beat, 5'd0};
        ag_last_q  <= burst_end(ag_next_beat);
      end
      if (ag_kept) begin
        ag_kept_q <= 1'b1;
      end
      if (ag_read || ag_eread) begin
        op_issued_q[ag_e] <= op_issued_q[ag_e] + 6'd1;
      end
      if (ag_eread) begin
        op_range_q[ag_e] <= 1'b1;
      end
      if (ag_edesc) begin
        ag_estart_q <= 1'b1;
      end
      if (ag_eend) begin
        op_gen_q[ag_e] <= 1'b1;
        ag_ptr_q       <= ag_ptr_q + 1'b1;
        ag_estart_q    <= 1'b0;
      end
      if (ag_finish) begin
        op_gen_q[ag_e] <= 1'b1;
        ag_ptr_q       <= ag_ptr_q + 1'b1;
        ag_first_q     <= 1'b1;
        ag_kept_q      <= 1'b0;
      end

      // kept beat candidate
      // Beats that an op ended by a fault marker read before the marker replace
      // the candidate in the drain. A bus reset drops it like a fence, because the
      // read that fills it may be among the lost ones.
      if (ld_fence_drop || ld_bus_lost || ag_edesc || ag_stop) begin
        cand_valid_q <= 1'b0;
      end else if (ag_null) begin
        // a skipped block passes through the drain and replaces the kept beat
        cand_valid_q <= 1'b0;
      end else if (ag_read && ag_req_final) begin
        cand_valid_q  <= 1'b1;
        cand_usable_q <= !cand_conflict;
        cand_ppn_q    <= ag_ppn;
        cand_beat_q   <= ag_req_last[11:5];
      end else if (dist_hit && cand_valid_q) begin
        cand_usable_q <= 1'b0;
      end
      dist_valid_q <= st_dist_valid;

      // reads returned
      if (lrb_done_valid) begin
        op_done_q[lrb_owner_q[lrb_done_id]] <= op_done_q[lrb_owner_q[lrb_done_id]] + 6'd1;
      end

      // received, entry freed
      if (recv_fire) begin
        op_valid_q[recv_e] <= 1'b0;
        ld_recv[recv_e]    <= 1'b1;
        op_recv_q          <= op_recv_q + 1'b1;
      end
    end
  end

  // Op fields
  always @(posedge clk) begin
    if (launch_fire) begin
      op_tag_q[op_tail_q]   <= ld_launch_tag;
      op_vd_q[op_tail_q]    <= ld_launch_uop[BV_UOP_VD_LSB+:5];
      op_eew_q[op_tail_q]   <= launch_eew;
      op_vm_q[op_tail_q]    <= ld_launch_uop[BV_UOP_VM_BIT];
      op_lo_q[op_tail_q]    <= launch_lo[LSU_BYTES_W-1:0];
      op_bytes_q[op_tail_q] <= launch_bytes[LSU_BYTES_W-1:0];
      op_start_q[op_tail_q] <= launch_start;
      op_end_q[op_tail_q]   <= launch_last[11:0];
      op_burst_q[op_tail_q] <= launch_burst;
      op_two_q[op_tail_q]   <= launch_last[12];
      op_rot_q[op_tail_q]   <= launch_base[4:0];
      op_flog_q[op_tail_q]  <= launch_flog;
      op_nf_q[op_tail_q]    <= launch_nf;
      op_vstart_q[op_tail_q] <= launch_vstart;
      op_vlim_q[op_tail_q]  <= launch_vl;
    end
    if (ld_dist_valid) begin
      op_ppn_q[{ld_dist_entry, ld_dist_page}] <= ld_dist_ppn;
    end
    if (st_dist_valid) begin
      dist_lo_q <= st_dist_lo;
      dist_hi_q <= st_dist_hi;
    end
    // A stop entry carries its fault element, where a segment load's writes end
    if (ld_dist_valid && ld_dist_state == LSU_SLOT_STOP) begin
      op_vlim_q[ld_dist_entry] <= {1'b0, ld_elem_data[LSU_PQ_ELEM_LSB+:LSU_ELEM_W]};
    end
    if (ag_read || ag_eread) begin
      lrb_owner_q[lrb_alloc_id] <= ag_e;
    end
    if (ag_eread) begin
      op_min_q[ag_e] <= (!op_range_q[ag_e] || ag_epa < op_min_q[ag_e]) ? ag_epa : op_min_q[ag_e];
      op_max_q[ag_e] <= (!op_range_q[ag_e] || ag_epa_last > op_max_q[ag_e]) ? ag_epa_last :
          op_max_q[ag_e];
    end
  end

  // Drain descriptors
  wire [LSU_DESC_W-1:0] desc_push_data = {
    op_vlim_q[ag_e],
    op_vstart_q[ag_e],
    op_nf_q[ag_e],
    op_sblk_q[ag_e],
    op_flog_q[ag_e],
    op_seg_q[ag_e],
    ag_elem,
    op_tag_q[ag_e],
    op_vd_q[ag_e],
    op_eew_q[ag_e],
    op_vm_q[ag_e],
    op_lo_q[ag_e],
    ag_eff,
    op_rot_q[ag_e],
    ag_kept_q || ag_kept
  };
  // verilator lint_off UNUSEDSIGNAL
  wire [LSU_BYTES_W:0] desc_hi = {1'b0, op_lo_q[ag_e]} + {1'b0, ag_eff} - 1'b1;
  // verilator lint_on UNUSEDSIGNAL
  // A segment load reads one mask chunk per group of NFIELDS slices
  wire [3:0] desc_fields = {1'b0, op_nf_q[ag_e]} + 4'd1;
  // verilator lint_off UNUSEDSIGNAL
  wire [11:0] desc_group0 = {3'd0, op_vstart_q[ag_e]} << op_eew_q[ag_e];
  // verilator lint_on UNUSEDSIGNAL
  wire [3:0] desc_j0 = op_sblk_q[ag_e] ? desc_group0[8:5] : op_lo_q[ag_e][8:5];
  wire [3:0] desc_jlast = op_sblk_q[ag_e] ? group_of(desc_hi[8:5], desc_fields) : desc_hi[8:5];
  wire [LSU_MDESC_W-1:0] mdesc_push_data = {op_tag_q[ag_e], op_eew_q[ag_e], desc_j0, desc_jlast};

  function automatic [3:0] group_of;
    input [3:0] slice;
    input [3:0] fields;
    integer q;
    begin
      group_of = 4'd0;
      for (q = 1; q < 16; q = q + 1) begin
        if ({4'd0, q[3:0]} * {4'd0, fields} <= {4'd0, slice}) group_of = q[3:0];
      end
    end
  endfunction
  wire mdesc_push = ag_finish && !op_vm_q[ag_e] && ag_eff != {LSU_BYTES_W{1'b0}};

  wire desc_valid;
  wire [LSU_DESC_W-1:0] desc_data;
  wire desc_pop;
  wire [LSU_OPS_CNT_W-1:0] desc_count;
  wire eq_valid;
  wire [LSU_EQ_W-1:0] eq_data;
  wire eq_pop;
  wire [LSU_READS_CNT_W-1:0] eq_count;
  wire [LSU_EQ_W-1:0] eq_push_data = {
    ld_elem_data[LSU_PQ_FIELD_LSB+:3],
    ld_elem_data[LSU_PQ_ELEM_LSB+:LSU_ELEM_W],
    ag_epa[4:0],
    ag_eread,
    ag_eend
  };

  assign eq_room = eq_count != 6'd32;

  bv_lsu_fifo #(
      .DEPTH(LSU_LRB_ENTRIES),
      .WIDTH(LSU_EQ_W)
  ) u_eq (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push      (ag_eread || ag_eend),
      .push_data (eq_push_data),
      .pop       (eq_pop),
      .head_valid(eq_valid),
      .head_data (eq_data),
      .count     (eq_count)
  );

  wire mdesc_valid;
  wire [LSU_MDESC_W-1:0] mdesc_data;
  wire mdesc_pop;
  wire [LSU_OPS_CNT_W-1:0] mdesc_count;

  // One descriptor a load, for as many loads as the pipe holds, so the address
  // generator can use the entries the drain frees while it is still in a load
  assign desc_room  = desc_count != LSU_OPS[LSU_OPS_CNT_W-1:0];
  assign mdesc_room = mdesc_count != LSU_OPS[LSU_OPS_CNT_W-1:0];

  bv_lsu_fifo #(
      .DEPTH(LSU_OPS),
      .WIDTH(LSU_DESC_W)
  ) u_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push      (ag_finish || ag_edesc),
      .push_data (desc_push_data),
      .pop       (desc_pop),
      .head_valid(desc_valid),
      .head_data (desc_data),
      .count     (desc_count)
  );

  bv_lsu_fifo #(
      .DEPTH(LSU_OPS),
      .WIDTH(LSU_MDESC_W)
  ) u_mdesc (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push      (mdesc_push),
      .push_data (mdesc_push_data),
      .pop       (mdesc_pop),
      .head_valid(mdesc_valid),
      .head_data (mdesc_data),
      .count     (mdesc_count)
  );

  // Reorder buffer
  wire                  lrb_beat_valid;
  wire [BV_SLICE_W-1:0] lrb_beat_data;
  wire                  lrb_beat_off;
  wire                  lrb_beat_pop;
  wire                  lrb_empty;
  wire                  lrb_done_err;
  wire [           1:0] lrb_done_resp;

  bv_lsu_lrb #(
      .LANES  (BV_LANES),
      .ENTRIES(LSU_LRB_ENTRIES),
      .BEATS  (4),
      .ADDR_W (56)
  ) u_lrb (
      .clk               (clk),
      .rst_n             (rst_n),
      .lrb_alloc_valid   (ag_step || ag_eread),
      .lrb_alloc_null    (ag_null),
      .lrb_alloc_beats_m1(ag_elem ? 2'd0 : ag_beats_m1[1:0]),
      .lrb_alloc_addr    (ld_ar_addr),
      .lrb_alloc_ready   (lrb_alloc_ready),
      .lrb_alloc_id      (lrb_alloc_id),
      .lrb_fill_valid    (ld_r_valid),
      .lrb_fill_id       (fill_id),
      .lrb_fill_data     (ld_r_data),
      .lrb_fill_resp     (ld_r_resp),
      .lrb_abort         (ld_bus_lost),
      .lrb_done_valid    (lrb_done_valid),
      .lrb_done_id       (lrb_done_id),
      .lrb_done_err      (lrb_done_err),
      .lrb_done_resp     (lrb_done_resp),
      .lrb_done_addr     (ld_err_addr),
      .lrb_beat_valid    (lrb_beat_valid),
      .lrb_beat_data     (lrb_beat_data),
      .lrb_beat_off      (lrb_beat_off),
      .lrb_beat_pop      (lrb_beat_pop),
      .lrb_empty         (lrb_empty)
  );

  // Bus errors a cycle after the response, the address with them
  reg       err_valid_q;
  reg [1:0] err_resp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= lrb_done_valid && lrb_done_err;
    end
  end

  always @(posedge clk) begin
    err_resp_q <= lrb_done_resp;
  end

  assign ld_err_valid = err_valid_q;
  assign ld_err_resp  = err_resp_q;

  // Drain
  wire drain_idle;

  bv_lsu_ld_drain #(
      .TAG_W(TAG_W)
  ) u_drain (
      .clk             (clk),
      .rst_n           (rst_n),
      .desc_valid      (desc_valid),
      .desc_data       (desc_data),
      .desc_pop        (desc_pop),
      .eq_valid        (eq_valid),
      .eq_data         (eq_data),
      .eq_pop          (eq_pop),
      .mdesc_valid     (mdesc_valid),
      .mdesc_data      (mdesc_data),
      .mdesc_pop       (mdesc_pop),
      .beat_valid      (lrb_beat_valid),
      .beat_data       (lrb_beat_data),
      .beat_off        (lrb_beat_off),
      .beat_pop        (lrb_beat_pop),
      .seq_rdp_ok      (seq_rdp_ok),
      .seq_wrp_ok      (seq_wrp_ok),
      .dr_rd_valid     (ld_rd_valid),
      .dr_rd_slice     (ld_rd_slice),
      .dr_rd_tag       (ld_rd_tag),
      .dr_rd_mask_idx  (ld_rd_mask_idx),
      .dr_rd_grant     (ld_rd_grant),
      .dr_rd_data_valid(ld_rd_data_valid),
      .dr_rd_mask      (ld_rd_mask),
      .dr_wr_valid     (ld_wr_valid),
      .dr_wr_slice     (ld_wr_slice),
      .dr_wr_tag       (ld_wr_tag),
      .dr_wr_data      (ld_wr_data),
      .dr_wr_be        (ld_wr_be),
      .dr_wr_grant     (ld_wr_grant),
      .dr_wrb_valid    (ld_wrb_valid),
      .dr_wrb_tag      (ld_wrb_tag),
      .dr_wrb_slices   (ld_wrb_slices),
      .dr_cmp_valid    (ld_cmp_valid),
      .dr_cmp_tag      (ld_cmp_tag),
      .dr_idle         (drain_idle)
  );

  // reads the bus still owes
  reg reads_open;
  integer o;
  always @(*) begin
    reads_open = 1'b0;
    for (o = 0; o < LSU_OPS; o = o + 1) begin
      if (op_valid_q[o] && op_issued_q[o] != op_done_q[o]) begin
        reads_open = 1'b1;
      end
    end
  end
  assign ld_reads_open = reads_open;

  assign ld_idle = op_valid_q == {LSU_OPS{1'b0}} && lrb_empty && drain_idle && !desc_valid && !mdesc_valid &&
      !eq_valid;

endmodule
