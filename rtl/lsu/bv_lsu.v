// Load/store unit
//
// The probe translates every page of a memory op before its answer and feeds
// the translations through the page queue; the memory queue launches ops in
// program order into the load and store pipes, and the page distributor hands
// each op its page slots in the same order. The pipes order their AXI requests
// against each other by physical byte ranges, the AXI trackers keep the bus
// protocol across a unit reset, and bus errors are latched for the system.
module bv_lsu #(
    parameter integer UOP_W = 330,
    parameter integer TAG_W = 5
) (
    clk,
    rst_n,
    axi_rst_n,
    xlt_rst_n,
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
    seq_ld_valid,
    seq_st_valid,
    lsu_ld_ready,
    lsu_st_ready,
    seq_mem_uop,
    seq_mem_tag,
    lsu_rdp_tag,
    seq_rdp_ok,
    lsu_wrp_tag,
    seq_wrp_ok,
    lsu_rd_valid,
    lsu_rd_mask_en,
    lsu_rd_slice,
    lsu_rd_tag,
    lsu_rd_mask_idx,
    vrf_rd_grant,
    vrf_rd_valid,
    vrf_rd_data,
    vrf_rd_mask,
    lsu_wr_valid,
    lsu_wr_slice,
    lsu_wr_tag,
    lsu_wr_data,
    lsu_wr_be,
    vrf_wr_grant,
    lsu_rdb_valid,
    lsu_rdb_tag,
    lsu_rdb_slices,
    lsu_wrb_valid,
    lsu_wrb_tag,
    lsu_wrb_slices,
    lsu_cmp_valid,
    lsu_cmp_tag,
    xlt_req_valid,
    xlt_req_ready,
    xlt_req_vpn,
    xlt_req_store,
    xlt_rsp_valid,
    xlt_rsp_ppn,
    xlt_rsp_fault,
    axi_arvalid,
    axi_arready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arcache,
    axi_arprot,
    axi_rvalid,
    axi_rready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_awvalid,
    axi_awready,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awcache,
    axi_awprot,
    axi_wvalid,
    axi_wready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_bvalid,
    axi_bready,
    axi_bid,
    axi_bresp,
    fence_valid,
    fence_flush_tlb,
    fence_ready,
    disp_idle,
    seq_idle,
    buserr_valid,
    buserr_ready,
    buserr_write,
    buserr_resp,
    buserr_addr,
    buserr_overflow,
    lsu_idle
);

  `include "bv_defs.vh"
  `include "bv_lsu_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire axi_rst_n;
  input wire xlt_rst_n;

  // probe
  input wire disp_prb_valid;
  output wire lsu_prb_ready;
  input wire [UOP_W-1:0] disp_prb_uop;
  input wire [TAG_W-1:0] disp_prb_tag;
  output wire lsu_ans_valid;
  output wire lsu_ans_fault;
  output wire [BV_CAUSE_W-1:0] lsu_ans_cause;
  output wire [BV_XLEN-1:0] lsu_ans_tval;
  output wire [BV_VSTART_W-1:0] lsu_ans_vstart;
  output wire lsu_ans_trim;

  // launch
  input wire seq_ld_valid;
  input wire seq_st_valid;
  output wire lsu_ld_ready;
  output wire lsu_st_ready;
  input wire [UOP_W-1:0] seq_mem_uop;
  input wire [TAG_W-1:0] seq_mem_tag;
  output wire [LSU_RD_REQS*TAG_W-1:0] lsu_rdp_tag;
  input wire [LSU_RD_REQS*BV_NUM_SLICES-1:0] seq_rdp_ok;
  output wire [TAG_W-1:0] lsu_wrp_tag;
  input wire [BV_NUM_SLICES-1:0] seq_wrp_ok;

  // register file
  output wire [LSU_RD_REQS-1:0] lsu_rd_valid;
  output wire [LSU_RD_REQS-1:0] lsu_rd_mask_en;
  output wire [LSU_RD_REQS*BV_SLICE_IDX_W-1:0] lsu_rd_slice;
  output wire [LSU_RD_REQS*TAG_W-1:0] lsu_rd_tag;
  output wire [LSU_RD_REQS*BV_ELEM_IDX_W-1:0] lsu_rd_mask_idx;
  input wire [LSU_RD_REQS-1:0] vrf_rd_grant;
  input wire [LSU_RD_REQS-1:0] vrf_rd_valid;

  // The load drain reads mask bits only
  // verilator lint_off UNUSEDSIGNAL
  input wire [LSU_RD_REQS*BV_SLICE_W-1:0] vrf_rd_data;
  // verilator lint_on UNUSEDSIGNAL
  input wire [LSU_RD_REQS*BV_MASK_BITS_W-1:0] vrf_rd_mask;
  output wire lsu_wr_valid;
  output wire [BV_SLICE_IDX_W-1:0] lsu_wr_slice;
  output wire [TAG_W-1:0] lsu_wr_tag;
  output wire [BV_SLICE_W-1:0] lsu_wr_data;
  output wire [BV_SLICE_BYTES-1:0] lsu_wr_be;
  input wire vrf_wr_grant;
  output wire [LSU_RDB_PORTS-1:0] lsu_rdb_valid;
  output wire [LSU_RDB_PORTS*TAG_W-1:0] lsu_rdb_tag;
  output wire [LSU_RDB_PORTS*BV_NUM_SLICES-1:0] lsu_rdb_slices;
  output wire lsu_wrb_valid;
  output wire [TAG_W-1:0] lsu_wrb_tag;
  output wire [BV_NUM_SLICES-1:0] lsu_wrb_slices;
  output wire [LSU_CMP_PORTS-1:0] lsu_cmp_valid;
  output wire [LSU_CMP_PORTS*TAG_W-1:0] lsu_cmp_tag;

  // translation
  output wire xlt_req_valid;
  input wire xlt_req_ready;
  output wire [BV_VPN_W-1:0] xlt_req_vpn;
  output wire xlt_req_store;
  input wire xlt_rsp_valid;
  input wire [LSU_PPN_W-1:0] xlt_rsp_ppn;
  input wire [BV_XLT_FAULT_W-1:0] xlt_rsp_fault;

  // AXI4
  output wire axi_arvalid;
  input wire axi_arready;
  output wire [BV_AXI_RID_W-1:0] axi_arid;
  output wire [BV_AXI_ADDR_W-1:0] axi_araddr;
  output wire [BV_AXI_LEN_W-1:0] axi_arlen;
  output wire [BV_AXI_SIZE_W-1:0] axi_arsize;
  output wire [BV_AXI_BURST_W-1:0] axi_arburst;
  output wire [BV_AXI_CACHE_W-1:0] axi_arcache;
  output wire [BV_AXI_PROT_W-1:0] axi_arprot;
  input wire axi_rvalid;
  output wire axi_rready;
  input wire [BV_AXI_RID_W-1:0] axi_rid;
  input wire [BV_AXI_DATA_W-1:0] axi_rdata;
  input wire [BV_AXI_RESP_W-1:0] axi_rresp;
  input wire axi_rlast;
  output wire axi_awvalid;
  input wire axi_awready;
  output wire [BV_AXI_WID_W-1:0] axi_awid;
  output wire [BV_AXI_ADDR_W-1:0] axi_awaddr;
  output wire [BV_AXI_LEN_W-1:0] axi_awlen;
  output wire [BV_AXI_SIZE_W-1:0] axi_awsize;
  output wire [BV_AXI_BURST_W-1:0] axi_awburst;
  output wire [BV_AXI_CACHE_W-1:0] axi_awcache;
  output wire [BV_AXI_PROT_W-1:0] axi_awprot;
  output wire axi_wvalid;
  input wire axi_wready;
  output wire [BV_AXI_DATA_W-1:0] axi_wdata;
  output wire [BV_AXI_STRB_W-1:0] axi_wstrb;
  output wire axi_wlast;
  input wire axi_bvalid;
  output wire axi_bready;
  input wire [BV_AXI_WID_W-1:0] axi_bid;
  input wire [BV_AXI_RESP_W-1:0] axi_bresp;

  // fence, idle and bus errors
  input wire fence_valid;
  input wire fence_flush_tlb;
  output wire fence_ready;
  input wire disp_idle;
  input wire seq_idle;
  output wire buserr_valid;
  input wire buserr_ready;
  output wire buserr_write;
  output wire [BV_AXI_RESP_W-1:0] buserr_resp;
  output wire [LSU_PA_W-1:0] buserr_addr;
  output wire buserr_overflow;
  output wire lsu_idle;

  // Unit alive one cycle after reset
  reg lsu_alive_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsu_alive_q <= 1'b0;
    end else begin
      lsu_alive_q <= 1'b1;
    end
  end

  // Fence
  reg                        fence_ready_q;
  wire                       fence_drop = fence_ready_q;
  wire                       fence_flush = fence_ready_q && fence_flush_tlb;

  // Probe and page queue
  wire                       pageq_push;
  wire [       LSU_PQ_W-1:0] pageq_push_data;
  wire                       pageq_valid;
  wire [       LSU_PQ_W-1:0] pageq_head;
  wire [LSU_PAGEQ_CNT_W-1:0] pageq_count;
  wire                       pageq_pop;
  wire                       probe_idle;

  bv_lsu_probe #(
      .UOP_W(UOP_W),
      .TAG_W(TAG_W)
  ) u_probe (
      .clk              (clk),
      .rst_n            (rst_n),
      .xlt_rst_n        (xlt_rst_n),
      .prb_alive        (lsu_alive_q),
      .disp_prb_valid   (disp_prb_valid),
      .lsu_prb_ready    (lsu_prb_ready),
      .disp_prb_uop     (disp_prb_uop),
      .disp_prb_tag     (disp_prb_tag),
      .lsu_ans_valid    (lsu_ans_valid),
      .lsu_ans_fault    (lsu_ans_fault),
      .lsu_ans_cause    (lsu_ans_cause),
      .lsu_ans_tval     (lsu_ans_tval),
      .lsu_ans_vstart   (lsu_ans_vstart),
      .lsu_ans_trim     (lsu_ans_trim),
      .xlt_req_valid    (xlt_req_valid),
      .xlt_req_ready    (xlt_req_ready),
      .xlt_req_vpn      (xlt_req_vpn),
      .xlt_req_store    (xlt_req_store),
      .xlt_rsp_valid    (xlt_rsp_valid),
      .xlt_rsp_ppn      (xlt_rsp_ppn),
      .xlt_rsp_fault    (xlt_rsp_fault),
      .seq_rdp_ok       (seq_rdp_ok[0+:BV_NUM_SLICES]),
      .prb_rd_valid     (lsu_rd_valid[2]),
      .prb_rd_slice     (lsu_rd_slice[2*BV_SLICE_IDX_W+:BV_SLICE_IDX_W]),
      .prb_rd_tag       (lsu_rd_tag[2*TAG_W+:TAG_W]),
      .prb_rd_mask_idx  (lsu_rd_mask_idx[2*BV_ELEM_IDX_W+:BV_ELEM_IDX_W]),
      .prb_rd_grant     (vrf_rd_grant[2]),
      .prb_rd_data_valid(vrf_rd_valid[2]),
      .prb_rd_mask      (vrf_rd_mask[2*BV_MASK_BITS_W+:BV_MASK_BITS_W]),
      .prb_rd_data      (vrf_rd_data[2*BV_SLICE_W+:BV_SLICE_W]),
      .pageq_push       (pageq_push),
      .pageq_push_data  (pageq_push_data),
      .pageq_room       (pageq_count != LSU_PAGEQ_DEPTH[LSU_PAGEQ_CNT_W-1:0]),
      .prb_flush        (fence_flush),
      .prb_idle         (probe_idle)
  );

  bv_lsu_fifo #(
      .DEPTH(LSU_PAGEQ_DEPTH),
      .WIDTH(LSU_PQ_W)
  ) u_pageq (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push      (pageq_push),
      .push_data (pageq_push_data),
      .pop       (pageq_pop),
      .head_valid(pageq_valid),
      .head_data (pageq_head),
      .count     (pageq_count)
  );

  // Launch order
  wire                        ld_launch_ready;
  wire [        LSU_OP_W-1:0] ld_launch_entry;
  wire                        st_launch_ready;
  wire [        LSU_OP_W-1:0] st_launch_entry;
  wire                        launch_valid;
  wire [        LSU_LQ_W-1:0] launch_head;
  wire                        ld_elem_launch;
  wire                        st_elem_launch;
  wire [LSU_LAUNCH_CNT_W-1:0] launch_count;
  wire                        ld_launch = seq_ld_valid && lsu_ld_ready;
  wire                        st_launch = seq_st_valid && lsu_st_ready;

  assign lsu_ld_ready = lsu_alive_q && ld_launch_ready && launch_count != LSU_LAUNCH_DEPTH[LSU_LAUNCH_CNT_W-1:0];
  assign lsu_st_ready = lsu_alive_q && st_launch_ready && launch_count != LSU_LAUNCH_DEPTH[LSU_LAUNCH_CNT_W-1:0];

  bv_lsu_fifo #(
      .DEPTH(LSU_LAUNCH_DEPTH),
      .WIDTH(LSU_LQ_W)
  ) u_launch (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push(ld_launch || st_launch),
      .push_data (st_launch ? {st_elem_launch, 1'b1, st_launch_entry} :
          {ld_elem_launch, 1'b0, ld_launch_entry}),
      .pop(pageq_pop && pageq_head[LSU_PQ_LAST_BIT]),
      .head_valid(launch_valid),
      .head_data(launch_head),
      .count(launch_count)
  );

  // Page distributor. Element forms take their entries straight from the queue head.
  reg dist_page_q;
  wire ld_elem_take;
  wire st_elem_take;
  wire head_elem = launch_head[LSU_LQ_ELEM_BIT];
  wire head_store = launch_head[LSU_LQ_STORE_BIT];
  wire [LSU_OP_W-1:0] head_entry = launch_head[LSU_LQ_ENTRY_LSB+:LSU_OP_W];
  wire dist_fire = pageq_valid && launch_valid && !head_elem;
  wire ld_elem_valid = pageq_valid && launch_valid && head_elem && !head_store;
  wire st_elem_valid = pageq_valid && launch_valid && head_elem && head_store;
  wire [LSU_SLOT_W-1:0] pageq_state = pageq_head[LSU_PQ_STATE_LSB+:LSU_SLOT_W];
  wire [LSU_PPN_W-1:0] pageq_ppn = pageq_head[LSU_PQ_PPN_LSB+:LSU_PPN_W];

  assign pageq_pop = dist_fire || ld_elem_take || st_elem_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_page_q <= 1'b0;
    end else if (dist_fire) begin
      dist_page_q <= !pageq_head[LSU_PQ_LAST_BIT];
    end
  end

  // Pipes
  wire [                LSU_OPS-1:0] ld_live;
  wire [                LSU_OPS-1:0] ld_recv;
  wire [              2*LSU_OPS-1:0] ld_piece_valid;
  wire [     2*LSU_OPS*LSU_PA_W-1:0] ld_piece_lo;
  wire [     2*LSU_OPS*LSU_PA_W-1:0] ld_piece_hi;
  wire [                LSU_OPS-1:0] st_live;
  wire [                LSU_OPS-1:0] st_retire;
  wire [              2*LSU_OPS-1:0] st_piece_valid;
  wire [     2*LSU_OPS*LSU_PA_W-1:0] st_piece_lo;
  wire [     2*LSU_OPS*LSU_PA_W-1:0] st_piece_hi;
  wire [         LSU_MAX_WRITES-1:0] st_wr_valid;
  wire [LSU_MAX_WRITES*LSU_PA_W-1:0] st_wr_lo;
  wire [LSU_MAX_WRITES*LSU_PA_W-1:0] st_wr_hi;
  wire                               st_dist_valid;
  wire [               LSU_PA_W-1:0] st_dist_lo;
  wire [               LSU_PA_W-1:0] st_dist_hi;

  wire                               ar_valid;
  wire                               ar_ready;
  wire [           LSU_LRB_ID_W-1:0] ar_id;
  wire [               LSU_PA_W-1:0] ar_addr;
  wire [           BV_AXI_LEN_W-1:0] ar_len;
  wire                               r_valid;
  wire [           LSU_LRB_ID_W-1:0] r_id;
  wire [             BV_SLICE_W-1:0] r_data;
  wire [          BV_AXI_RESP_W-1:0] r_resp;
  wire                               aw_valid;
  wire                               aw_ready;
  wire [               LSU_PA_W-1:0] aw_addr;
  wire [           BV_AXI_LEN_W-1:0] aw_len;
  wire                               w_valid;
  wire                               w_ready;
  wire [             BV_SLICE_W-1:0] w_data;
  wire [         BV_SLICE_BYTES-1:0] w_strb;
  wire                               b_valid;
  wire [          BV_AXI_RESP_W-1:0] b_resp;
  wire                               axi_idle;
  wire                               axi_alive;

  wire                               ld_err_valid;
  wire [          BV_AXI_RESP_W-1:0] ld_err_resp;
  wire [               LSU_PA_W-1:0] ld_err_addr;
  wire                               st_err_valid;
  wire [          BV_AXI_RESP_W-1:0] st_err_resp;
  wire [               LSU_PA_W-1:0] st_err_addr;
  wire                               ld_idle;
  wire                               st_idle;
  wire [                  TAG_W-1:0] st_rdp_tag;
  wire                               ld_reads_open;

  // Bus-side reset seen from the unit. Both resets assert and release on clock edges, so
  // the trackers' alive flag is an ordinary signal here. The trackers take no request
  // while it is low, so none is taken before the cycle in which the pipes end what the
  // reset lost.
  reg                                bus_up_q;
  wire                               bus_lost = bus_up_q && !axi_alive;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_up_q <= 1'b0;
    end else begin
      bus_up_q <= axi_alive;
    end
  end

  bv_lsu_ld #(
      .UOP_W(UOP_W),
      .TAG_W(TAG_W)
  ) u_ld (
      .clk             (clk),
      .rst_n           (rst_n),
      .ld_launch_valid (ld_launch),
      .ld_launch_uop   (seq_mem_uop),
      .ld_launch_tag   (seq_mem_tag),
      .ld_launch_ready (ld_launch_ready),
      .ld_launch_entry (ld_launch_entry),
      .ld_launch_elem  (ld_elem_launch),
      .ld_dist_valid   (dist_fire && !head_store),
      .ld_dist_entry   (head_entry),
      .ld_dist_page    (dist_page_q),
      .ld_dist_state   (pageq_state),
      .ld_dist_ppn     (pageq_ppn),
      .ld_elem_valid   (ld_elem_valid),
      .ld_elem_entry   (head_entry),
      .ld_elem_data    (pageq_head),
      .ld_elem_take    (ld_elem_take),
      .st_live         (st_live),
      .st_retire       (st_retire),
      .st_piece_valid  (st_piece_valid),
      .st_piece_lo     (st_piece_lo),
      .st_piece_hi     (st_piece_hi),
      .st_wr_valid     (st_wr_valid),
      .st_wr_lo        (st_wr_lo),
      .st_wr_hi        (st_wr_hi),
      .st_dist_valid   (st_dist_valid),
      .st_dist_lo      (st_dist_lo),
      .st_dist_hi      (st_dist_hi),
      .ld_live         (ld_live),
      .ld_recv         (ld_recv),
      .ld_piece_valid  (ld_piece_valid),
      .ld_piece_lo     (ld_piece_lo),
      .ld_piece_hi     (ld_piece_hi),
      .ld_ar_valid     (ar_valid),
      .ld_ar_ready     (ar_ready),
      .ld_ar_id        (ar_id),
      .ld_ar_addr      (ar_addr),
      .ld_ar_len       (ar_len),
      .ld_r_valid      (r_valid),
      .ld_r_id         (r_id),
      .ld_r_data       (r_data),
      .ld_r_resp       (r_resp),
      .ld_bus_lost     (bus_lost),
      .ld_reads_open   (ld_reads_open),
      .ld_err_valid    (ld_err_valid),
      .ld_err_resp     (ld_err_resp),
      .ld_err_addr     (ld_err_addr),
      .seq_rdp_ok      (seq_rdp_ok[2*BV_NUM_SLICES+:BV_NUM_SLICES]),
      .seq_wrp_ok      (seq_wrp_ok),
      .ld_rd_valid     (lsu_rd_valid[1]),
      .ld_rd_slice     (lsu_rd_slice[BV_SLICE_IDX_W+:BV_SLICE_IDX_W]),
      .ld_rd_tag       (lsu_rd_tag[TAG_W+:TAG_W]),
      .ld_rd_mask_idx  (lsu_rd_mask_idx[BV_ELEM_IDX_W+:BV_ELEM_IDX_W]),
      .ld_rd_grant     (vrf_rd_grant[1]),
      .ld_rd_data_valid(vrf_rd_valid[1]),
      .ld_rd_mask      (vrf_rd_mask[BV_MASK_BITS_W+:BV_MASK_BITS_W]),
      .ld_wr_valid     (lsu_wr_valid),
      .ld_wr_slice     (lsu_wr_slice),
      .ld_wr_tag       (lsu_wr_tag),
      .ld_wr_data      (lsu_wr_data),
      .ld_wr_be        (lsu_wr_be),
      .ld_wr_grant     (vrf_wr_grant),
      .ld_wrb_valid    (lsu_wrb_valid),
      .ld_wrb_tag      (lsu_wrb_tag),
      .ld_wrb_slices   (lsu_wrb_slices),
      .ld_cmp_valid    (lsu_cmp_valid[0]),
      .ld_cmp_tag      (lsu_cmp_tag[0+:TAG_W]),
      .ld_fence_drop   (fence_drop),
      .ld_idle         (ld_idle)
  );

  bv_lsu_st #(
      .UOP_W(UOP_W),
      .TAG_W(TAG_W)
  ) u_st (
      .clk             (clk),
      .rst_n           (rst_n),
      .st_launch_valid (st_launch),
      .st_launch_uop   (seq_mem_uop),
      .st_launch_tag   (seq_mem_tag),
      .st_launch_ready (st_launch_ready),
      .st_launch_entry (st_launch_entry),
      .st_launch_elem  (st_elem_launch),
      .st_slot_valid   (dist_fire && head_store),
      .st_slot_entry   (head_entry),
      .st_slot_page    (dist_page_q),
      .st_slot_state   (pageq_state),
      .st_slot_ppn     (pageq_ppn),
      .st_elem_valid   (st_elem_valid),
      .st_elem_entry   (head_entry),
      .st_elem_data    (pageq_head),
      .st_elem_take    (st_elem_take),
      .ld_live         (ld_live),
      .ld_recv         (ld_recv),
      .ld_piece_valid  (ld_piece_valid),
      .ld_piece_lo     (ld_piece_lo),
      .ld_piece_hi     (ld_piece_hi),
      .st_live         (st_live),
      .st_retire       (st_retire),
      .st_piece_valid  (st_piece_valid),
      .st_piece_lo     (st_piece_lo),
      .st_piece_hi     (st_piece_hi),
      .st_wr_valid     (st_wr_valid),
      .st_wr_lo        (st_wr_lo),
      .st_wr_hi        (st_wr_hi),
      .st_dist_valid   (st_dist_valid),
      .st_dist_lo      (st_dist_lo),
      .st_dist_hi      (st_dist_hi),
      .seq_rdp_ok      (seq_rdp_ok[BV_NUM_SLICES+:BV_NUM_SLICES]),
      .st_rdp_tag      (st_rdp_tag),
      .st_rd_valid     (lsu_rd_valid[0]),
      .st_rd_slice     (lsu_rd_slice[0+:BV_SLICE_IDX_W]),
      .st_rd_tag       (lsu_rd_tag[0+:TAG_W]),
      .st_rd_mask_en   (lsu_rd_mask_en[0]),
      .st_rd_mask_idx  (lsu_rd_mask_idx[0+:BV_ELEM_IDX_W]),
      .st_rd_grant     (vrf_rd_grant[0]),
      .st_rd_data_valid(vrf_rd_valid[0]),
      .st_rd_data      (vrf_rd_data[0+:BV_SLICE_W]),
      .st_rd_mask      (vrf_rd_mask[0+:BV_MASK_BITS_W]),
      .st_rdb_valid    (lsu_rdb_valid[1]),
      .st_rdb_tag      (lsu_rdb_tag[TAG_W+:TAG_W]),
      .st_rdb_slices   (lsu_rdb_slices[BV_NUM_SLICES+:BV_NUM_SLICES]),
      .st_cmp_valid    (lsu_cmp_valid[1]),
      .st_cmp_tag      (lsu_cmp_tag[TAG_W+:TAG_W]),
      .st_aw_valid     (aw_valid),
      .st_aw_ready     (aw_ready),
      .st_aw_addr      (aw_addr),
      .st_aw_len       (aw_len),
      .st_w_valid      (w_valid),
      .st_w_ready      (w_ready),
      .st_w_data       (w_data),
      .st_w_strb       (w_strb),
      .st_b_valid      (b_valid),
      .st_b_resp       (b_resp),
      .st_bus_lost     (bus_lost),
      .st_err_valid    (st_err_valid),
      .st_err_resp     (st_err_resp),
      .st_err_addr     (st_err_addr),
      .st_idle         (st_idle)
  );

  // Permission rows: probe, store pipe, load drain. The probe and the load drain name the
  // tag of their own read, the store pipe the op whose next slice it checks.
  assign lsu_rdp_tag = {lsu_rd_tag[TAG_W+:TAG_W], st_rdp_tag, lsu_rd_tag[2*TAG_W+:TAG_W]};
  assign lsu_wrp_tag = lsu_wr_tag;

  // The load side and probe report their reads at completion only
  assign lsu_rd_mask_en[1] = 1'b1;
  assign lsu_rd_mask_en[2] = 1'b1;
  assign lsu_rdb_valid[0] = 1'b0;
  assign lsu_rdb_tag[0+:TAG_W] = {TAG_W{1'b0}};
  assign lsu_rdb_slices[0+:BV_NUM_SLICES] = {BV_NUM_SLICES{1'b0}};

  bv_lsu_axi u_axi (
      .clk         (clk),
      .axi_rst_n   (axi_rst_n),
      .lsu_alive   (lsu_alive_q),
      .ar_req_valid(ar_valid),
      .ar_req_ready(ar_ready),
      .ar_req_id   (ar_id),
      .ar_req_addr (ar_addr),
      .ar_req_len  (ar_len),
      .r_out_valid (r_valid),
      .r_out_id    (r_id),
      .r_out_data  (r_data),
      .r_out_resp  (r_resp),
      .aw_req_valid(aw_valid),
      .aw_req_ready(aw_ready),
      .aw_req_addr (aw_addr),
      .aw_req_len  (aw_len),
      .w_req_valid (w_valid),
      .w_req_ready (w_ready),
      .w_req_data  (w_data),
      .w_req_strb  (w_strb),
      .b_out_valid (b_valid),
      .b_out_resp  (b_resp),
      .axi_idle    (axi_idle),
      .axi_alive   (axi_alive),
      .axi_arvalid (axi_arvalid),
      .axi_arready (axi_arready),
      .axi_arid    (axi_arid),
      .axi_araddr  (axi_araddr),
      .axi_arlen   (axi_arlen),
      .axi_arsize  (axi_arsize),
      .axi_arburst (axi_arburst),
      .axi_arcache (axi_arcache),
      .axi_arprot  (axi_arprot),
      .axi_rvalid  (axi_rvalid),
      .axi_rready  (axi_rready),
      .axi_rid     (axi_rid),
      .axi_rdata   (axi_rdata),
      .axi_rresp   (axi_rresp),
      .axi_rlast   (axi_rlast),
      .axi_awvalid (axi_awvalid),
      .axi_awready (axi_awready),
      .axi_awid    (axi_awid),
      .axi_awaddr  (axi_awaddr),
      .axi_awlen   (axi_awlen),
      .axi_awsize  (axi_awsize),
      .axi_awburst (axi_awburst),
      .axi_awcache (axi_awcache),
      .axi_awprot  (axi_awprot),
      .axi_wvalid  (axi_wvalid),
      .axi_wready  (axi_wready),
      .axi_wdata   (axi_wdata),
      .axi_wstrb   (axi_wstrb),
      .axi_wlast   (axi_wlast),
      .axi_bvalid  (axi_bvalid),
      .axi_bready  (axi_bready),
      .axi_bid     (axi_bid),
      .axi_bresp   (axi_bresp)
  );

  // Bus error report
  // A store error is registered first, as the load pipe does with its own. The held
  // address alternates between two registers, so the core's ready only moves the
  // select and never reaches a wide enable.
  reg                      st_err_valid_q;
  reg  [BV_AXI_RESP_W-1:0] st_err_resp_q;
  reg  [     LSU_PA_W-1:0] st_err_addr_q;
  reg                      err_valid_q;
  reg                      err_write_q;
  reg  [BV_AXI_RESP_W-1:0] err_resp_q;
  reg  [     LSU_PA_W-1:0] err_addr_q                                            [0:1];
  reg                      err_sel_q;
  reg                      err_overflow_q;
  reg                      bus_err_q;
  wire                     err_new = ld_err_valid || st_err_valid_q || bus_err_q;
  wire                     err_many;
  wire                     err_take = err_valid_q && buserr_ready;

  // more than one new error in a cycle
  assign err_many = ld_err_valid ? st_err_valid_q || bus_err_q : st_err_valid_q && bus_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_err_valid_q <= 1'b0;
      bus_err_q      <= 1'b0;
      err_valid_q    <= 1'b0;
      err_write_q    <= 1'b0;
      err_resp_q     <= 2'd0;
      err_sel_q      <= 1'b0;
      err_overflow_q <= 1'b0;
    end else begin
      st_err_valid_q <= st_err_valid;
      // A bus reset with nothing outstanding is no error
      bus_err_q      <= bus_lost && (ld_reads_open || st_wr_valid != {LSU_MAX_WRITES{1'b0}});
      if (err_take) begin
        err_valid_q    <= 1'b0;
        err_overflow_q <= 1'b0;
      end
      if (err_new && (!err_valid_q || err_take)) begin
        err_valid_q    <= 1'b1;
        err_write_q    <= !ld_err_valid && st_err_valid_q;
        err_resp_q     <= ld_err_valid ? ld_err_resp : st_err_valid_q ? st_err_resp_q : 2'd0;
        err_sel_q      <= !err_sel_q;
        err_overflow_q <= err_many;
      end else if (err_valid_q && !err_take && err_new) begin
        err_overflow_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    st_err_resp_q <= st_err_resp;
    st_err_addr_q <= st_err_addr;
    if (err_new) begin
      // a bus reset reports address 0
      err_addr_q[!err_sel_q] <= ld_err_valid ? ld_err_addr : st_err_valid_q ? st_err_addr_q : {LSU_PA_W{1'b0}};
    end
  end

  assign buserr_valid    = err_valid_q;
  assign buserr_write    = err_write_q;
  assign buserr_resp     = err_resp_q;
  assign buserr_addr     = err_addr_q[err_sel_q];
  assign buserr_overflow = err_overflow_q;

  // Idle and fence
  wire lsu_idle_int = probe_idle && !pageq_valid && !launch_valid && ld_idle && st_idle && axi_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_ready_q <= 1'b0;
    end else begin
      fence_ready_q <= fence_valid && disp_idle && seq_idle && lsu_idle_int && !fence_ready_q &&
          !disp_prb_valid;
    end
  end

  assign fence_ready = fence_ready_q;
  assign lsu_idle = lsu_idle_int;

endmodule
