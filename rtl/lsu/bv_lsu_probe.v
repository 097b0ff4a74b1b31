// Probe engine: checks and translates every page of a memory op before its answer
//
// Ops are probed one at a time in program order. A block form pushes one page queue entry
// per page (a translation, a skip or a stop marker), and an element form walks its active
// elements one a cycle and pushes one entry per element, looking up the micro-TLB only
// when the page changes. The answer leaves with the last entry.
module bv_lsu_probe #(
    parameter integer UOP_W = 330,
    parameter integer TAG_W = 5
) (
    clk,
    rst_n,
    xlt_rst_n,
    prb_alive,
    disp_prb_valid,
    lsu_prb_ready,
    disp_prb_uop,
    disp_prb_tag,
    lsu_ans_valid,
    lsu_ans_fault,
    lsu_ans_cause,
    lsu_ans_tval,
    lsu_ans_vstart,
    lsu_ans_trim,
    xlt_req_valid,
    xlt_req_ready,
    xlt_req_vpn,
    xlt_req_store,
    xlt_rsp_valid,
    xlt_rsp_ppn,
    xlt_rsp_fault,
    seq_rdp_ok,
    prb_rd_valid,
    prb_rd_slice,
    prb_rd_tag,
    prb_rd_mask_idx,
    prb_rd_grant,
    prb_rd_data_valid,
    prb_rd_mask,
    prb_rd_data,
    pageq_push,
    pageq_push_data,
    pageq_room,
    prb_flush,
    prb_idle
);

  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_lsu_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire xlt_rst_n;
  input wire prb_alive;

  // probe request and answer
  input wire disp_prb_valid;
  output wire lsu_prb_ready;
  input wire [UOP_W-1:0] disp_prb_uop;
  input wire [TAG_W-1:0] disp_prb_tag;
  output reg lsu_ans_valid;
  output reg lsu_ans_fault;
  output reg [BV_CAUSE_W-1:0] lsu_ans_cause;
  output reg [BV_XLEN-1:0] lsu_ans_tval;
  output reg [BV_VSTART_W-1:0] lsu_ans_vstart;
  output reg lsu_ans_trim;

  // translation port
  output wire xlt_req_valid;
  input wire xlt_req_ready;
  output wire [BV_VPN_W-1:0] xlt_req_vpn;
  output wire xlt_req_store;
  input wire xlt_rsp_valid;
  input wire [LSU_PPN_W-1:0] xlt_rsp_ppn;
  input wire [BV_XLT_FAULT_W-1:0] xlt_rsp_fault;

  // mask reads of v0
  input wire [BV_NUM_SLICES-1:0] seq_rdp_ok;
  output wire prb_rd_valid;
  output wire [BV_SLICE_IDX_W-1:0] prb_rd_slice;
  output wire [TAG_W-1:0] prb_rd_tag;
  output wire [BV_ELEM_IDX_W-1:0] prb_rd_mask_idx;
  input wire prb_rd_grant;
  input wire prb_rd_data_valid;
  input wire [BV_MASK_BITS_W-1:0] prb_rd_mask;
  input wire [BV_SLICE_W-1:0] prb_rd_data;

  // page queue
  output wire pageq_push;
  output wire [LSU_PQ_W-1:0] pageq_push_data;
  input wire pageq_room;

  // fence
  input wire prb_flush;
  output wire prb_idle;

  localparam [4:0] PS_IDLE = 5'd0;
  localparam [4:0] PS_PLAN = 5'd1;
  localparam [4:0] PS_SCAN = 5'd2;
  localparam [4:0] PS_CHECK = 5'd3;
  localparam [4:0] PS_PAGE = 5'd4;
  localparam [4:0] PS_LOOK = 5'd5;
  localparam [4:0] PS_XREQ = 5'd6;
  localparam [4:0] PS_XWAIT = 5'd7;
  localparam [4:0] PS_PUSH = 5'd8;
  localparam [4:0] PS_EMUL = 5'd9;
  localparam [4:0] PS_EWALK = 5'd10;
  localparam [4:0] PS_ELOOK = 5'd11;
  localparam [4:0] PS_EIDX = 5'd12;
  localparam [4:0] PS_SEG = 5'd13;
  localparam [4:0] PS_SDIV = 5'd14;
  localparam [4:0] PS_FOFF = 5'd15;
  localparam [4:0] PS_FADDR = 5'd16;

  reg [4:0] ps_q;
  reg xlt_owed_q;

  // op
  reg [BV_TAG_W-1:0] p_tag_q;
  reg p_store_q;
  reg [1:0] p_eew_q;
  reg p_vm_q;
  reg p_ff_q;
  reg [BV_VADDR_W-1:0] p_base_q;
  reg [9:0] p_vstart_q;
  reg [BV_VL_W-1:0] p_vl_q;
  reg [BV_VADDR_W-1:0] p_start_q;
  reg [BV_VPN_W-1:0] p_last_q;
  reg p_fresh_q;
  reg [12:0] cap_start_q;
  reg [1:0] cap_last_step_q;
  reg [9:0] p_e1_q;
  reg p_page_q;
  reg p_elem_q;
  reg p_sblk_q;
  reg [3:0] p_fields_q;
  reg [8:0] p_squot_q;
  reg p_strad_q;
  reg p_index_q;
  reg [1:0] p_ieew_q;
  reg [BV_VREG_IDX_W-1:0] p_vs2_q;
  reg [BV_XLEN-1:0] p_stride_q;

  // index slice
  reg [BV_SLICE_W-1:0] e_islice_q;
  reg [3:0] e_islice_num_q;
  reg e_islice_valid_q;
  reg e_islice_pend_q;

  // element walk
  reg [9:0] e_idx_q;
  reg [BV_VADDR_W-1:0] e_addr_q;
  reg [BV_VADDR_W-1:0] e_faddr_q;
  reg [3:0] e_mul_q;
  reg [1:0] e_page_valid_q;
  reg [BV_VPN_W-1:0] e_vpn_q[0:1];
  reg [LSU_PPN_W-1:0] e_ppn_q[0:1];
  reg [2:0] e_field_q;
  reg e_filling_q;
  reg p_seg_q;
  reg [2:0] p_nf_q;
  reg [BV_MASK_BITS_W-1:0] e_mask_q;
  reg [4:0] e_mask_chunk_q;
  reg e_mask_valid_q;
  reg e_mask_pend_q;
  reg [BV_XLEN-1:0] fault_tval_q;
  reg [19:0] fault_off_q;
  reg e_fill_q;

  // active elements per page
  reg [1:0] act_q;
  reg [9:0] first_q[0:1];

  // mask scan
  reg [4:0] scan_req_q;
  reg [4:0] scan_rsp_q;

  // staged page queue entry and answer
  reg [1:0] push_state_q;
  reg [LSU_PPN_W-1:0] push_ppn_q;
  reg push_last_q;
  reg [BV_CAUSE_W-1:0] fault_cause_q;
  reg [9:0] fault_k_q;

  wire [1:0] uop_eew = disp_prb_uop[BV_UOP_EEW_LSB+:2];
  wire [1:0] uop_sew = disp_prb_uop[BV_UOP_SEW_LSB+:2];
  wire [2:0] uop_nf = disp_prb_uop[BV_UOP_NF_LSB+:3];
  // Whole-register accesses use NFIELDS as a register count and are block forms
  wire uop_seg = uop_nf != 3'd0 && !(disp_prb_uop[BV_UOP_MOP_LSB+:2] == BV_MOP_UNIT &&
      disp_prb_uop[BV_UOP_UMOP_LSB+:BV_UOP_UMOP_W] == BV_UMOP_WHOLE);
  wire [2:0] uop_unit = disp_prb_uop[BV_UOP_UNIT_LSB+:3];
  wire [1:0] uop_mop = disp_prb_uop[BV_UOP_MOP_LSB+:2];
  wire [4:0] uop_umop = disp_prb_uop[BV_UOP_UMOP_LSB+:BV_UOP_UMOP_W];
  wire prb_fire = disp_prb_valid && lsu_prb_ready;
  // A unit-stride segment access is a block form over its segments
  wire uop_sblk = uop_seg && uop_mop == BV_MOP_UNIT;

  // First and last byte of the request. Only the page offsets are added at the port,
  // into registers loaded every cycle, because a 64-bit add behind the late uop
  // bits does not fit. The first byte's carry and the last byte's page step (-1, 0
  // or +1, since the request spans at most 4 KB) select the page numbers in the
  // plan cycle from the registered base.
  wire [9:0] uop_vstart = {1'b0, disp_prb_uop[BV_UOP_VSTART_LSB+:BV_VSTART_W]};
  wire [13:0] uop_len_m1 = {1'b0, elem_bytes(
      disp_prb_uop[BV_UOP_VL_LSB+:BV_VL_W], uop_eew
  )} - 14'd1;
  wire [12:0] uop_start = {1'b0, disp_prb_uop[BV_UOP_SCALAR_LSB+:12]} + elem_bytes(
      uop_vstart, uop_eew
  );
  // verilator lint_off UNUSEDSIGNAL
  wire [13:0] uop_last = {2'd0, disp_prb_uop[BV_UOP_SCALAR_LSB+:12]} + uop_len_m1;
  // verilator lint_on UNUSEDSIGNAL

  function automatic [12:0] elem_bytes;
    input [9:0] count;
    input [1:0] eew;
    begin
      case (eew)
        2'd0: elem_bytes = {3'd0, count};
        2'd1: elem_bytes = {2'd0, count, 1'b0};
        2'd2: elem_bytes = {1'd0, count, 2'd0};
        default: elem_bytes = {count, 3'd0};
      endcase
    end
  endfunction

  // plan
  wire [BV_VPN_W-1:0] p_base_page = p_base_q[63:12];
  wire [BV_VPN_W-1:0] p_page_up = p_base_page + 52'd1;
  wire [BV_VPN_W-1:0] p_page_down = p_base_page - 52'd1;
  wire [BV_VPN_W-1:0] cap_start_page = cap_start_q[12] ? p_page_up : p_base_page;
  wire [BV_VPN_W-1:0] cap_last_page = cap_last_step_q == 2'b01 ? p_page_up :
      cap_last_step_q == 2'b11 ? p_page_down : p_base_page;
  wire [BV_VADDR_W-1:0] p_start = p_fresh_q ? {cap_start_page, cap_start_q[11:0]} : p_start_q;
  wire [BV_VPN_W-1:0] p_last = p_fresh_q ? cap_last_page : p_last_q;
  wire p_two = p_start[63:12] != p_last;
  wire [12:0] p_room0 = 13'h1000 - {1'b0, p_start[11:0]};
  // Only meaningful when the op spans two pages, and then it fits ten bits
  // verilator lint_off WIDTHTRUNC
  wire [9:0] p_page0_elems = p_room0 >> p_eew_q;
  // verilator lint_on WIDTHTRUNC
  wire p_misaligned = (p_base_q[2:0] & ((3'd1 << p_eew_q) - 3'd1)) != 3'd0;
  wire [9:0] p_end0 = p_two ? p_e1_q + {9'd0, p_strad_q} : p_vl_q;

  // Segment bytes of a block segment load
  // verilator lint_off UNUSEDSIGNAL
  wire [15:0] s_lo = ({7'd0, p_vstart_q[8:0]} * {12'd0, p_fields_q}) << p_eew_q;
  wire [15:0] s_hi = ({6'd0, p_vl_q} * {12'd0, p_fields_q}) << p_eew_q;
  wire [BV_VADDR_W-1:0] s_last = p_base_q + {48'd0, s_hi} - 64'd1;
  // verilator lint_on UNUSEDSIGNAL

  // Segments that start on the first page, floor(room / NFIELDS) by a reciprocal
  // that is exact below 1024. Only an op on two pages uses it, and then the room is
  // below 512 bytes.
  reg [12:0] s_recip;
  always @(*) begin
    case (p_fields_q)
      4'd2: s_recip = 13'd4096;
      4'd3: s_recip = 13'd2731;
      4'd4: s_recip = 13'd2048;
      4'd5: s_recip = 13'd1639;
      4'd6: s_recip = 13'd1366;
      4'd7: s_recip = 13'd1171;
      default: s_recip = 13'd1024;
    endcase
  end
  wire [9:0] s_room = p_room0[9:0] >> p_eew_q;
  // verilator lint_off UNUSEDSIGNAL
  wire [22:0] s_quot_full = {13'd0, s_room} * {10'd0, s_recip};
  // verilator lint_on UNUSEDSIGNAL
  wire [8:0] s_quot = s_quot_full[21:13];
  wire [12:0] s_quot_bytes = ({4'd0, p_squot_q} * {9'd0, p_fields_q}) << p_eew_q;
  // Fault address of a block form, over two cycles: the offset of element or segment
  // k, then the address. A segment load's fault on the second page reports the page
  // boundary when segment k starts on the first.
  wire [19:0] s_fault_off = ({10'd0, fault_k_q} * {16'd0, p_fields_q}) << p_eew_q;
  wire [BV_VADDR_W-1:0] s_fault_addr = p_base_q + {44'd0, fault_off_q};
  wire [BV_VADDR_W-1:0] s_page1 = {p_last_q, 12'd0};
  wire [BV_XLEN-1:0] s_tval = p_sblk_q && p_page_q && s_fault_addr < s_page1 ? s_page1 : s_fault_addr;

  // mask scan of one 32-element chunk
  wire [4:0] scan_last = p_vl_q[9:5] - ((p_vl_q[4:0] == 5'd0) ? 5'd1 : 5'd0);
  wire scan_issue = ps_q == PS_SCAN && scan_req_q <= scan_last && seq_rdp_ok[{5'd0, scan_req_q[3]}];
  reg [BV_MASK_BITS_W-1:0] scan_in0;
  reg [BV_MASK_BITS_W-1:0] scan_in1;
  reg [4:0] scan_first0;
  reg [4:0] scan_first1;
  reg scan_any0;
  reg scan_any1;
  integer i;
  always @(*) begin
    scan_any0   = 1'b0;
    scan_any1   = 1'b0;
    scan_first0 = 5'd0;
    scan_first1 = 5'd0;
    for (i = 0; i < 32; i = i + 1) begin
      scan_in0[i] = prb_rd_mask[i] && {scan_rsp_q[3:0], i[4:0]} >= p_vstart_q[8:0] &&
          {1'b0, scan_rsp_q[3:0], i[4:0]} < p_end0;
      scan_in1[i] = prb_rd_mask[i] && p_two && {scan_rsp_q[3:0], i[4:0]} >= p_e1_q[8:0] &&
          {1'b0, scan_rsp_q[3:0], i[4:0]} < p_vl_q;
    end
    for (i = 31; i >= 0; i = i - 1) begin
      if (scan_in0[i]) begin
        scan_any0   = 1'b1;
        scan_first0 = i[4:0];
      end
      if (scan_in1[i]) begin
        scan_any1   = 1'b1;
        scan_first1 = i[4:0];
      end
    end
  end

  // element walk
  wire e_walk = ps_q == PS_EWALK;
  wire e_done = e_idx_q >= p_vl_q;
  wire e_mask_here = p_vm_q || (e_mask_valid_q && e_mask_chunk_q == e_idx_q[9:5]);
  wire e_active = p_vm_q || e_mask_q[e_idx_q[4:0]];
  // Field f of a segment. Its address is kept in a register beside the segment's,
  // because an add in front of the page compares and the page queue push does not
  // fit. A segment's fields are all checked before any is pushed.
  wire [BV_VADDR_W-1:0] e_faddr = e_faddr_q;
  wire [BV_VADDR_W-1:0] e_fnext = e_faddr_q + (64'd1 << p_eew_q);
  wire e_misaligned = (e_faddr[2:0] & ((3'd1 << p_eew_q) - 3'd1)) != 3'd0;
  wire e_hit0 = e_page_valid_q[0] && e_vpn_q[0] == e_faddr[63:12];
  wire e_hit1 = e_page_valid_q[1] && e_vpn_q[1] == e_faddr[63:12];
  wire e_same_page = e_hit0 || e_hit1;
  wire [LSU_PPN_W-1:0] e_ppn = e_hit0 ? e_ppn_q[0] : e_ppn_q[1];
  wire e_field_last = e_field_q == p_nf_q;
  wire e_fill_sel = e_page_valid_q[0] && e_vpn_q[0] == e_addr_q[63:12];
  wire e_ready = e_walk && !e_done && e_mask_here;
  wire e_push = e_ready && e_active && (e_filling_q || !p_seg_q) && !e_misaligned &&
      e_same_page && pageq_room;
  wire e_checked = e_ready && e_active && p_seg_q && !e_filling_q && !e_misaligned && e_same_page;
  wire e_fault = e_ready && e_active && !e_filling_q && e_misaligned;
  wire e_skip = e_ready && !e_active;
  wire e_next = e_skip || (e_push && e_field_last);
  wire e_look = e_ready && e_active && !e_filling_q && !e_misaligned && !e_same_page;
  wire        e_mask_issue = e_walk && !e_done && !e_mask_here && !e_mask_pend_q &&
      seq_rdp_ok[{5'd0, e_idx_q[8]}];
  wire [BV_VADDR_W-1:0] e_mul_add = e_addr_q + (p_stride_q << e_mul_q);
  wire [BV_VADDR_W-1:0] e_stride_next = e_addr_q + p_stride_q;

  // index of the current and of the next element
  // verilator lint_off UNUSEDSIGNAL
  wire [12:0] i_byte = {3'd0, e_idx_q} << p_ieew_q;
  wire [12:0] n_byte = {3'd0, e_idx_q + 10'd1} << p_ieew_q;
  wire [BV_SLICE_W-1:0] i_shift = e_islice_q >> {i_byte[4:0], 3'd0};
  wire [BV_SLICE_W-1:0] n_shift = e_islice_q >> {n_byte[4:0], 3'd0};
  // verilator lint_on UNUSEDSIGNAL
  wire [BV_XLEN-1:0] i_value = index_value(i_shift[BV_XLEN-1:0], p_ieew_q);
  wire [BV_XLEN-1:0] n_value = index_value(n_shift[BV_XLEN-1:0], p_ieew_q);
  wire i_here = e_islice_valid_q && e_islice_num_q == i_byte[8:5];
  wire n_here = e_islice_valid_q && e_islice_num_q == n_byte[8:5];
  wire [BV_SLICE_IDX_W-1:0] i_slice = {p_vs2_q, 1'b0} + {2'd0, i_byte[8:5]};
  wire e_idx_issue = ps_q == PS_EIDX && !e_done && !i_here && !e_islice_pend_q &&
      seq_rdp_ok[i_slice];

  function automatic [BV_XLEN-1:0] index_value;
    input [BV_XLEN-1:0] bits;
    input [1:0] width;
    begin
      case (width)
        2'd0: index_value = {56'd0, bits[7:0]};
        2'd1: index_value = {48'd0, bits[15:0]};
        2'd2: index_value = {32'd0, bits[31:0]};
        default: index_value = bits;
      endcase
    end
  endfunction

  assign prb_rd_valid = scan_issue || e_mask_issue || e_idx_issue;
  assign prb_rd_slice    = ps_q == PS_EIDX ? i_slice : e_walk ? {5'd0, e_idx_q[8]} :
      {5'd0, scan_req_q[3]};
  assign prb_rd_tag = p_tag_q;
  assign prb_rd_mask_idx = e_walk ? {e_idx_q[8:5], 5'd0} : {scan_req_q[3:0], 5'd0};

  // current page
  wire [ BV_VPN_W-1:0] page_vpn = p_elem_q ? e_faddr[63:12] : p_page_q ? p_last : p_start[63:12];
  wire                 page_final = p_page_q || !p_two;
  wire                 page_active = act_q[p_page_q];
  wire [          9:0] page_first = first_q[p_page_q];

  // An unmasked, aligned op starts its first lookup in the plan cycle
  wire                 plan_look = ps_q == PS_PLAN && p_vm_q && !p_misaligned && !p_elem_q;
  wire                 look_start = (ps_q == PS_PAGE && page_active) || plan_look || e_look;
  wire                 xlt_take = ps_q == PS_XWAIT && xlt_rsp_valid;
  wire                 result_valid;
  wire                 result_hit;
  wire [LSU_PPN_W-1:0] result_ppn;

  bv_lsu_utlb u_utlb (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(look_start),
      .lookup_vpn  (page_vpn),
      .lookup_store(p_store_q),
      .result_valid(result_valid),
      .result_hit  (result_hit),
      .result_ppn  (result_ppn),
      .fill_valid  (xlt_take && xlt_rsp_fault == BV_XLT_OK),
      .fill_vpn    (page_vpn),
      .fill_store  (p_store_q),
      .fill_ppn    (xlt_rsp_ppn),
      .flush       (prb_flush)
  );

  // A request waits while an answer is owed, which after a reset of the unit alone
  // may belong to a request of before the reset. Only the wait state takes an answer.
  assign xlt_req_valid = ps_q == PS_XREQ && !xlt_owed_q;
  assign xlt_req_vpn   = page_vpn;
  assign xlt_req_store = p_store_q;

  // A micro-TLB hit goes into the page queue in its result cycle when there is room
  wire push_stop = push_state_q == LSU_SLOT_STOP;
  wire push_fire = ps_q == PS_PUSH && pageq_room;
  wire hit_push = ps_q == PS_LOOK && result_valid && result_hit && pageq_room;
  assign pageq_push = push_fire || hit_push || e_push;
  assign pageq_push_data = e_push ? {e_field_q, e_idx_q[LSU_ELEM_W-1:0], e_faddr[11:0],
      LSU_SLOT_OK, e_ppn, 1'b0} : hit_push ? {24'd0, LSU_SLOT_OK, result_ppn, page_final} :
      {3'd0, fault_k_q[8:0], 12'd0, push_state_q, push_ppn_q, push_last_q || push_stop};

  assign lsu_prb_ready = ps_q == PS_IDLE && prb_alive;
  assign prb_idle = ps_q == PS_IDLE && !xlt_owed_q;

  wire [BV_CAUSE_W-1:0] cause_page = p_store_q ? BV_CAUSE_STORE_PAGE : BV_CAUSE_LOAD_PAGE;
  wire [BV_CAUSE_W-1:0] cause_access = p_store_q ? BV_CAUSE_STORE_ACCESS : BV_CAUSE_LOAD_ACCESS;
  wire [BV_CAUSE_W-1:0] cause_misaligned = p_store_q ? BV_CAUSE_STORE_MISALIGNED : BV_CAUSE_LOAD_MISALIGNED;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_cause_q    <= 5'd0;
      fault_k_q        <= 10'd0;
      lsu_ans_cause    <= 5'd0;
      lsu_ans_tval     <= 64'd0;
      lsu_ans_vstart   <= 9'd0;
      p_e1_q           <= 10'd0;
      p_strad_q        <= 1'b0;
      push_ppn_q       <= 44'd0;
      ps_q             <= PS_IDLE;
      p_page_q         <= 1'b0;
      act_q            <= 2'd0;
      scan_req_q       <= 5'd0;
      scan_rsp_q       <= 5'd0;
      push_state_q     <= LSU_SLOT_PEND;
      push_last_q      <= 1'b0;
      lsu_ans_valid    <= 1'b0;
      lsu_ans_fault    <= 1'b0;
      lsu_ans_trim     <= 1'b0;
      e_idx_q          <= 10'd0;
      e_addr_q         <= 64'd0;
      e_faddr_q        <= 64'd0;
      e_mul_q          <= 4'd0;
      e_page_valid_q   <= 2'd0;
      e_field_q        <= 3'd0;
      e_filling_q      <= 1'b0;
      e_fill_q         <= 1'b0;
      e_mask_valid_q   <= 1'b0;
      e_mask_pend_q    <= 1'b0;
      e_mask_chunk_q   <= 5'd0;
      fault_tval_q     <= 64'd0;
      fault_off_q      <= 20'd0;
      p_fresh_q        <= 1'b0;
      e_islice_valid_q <= 1'b0;
      e_islice_pend_q  <= 1'b0;
      e_islice_num_q   <= 4'd0;
    end else begin
      lsu_ans_valid <= 1'b0;
      p_fresh_q     <= prb_fire;
      case (ps_q)
        PS_IDLE: begin
          if (prb_fire) begin
            ps_q     <= uop_sblk ? PS_SEG : PS_PLAN;
            p_page_q <= 1'b0;
          end
        end

        PS_SEG: begin
          ps_q <= PS_SDIV;
        end

        PS_SDIV: begin
          p_squot_q <= s_quot;
          ps_q      <= PS_PLAN;
        end

        PS_PLAN: begin
          p_e1_q <= p_vstart_q + (p_sblk_q ? {1'b0, p_squot_q} : p_page0_elems);
          p_strad_q <= p_sblk_q && s_quot_bytes != p_room0;
          e_idx_q <= p_vstart_q;
          e_addr_q <= p_base_q;
          e_faddr_q <= p_base_q;
          e_mul_q <= 4'd0;
          e_page_valid_q <= 2'd0;
          e_field_q <= 3'd0;
          e_filling_q <= 1'b0;
          e_mask_valid_q <= 1'b0;
          e_mask_pend_q <= 1'b0;
          e_islice_valid_q <= 1'b0;
          e_islice_pend_q <= 1'b0;
          if (p_index_q) begin
            ps_q <= PS_EIDX;
          end else if (p_elem_q) begin
            ps_q <= p_vstart_q == 10'd0 ? PS_EWALK : PS_EMUL;
          end else if (p_vm_q) begin
            act_q      <= {p_two, 1'b1};
            first_q[0] <= p_vstart_q;
            first_q[1] <= p_vstart_q + (p_sblk_q ? {1'b0, p_squot_q} : p_page0_elems);
            ps_q       <= p_misaligned ? PS_CHECK : PS_LOOK;
          end else begin
            act_q      <= 2'd0;
            scan_req_q <= {1'b0, p_vstart_q[8:5]};
            scan_rsp_q <= {1'b0, p_vstart_q[8:5]};
            ps_q       <= PS_SCAN;
          end
        end

        PS_SCAN: begin
          if (scan_issue && prb_rd_grant) begin
            scan_req_q <= scan_req_q + 5'd1;
          end
          if (prb_rd_data_valid) begin
            scan_rsp_q <= scan_rsp_q + 5'd1;
            if (scan_any0 && !act_q[0]) begin
              act_q[0]   <= 1'b1;
              first_q[0] <= {scan_rsp_q[4:0], scan_first0};
            end
            if (scan_any1 && !act_q[1]) begin
              act_q[1]   <= 1'b1;
              first_q[1] <= {scan_rsp_q[4:0], scan_first1};
            end
            if (scan_rsp_q == scan_last) begin
              ps_q <= PS_CHECK;
            end
          end
        end

        PS_CHECK: begin
          if (p_misaligned && act_q != 2'd0) begin
            push_state_q  <= LSU_SLOT_STOP;
            push_last_q   <= 1'b1;
            fault_cause_q <= cause_misaligned;
            fault_k_q     <= act_q[0] ? first_q[0] : first_q[1];
            ps_q          <= PS_FOFF;
          end else begin
            ps_q <= PS_PAGE;
          end
        end

        PS_PAGE: begin
          if (page_active) begin
            ps_q <= PS_LOOK;
          end else begin
            push_state_q <= LSU_SLOT_SKIP;
            push_last_q  <= page_final;
            ps_q         <= PS_PUSH;
          end
        end

        PS_LOOK: begin
          if (result_valid) begin
            if (hit_push) begin
              if (page_final) begin
                lsu_ans_valid  <= 1'b1;
                lsu_ans_fault  <= 1'b0;
                lsu_ans_trim   <= 1'b0;
                lsu_ans_cause  <= 5'd0;
                lsu_ans_vstart <= 9'd0;
                lsu_ans_tval   <= 64'd0;
                ps_q           <= PS_IDLE;
              end else begin
                p_page_q <= 1'b1;
                ps_q     <= PS_PAGE;
              end
            end else if (result_hit) begin
              push_state_q <= LSU_SLOT_OK;
              push_ppn_q   <= result_ppn;
              push_last_q  <= page_final;
              ps_q         <= PS_PUSH;
            end else begin
              ps_q <= PS_XREQ;
            end
          end
        end

        PS_XREQ: begin
          e_fill_q <= e_fill_sel;
          if (xlt_req_valid && xlt_req_ready) begin
            ps_q <= PS_XWAIT;
          end
        end

        // The page registers load in every wait cycle (see below), so the slot
        // being filled is invalid until the answer is good
        PS_XWAIT: begin
          if (p_elem_q) begin
            e_page_valid_q[e_fill_q] <= xlt_rsp_valid && xlt_rsp_fault == BV_XLT_OK;
          end
          if (xlt_rsp_valid && p_elem_q) begin
            if (xlt_rsp_fault == BV_XLT_OK) begin
              ps_q <= PS_EWALK;
            end else begin
              push_state_q  <= LSU_SLOT_STOP;
              push_last_q   <= 1'b1;
              fault_cause_q <= xlt_rsp_fault == BV_XLT_PAGE_FAULT ? cause_page : cause_access;
              fault_k_q     <= e_idx_q;
              ps_q          <= PS_PUSH;
            end
          end else if (xlt_rsp_valid) begin
            push_last_q <= page_final;
            ps_q        <= PS_PUSH;
            if (xlt_rsp_fault == BV_XLT_OK) begin
              push_state_q <= LSU_SLOT_OK;
            end else begin
              push_state_q  <= LSU_SLOT_STOP;
              fault_cause_q <= xlt_rsp_fault == BV_XLT_PAGE_FAULT ? cause_page : cause_access;
              fault_k_q     <= page_first;
              ps_q          <= PS_FOFF;
            end
          end
        end

        // start address, base + vstart x stride by shift and add
        PS_EMUL: begin
          if (p_vstart_q[e_mul_q]) begin
            e_addr_q  <= e_mul_add;
            e_faddr_q <= e_mul_add;
          end
          e_mul_q <= e_mul_q + 4'd1;
          if (e_mul_q == 4'd8) begin
            ps_q <= PS_EWALK;
          end
        end

        PS_EWALK: begin
          if (e_mask_issue && prb_rd_grant) begin
            e_mask_pend_q <= 1'b1;
          end
          if (prb_rd_data_valid) begin
            e_mask_q       <= prb_rd_mask;
            e_mask_chunk_q <= e_idx_q[9:5];
            e_mask_valid_q <= 1'b1;
            e_mask_pend_q  <= 1'b0;
          end
          if (e_walk && e_done) begin
            push_state_q <= LSU_SLOT_SKIP;
            push_last_q  <= 1'b1;
            ps_q         <= PS_PUSH;
          end else if (e_fault) begin
            push_state_q  <= LSU_SLOT_STOP;
            push_last_q   <= 1'b1;
            fault_cause_q <= cause_misaligned;
            fault_k_q     <= e_idx_q;
            fault_tval_q  <= e_faddr;
            ps_q          <= PS_PUSH;
          end else if (e_checked) begin
            // check pass of a segment, then its push pass from field 0
            e_field_q   <= e_field_last ? 3'd0 : e_field_q + 3'd1;
            e_faddr_q   <= e_field_last ? e_addr_q : e_fnext;
            e_filling_q <= e_field_last;
          end else if (e_push && !e_field_last) begin
            e_field_q <= e_field_q + 3'd1;
            e_faddr_q <= e_fnext;
          end else if (e_next && p_index_q) begin
            e_field_q <= 3'd0;
            e_filling_q <= 1'b0;
            e_idx_q <= e_idx_q + 10'd1;
            e_addr_q <= p_base_q + n_value;
            e_faddr_q <= p_base_q + n_value;
            if (!n_here) begin
              ps_q <= PS_EIDX;
            end
          end else if (e_next) begin
            e_field_q   <= 3'd0;
            e_filling_q <= 1'b0;
            e_idx_q     <= e_idx_q + 10'd1;
            e_addr_q    <= e_stride_next;
            e_faddr_q   <= e_stride_next;
          end else if (e_look) begin
            ps_q <= PS_ELOOK;
          end
        end

        // index slice of the current element
        PS_EIDX: begin
          if (e_idx_issue && prb_rd_grant) begin
            e_islice_pend_q <= 1'b1;
          end
          if (prb_rd_data_valid) begin
            e_islice_q       <= prb_rd_data;
            e_islice_num_q   <= i_byte[8:5];
            e_islice_valid_q <= 1'b1;
            e_islice_pend_q  <= 1'b0;
          end
          if (e_done) begin
            ps_q <= PS_EWALK;
          end else if (i_here) begin
            e_addr_q  <= p_base_q + i_value;
            e_faddr_q <= p_base_q + i_value;
            ps_q      <= PS_EWALK;
          end
        end

        PS_ELOOK: begin
          if (result_valid) begin
            if (result_hit) begin
              e_page_valid_q[e_fill_sel] <= 1'b1;
              e_vpn_q[e_fill_sel]        <= e_faddr[63:12];
              e_ppn_q[e_fill_sel]        <= result_ppn;
              ps_q                       <= PS_EWALK;
            end else begin
              ps_q <= PS_XREQ;
            end
          end
        end

        PS_FOFF: begin
          fault_off_q <= p_sblk_q ? s_fault_off : {7'd0, elem_bytes(fault_k_q, p_eew_q)};
          ps_q        <= PS_FADDR;
        end

        PS_FADDR: begin
          fault_tval_q <= s_tval;
          ps_q         <= PS_PUSH;
        end

        PS_PUSH: begin
          if (push_fire) begin
            if (push_stop || push_last_q) begin
              lsu_ans_valid <= 1'b1;
              lsu_ans_fault <= push_stop && !(p_ff_q && fault_k_q != 10'd0);
              lsu_ans_trim <= push_stop && p_ff_q && fault_k_q != 10'd0;
              lsu_ans_cause <= push_stop ? fault_cause_q : 5'd0;
              lsu_ans_vstart <= push_stop ? fault_k_q[8:0] : 9'd0;
              lsu_ans_tval <= push_stop ? fault_tval_q : 64'd0;
              ps_q <= PS_IDLE;
            end else begin
              p_page_q <= 1'b1;
              ps_q     <= PS_PAGE;
            end
          end
        end

        default: ps_q <= PS_IDLE;
      endcase

      // Translation answer. The wide registers load in every wait cycle under an
      // enable from the state alone, because the answer arrives late at the port
      // and would otherwise drive their enables through one gate.
      if (ps_q == PS_XWAIT) begin
        if (p_elem_q) begin
          e_vpn_q[e_fill_q] <= e_faddr[63:12];
          e_ppn_q[e_fill_q] <= xlt_rsp_ppn;
          fault_tval_q      <= e_faddr;
        end else begin
          push_ppn_q <= xlt_rsp_ppn;
        end
      end
    end
  end

  // Translation owed. The TLB answers every request that it takes, also across a reset
  // of the unit alone, so the flag is reset only with both sides, as the TLB is.
  always @(posedge clk or negedge xlt_rst_n) begin
    if (!xlt_rst_n) begin
      xlt_owed_q <= 1'b0;
    end else if (xlt_req_valid && xlt_req_ready) begin
      xlt_owed_q <= 1'b1;
    end else if (xlt_rsp_valid) begin
      xlt_owed_q <= 1'b0;
    end
  end

  // Op fields, loaded in every ready cycle so that the request valid stays off
  // their enables
  // The store flag leaves on xlt_req_store, so it is reset and loaded only with an op
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_store_q <= 1'b0;
    end else if (prb_fire) begin
      p_store_q <= uop_unit == BV_UNIT_ST;
    end
  end

  always @(posedge clk) begin
    if (lsu_prb_ready) begin
      p_tag_q <= disp_prb_tag;
      p_eew_q <= uop_mop[0] ? uop_sew : uop_eew;
      p_ieew_q <= uop_eew;
      p_vs2_q <= disp_prb_uop[BV_UOP_VS2_LSB+:5];
      p_index_q <= uop_mop[0];
      p_vm_q <= disp_prb_uop[BV_UOP_VM_BIT];
      p_ff_q <= uop_unit == BV_UNIT_LD && uop_mop == BV_MOP_UNIT && uop_umop == BV_UMOP_FF;
      p_elem_q <= uop_mop != BV_MOP_UNIT || (uop_seg && !uop_sblk);
      p_sblk_q <= uop_sblk;
      p_fields_q <= {1'b0, uop_nf} + 4'd1;
      p_seg_q <= uop_seg;
      p_nf_q <= uop_seg ? uop_nf : 3'd0;
      p_stride_q <= uop_mop == BV_MOP_UNIT ? {60'd0, {1'b0, uop_nf} + 4'd1} << uop_eew :
          disp_prb_uop[BV_UOP_SCALAR2_LSB+:64];
      p_base_q <= disp_prb_uop[BV_UOP_SCALAR_LSB+:64];
      p_vstart_q <= {1'b0, disp_prb_uop[BV_UOP_VSTART_LSB+:BV_VSTART_W]};
      p_vl_q <= disp_prb_uop[BV_UOP_VL_LSB+:BV_VL_W];
    end
    cap_start_q     <= uop_start;
    cap_last_step_q <= uop_last[13:12];
    if (ps_q == PS_SEG) begin
      p_start_q <= p_base_q + {48'd0, s_lo};
      p_last_q  <= s_last[63:12];
    end else if (p_fresh_q) begin
      p_start_q <= p_start;
      p_last_q  <= p_last;
    end
  end

endmodule
