// bayadere-VPU top level. Instantiates the units and the reset synchronizers and wires
// the register-file requesters, the scoreboard broadcasts and the completion ports.
module bv_top (
    clk,
    rst_n,
    axi_rst_n,
    disp_req_valid,
    disp_req_ready,
    disp_req_insn,
    disp_req_rs1,
    disp_req_rs2,
    disp_req_frm,
    disp_req_vxrm,
    disp_req_vstart,
    disp_rsp_valid,
    disp_rsp_ready,
    disp_rsp_status,
    disp_rsp_cause,
    disp_rsp_tval,
    disp_rsp_vstart,
    disp_rsp_result,
    disp_rsp_vl_valid,
    disp_rsp_vl,
    disp_rsp_vtype,
    disp_trap_ack,
    cmpl_valid,
    cmpl_fflags,
    cmpl_vxsat,
    fence_valid,
    fence_flush_tlb,
    fence_ready,
    buserr_valid,
    buserr_ready,
    buserr_write,
    buserr_resp,
    buserr_addr,
    buserr_overflow,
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
    bv_idle
);

  `include "bv_defs.vh"
  `include "bv_uop.vh"

  input wire clk;
  input wire rst_n;
  input wire axi_rst_n;

  // Dispatch request
  input wire disp_req_valid;
  output wire disp_req_ready;
  input wire [BV_INSN_W-1:0] disp_req_insn;
  input wire [BV_XLEN-1:0] disp_req_rs1;
  input wire [BV_XLEN-1:0] disp_req_rs2;
  input wire [BV_RM_W-1:0] disp_req_frm;
  input wire [BV_VXRM_W-1:0] disp_req_vxrm;
  input wire [BV_VSTART_W-1:0] disp_req_vstart;

  // Dispatch response
  output wire disp_rsp_valid;
  input wire disp_rsp_ready;
  output wire [BV_RSP_STATUS_W-1:0] disp_rsp_status;
  output wire [BV_CAUSE_W-1:0] disp_rsp_cause;
  output wire [BV_XLEN-1:0] disp_rsp_tval;
  output wire [BV_VSTART_W-1:0] disp_rsp_vstart;
  output wire [BV_XLEN-1:0] disp_rsp_result;
  output wire disp_rsp_vl_valid;
  output wire [BV_VL_W-1:0] disp_rsp_vl;
  output wire [BV_XLEN-1:0] disp_rsp_vtype;
  input wire disp_trap_ack;

  // Completion and flags
  output wire cmpl_valid;
  output wire [BV_FFLAGS_W-1:0] cmpl_fflags;
  output wire cmpl_vxsat;

  // Fence
  input wire fence_valid;
  input wire fence_flush_tlb;
  output wire fence_ready;

  // Bus error report
  output wire buserr_valid;
  input wire buserr_ready;
  output wire buserr_write;
  output wire [BV_AXI_RESP_W-1:0] buserr_resp;
  output wire [BV_PADDR_W-1:0] buserr_addr;
  output wire buserr_overflow;

  // Translation port
  output wire xlt_req_valid;
  input wire xlt_req_ready;
  output wire [BV_VPN_W-1:0] xlt_req_vpn;
  output wire xlt_req_store;
  input wire xlt_rsp_valid;
  input wire [BV_PPN_W-1:0] xlt_rsp_ppn;
  input wire [BV_XLT_FAULT_W-1:0] xlt_rsp_fault;

  // AXI4 read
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

  // AXI4 write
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

  output wire bv_idle;

  // Register-file requesters and writers
  // The dot-product unit's requesters and writer come last, so a build without it
  // simply has fewer register-file ports
  localparam integer NUM_RD = 17 + 2 * BV_HAS_DOT;
  localparam integer NUM_WR = 6 + BV_HAS_DOT;
  localparam integer RD_FMA = 0;
  localparam integer RD_LSU = 3;
  localparam integer RD_IALU = 6;
  localparam integer RD_IMUL = 9;
  localparam integer RD_FDIV = 12;
  localparam integer RD_PERM = 14;
  localparam integer RD_DOT = 17;
  localparam integer WR_FMA = 0;
  localparam integer WR_LSU = 1;
  localparam integer WR_IALU = 2;
  localparam integer WR_IMUL = 3;
  localparam integer WR_FDIV = 4;
  localparam integer WR_PERM = 5;
  localparam integer WR_DOT = 6;

  // Scoreboard broadcast and completion ports
  localparam integer NUM_RDB = 8;
  localparam integer NUM_WRB = 7;
  localparam integer NUM_CMP = 8;
  localparam integer LSU_PIPES = 2;

  wire rst_core_n;
  wire rst_axi_n;
  wire rst_xlt_n;

  // Port valids and readies before the reset gates
  wire disp_req_ready_ungated;
  wire disp_rsp_valid_ungated;
  wire cmpl_valid_ungated;
  wire fence_ready_ungated;
  wire buserr_valid_ungated;
  wire axi_arvalid_ungated;
  wire axi_rready_ungated;
  wire axi_awvalid_ungated;
  wire axi_wvalid_ungated;
  wire axi_bready_ungated;

  // Dispatch to sequencer and probe
  wire disp_iss_valid;
  wire seq_iss_ready;
  wire [BV_UOP_W-1:0] disp_iss_uop;
  wire [BV_TAG_W-1:0] seq_iss_tag;
  wire disp_prb_valid;
  wire lsu_prb_ready;
  wire [BV_UOP_W-1:0] disp_prb_uop;
  wire [BV_TAG_W-1:0] disp_prb_tag;
  wire lsu_ans_valid;
  wire lsu_ans_fault;
  wire [BV_CAUSE_W-1:0] lsu_ans_cause;
  wire [BV_XLEN-1:0] lsu_ans_tval;
  wire [BV_VSTART_W-1:0] lsu_ans_vstart;
  wire lsu_ans_trim;
  wire disp_idle;

  // Launch
  wire [BV_NUM_ALU_UNITS-1:0] seq_alu_valid;
  wire [BV_NUM_ALU_UNITS-1:0] alu_ready;
  wire [BV_UOP_W-1:0] seq_alu_uop;
  wire [BV_TAG_W-1:0] seq_alu_tag;
  wire seq_ld_valid;
  wire seq_st_valid;
  wire lsu_ld_ready;
  wire lsu_st_ready;
  wire [BV_UOP_W-1:0] seq_mem_uop;
  wire [BV_TAG_W-1:0] seq_mem_tag;
  wire fma_ready;

  // Scoreboard and permission ports, one per register-file requester
  wire [NUM_RD*BV_TAG_W-1:0] unit_rdp_tag;
  wire [NUM_WR*BV_TAG_W-1:0] unit_wrp_tag;
  wire [NUM_RD*BV_NUM_SLICES-1:0] seq_rdp_ok;
  wire [NUM_WR*BV_NUM_SLICES-1:0] seq_wrp_ok;
  wire [BV_TAG_W-1:0] seq_head_tag;
  wire seq_idle;
  wire lsu_idle;

  // Register-file ports
  wire [NUM_RD-1:0] unit_rd_valid;
  wire [NUM_RD*BV_SLICE_IDX_W-1:0] unit_rd_slice;
  wire [NUM_RD*BV_TAG_W-1:0] unit_rd_tag;
  wire [NUM_RD-1:0] unit_rd_mask_en;
  wire [NUM_RD*BV_ELEM_IDX_W-1:0] unit_rd_mask_idx;
  wire [NUM_RD-1:0] vrf_rd_grant;
  wire [NUM_RD-1:0] vrf_rd_valid;
  wire [NUM_RD*BV_SLICE_W-1:0] vrf_rd_data;
  wire [NUM_RD*BV_MASK_BITS_W-1:0] vrf_rd_mask;
  wire [NUM_WR-1:0] unit_wr_valid;
  wire [NUM_WR*BV_SLICE_IDX_W-1:0] unit_wr_slice;
  wire [NUM_WR*BV_TAG_W-1:0] unit_wr_tag;
  wire [NUM_WR*BV_SLICE_W-1:0] unit_wr_data;
  wire [NUM_WR*BV_SLICE_BYTES-1:0] unit_wr_be;
  wire [NUM_WR-1:0] vrf_wr_grant;

  // Broadcasts and completions
  wire [NUM_RDB-1:0] unit_rdb_valid;
  wire [NUM_RDB*BV_TAG_W-1:0] unit_rdb_tag;
  wire [NUM_RDB*BV_NUM_SLICES-1:0] unit_rdb_slices;
  wire [NUM_WRB-1:0] unit_wrb_valid;
  wire [NUM_WRB*BV_TAG_W-1:0] unit_wrb_tag;
  wire [NUM_WRB*BV_NUM_SLICES-1:0] unit_wrb_slices;
  wire [NUM_CMP-1:0] unit_cmp_valid;
  wire [NUM_CMP*BV_TAG_W-1:0] unit_cmp_tag;
  wire [NUM_CMP*BV_FFLAGS_W-1:0] unit_cmp_fflags;
  wire [NUM_CMP-1:0] unit_cmp_vxsat;

  // Unit-side broadcast and completion wires
  wire fma_rdb_valid;
  wire [BV_TAG_W-1:0] fma_rdb_tag;
  wire [BV_NUM_SLICES-1:0] fma_rdb_slices;
  wire fma_wrb_valid;
  wire [BV_TAG_W-1:0] fma_wrb_tag;
  wire [BV_NUM_SLICES-1:0] fma_wrb_slices;
  wire fma_cmp_valid;
  wire [BV_TAG_W-1:0] fma_cmp_tag;
  wire [BV_FFLAGS_W-1:0] fma_cmp_fflags;
  wire dot_rdb_valid;
  wire [BV_TAG_W-1:0] dot_rdb_tag;
  wire [BV_NUM_SLICES-1:0] dot_rdb_slices;
  wire dot_wrb_valid;
  wire [BV_TAG_W-1:0] dot_wrb_tag;
  wire [BV_NUM_SLICES-1:0] dot_wrb_slices;
  wire dot_cmp_valid;
  wire [BV_TAG_W-1:0] dot_cmp_tag;
  wire [BV_FFLAGS_W-1:0] dot_cmp_fflags;
  wire dot_ready;
  wire ialu_rdb_valid;
  wire [BV_TAG_W-1:0] ialu_rdb_tag;
  wire [BV_NUM_SLICES-1:0] ialu_rdb_slices;
  wire ialu_wrb_valid;
  wire [BV_TAG_W-1:0] ialu_wrb_tag;
  wire [BV_NUM_SLICES-1:0] ialu_wrb_slices;
  wire ialu_cmp_valid;
  wire [BV_TAG_W-1:0] ialu_cmp_tag;
  wire ialu_cmp_vxsat;
  wire ialu_ready;
  wire imul_rdb_valid;
  wire [BV_TAG_W-1:0] imul_rdb_tag;
  wire [BV_NUM_SLICES-1:0] imul_rdb_slices;
  wire imul_wrb_valid;
  wire [BV_TAG_W-1:0] imul_wrb_tag;
  wire [BV_NUM_SLICES-1:0] imul_wrb_slices;
  wire imul_cmp_valid;
  wire [BV_TAG_W-1:0] imul_cmp_tag;
  wire imul_cmp_vxsat;
  wire imul_ready;
  wire fdiv_rdb_valid;
  wire [BV_TAG_W-1:0] fdiv_rdb_tag;
  wire [BV_NUM_SLICES-1:0] fdiv_rdb_slices;
  wire fdiv_wrb_valid;
  wire [BV_TAG_W-1:0] fdiv_wrb_tag;
  wire [BV_NUM_SLICES-1:0] fdiv_wrb_slices;
  wire fdiv_cmp_valid;
  wire [BV_TAG_W-1:0] fdiv_cmp_tag;
  wire [BV_FFLAGS_W-1:0] fdiv_cmp_fflags;
  wire fdiv_ready;
  wire perm_rdb_valid;
  wire [BV_TAG_W-1:0] perm_rdb_tag;
  wire [BV_NUM_SLICES-1:0] perm_rdb_slices;
  wire perm_wrb_valid;
  wire [BV_TAG_W-1:0] perm_wrb_tag;
  wire [BV_NUM_SLICES-1:0] perm_wrb_slices;
  wire perm_cmp_valid;
  wire [BV_TAG_W-1:0] perm_cmp_tag;
  wire [BV_FFLAGS_W-1:0] perm_cmp_fflags;
  wire perm_ready;
  wire [LSU_PIPES-1:0] lsu_rdb_valid;
  wire [LSU_PIPES*BV_TAG_W-1:0] lsu_rdb_tag;
  wire [LSU_PIPES*BV_NUM_SLICES-1:0] lsu_rdb_slices;
  wire lsu_wrb_valid;
  wire [BV_TAG_W-1:0] lsu_wrb_tag;
  wire [BV_NUM_SLICES-1:0] lsu_wrb_slices;
  wire [LSU_PIPES-1:0] lsu_cmp_valid;
  wire [LSU_PIPES*BV_TAG_W-1:0] lsu_cmp_tag;

  // Scalar results of XD micro-ops
  wire xres_valid;
  wire [BV_XLEN-1:0] xres_data;

  // Launch readiness by unit code: IALU, IMUL, FMA, FDIV, DOT, PERM
  assign alu_ready = {perm_ready, dot_ready, fdiv_ready, fma_ready, imul_ready, ialu_ready};

  assign unit_rdb_valid = {
    perm_rdb_valid,
    fdiv_rdb_valid,
    imul_rdb_valid,
    ialu_rdb_valid,
    dot_rdb_valid,
    lsu_rdb_valid,
    fma_rdb_valid
  };
  assign unit_rdb_tag = {
    perm_rdb_tag, fdiv_rdb_tag, imul_rdb_tag, ialu_rdb_tag, dot_rdb_tag, lsu_rdb_tag, fma_rdb_tag
  };
  assign unit_rdb_slices = {
    perm_rdb_slices,
    fdiv_rdb_slices,
    imul_rdb_slices,
    ialu_rdb_slices,
    dot_rdb_slices,
    lsu_rdb_slices,
    fma_rdb_slices
  };
  assign unit_wrb_valid = {
    perm_wrb_valid,
    fdiv_wrb_valid,
    imul_wrb_valid,
    ialu_wrb_valid,
    dot_wrb_valid,
    lsu_wrb_valid,
    fma_wrb_valid
  };
  assign unit_wrb_tag = {
    perm_wrb_tag, fdiv_wrb_tag, imul_wrb_tag, ialu_wrb_tag, dot_wrb_tag, lsu_wrb_tag, fma_wrb_tag
  };
  assign unit_wrb_slices = {
    perm_wrb_slices,
    fdiv_wrb_slices,
    imul_wrb_slices,
    ialu_wrb_slices,
    dot_wrb_slices,
    lsu_wrb_slices,
    fma_wrb_slices
  };
  assign unit_cmp_valid = {
    perm_cmp_valid,
    fdiv_cmp_valid,
    imul_cmp_valid,
    ialu_cmp_valid,
    dot_cmp_valid,
    lsu_cmp_valid,
    fma_cmp_valid
  };
  assign unit_cmp_tag = {
    perm_cmp_tag, fdiv_cmp_tag, imul_cmp_tag, ialu_cmp_tag, dot_cmp_tag, lsu_cmp_tag, fma_cmp_tag
  };
  // Only the FP units raise fflags and only the integer units saturate
  assign unit_cmp_fflags = {
    perm_cmp_fflags,
    fdiv_cmp_fflags,
    {(2 * BV_FFLAGS_W) {1'b0}},
    dot_cmp_fflags,
    {(2 * BV_FFLAGS_W) {1'b0}},
    fma_cmp_fflags
  };
  assign unit_cmp_vxsat = {2'b00, imul_cmp_vxsat, ialu_cmp_vxsat, 4'b0000};

  assign bv_idle = disp_idle & seq_idle & lsu_idle;

  // Reset synchronizers
  bv_rst_sync_both u_rst_sync_core (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (rst_core_n)
  );

  bv_rst_sync_both u_rst_sync_axi (
      .clk        (clk),
      .rst_async_n(axi_rst_n),
      .rst_sync_n (rst_axi_n)
  );

  // The record of an owed translation answer is reset only when both resets are low
  // together, as the TLB is, and then on a clock edge
  bv_rst_sync_both u_rst_sync_xlt (
      .clk        (clk),
      .rst_async_n(rst_n | axi_rst_n),
      .rst_sync_n (rst_xlt_n)
  );

  // Port gates
  // The internal resets assert two edges after their inputs, so each port is closed by
  // its raw reset input at once and stays closed until its logic leaves reset.
  // xlt_req_valid is left out: the TLB must see the handshake that the probe sees.
  wire core_ports_open = rst_n && rst_core_n;
  wire bus_ports_open = axi_rst_n && rst_axi_n;

  assign disp_req_ready = core_ports_open && disp_req_ready_ungated;
  assign disp_rsp_valid = core_ports_open && disp_rsp_valid_ungated;
  assign cmpl_valid = core_ports_open && cmpl_valid_ungated;
  assign fence_ready = core_ports_open && fence_ready_ungated;
  assign buserr_valid = core_ports_open && buserr_valid_ungated;
  assign axi_arvalid = bus_ports_open && axi_arvalid_ungated;
  assign axi_rready = bus_ports_open && axi_rready_ungated;
  assign axi_awvalid = bus_ports_open && axi_awvalid_ungated;
  assign axi_wvalid = bus_ports_open && axi_wvalid_ungated;
  assign axi_bready = bus_ports_open && axi_bready_ungated;

  bv_disp u_disp (
      .clk              (clk),
      .rst_n            (rst_core_n),
      .disp_req_valid   (disp_req_valid),
      .disp_req_ready   (disp_req_ready_ungated),
      .disp_req_insn    (disp_req_insn),
      .disp_req_rs1     (disp_req_rs1),
      .disp_req_rs2     (disp_req_rs2),
      .disp_req_frm     (disp_req_frm),
      .disp_req_vxrm    (disp_req_vxrm),
      .disp_req_vstart  (disp_req_vstart),
      .disp_rsp_valid   (disp_rsp_valid_ungated),
      .disp_rsp_ready   (disp_rsp_ready),
      .disp_rsp_status  (disp_rsp_status),
      .disp_rsp_cause   (disp_rsp_cause),
      .disp_rsp_tval    (disp_rsp_tval),
      .disp_rsp_vstart  (disp_rsp_vstart),
      .disp_rsp_result  (disp_rsp_result),
      .disp_rsp_vl_valid(disp_rsp_vl_valid),
      .disp_rsp_vl      (disp_rsp_vl),
      .disp_rsp_vtype   (disp_rsp_vtype),
      .disp_trap_ack    (disp_trap_ack),
      .disp_iss_valid   (disp_iss_valid),
      .seq_iss_ready    (seq_iss_ready),
      .disp_iss_uop     (disp_iss_uop),
      .seq_iss_tag      (seq_iss_tag),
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
      .xres_valid       (xres_valid),
      .xres_data        (xres_data),
      .disp_idle        (disp_idle)
  );

  bv_seq #(
      .NRDB(NUM_RDB),
      .NWRB(NUM_WRB),
      .NCMP(NUM_CMP),
      .NRDP(NUM_RD),
      .NWRP(NUM_WR)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_core_n),
      .disp_iss_valid (disp_iss_valid),
      .seq_iss_ready  (seq_iss_ready),
      .disp_iss_uop   (disp_iss_uop),
      .seq_iss_tag    (seq_iss_tag),
      .seq_alu_valid  (seq_alu_valid),
      .alu_ready      (alu_ready),
      .seq_alu_uop    (seq_alu_uop),
      .seq_alu_tag    (seq_alu_tag),
      .seq_ld_valid   (seq_ld_valid),
      .seq_st_valid   (seq_st_valid),
      .lsu_ld_ready   (lsu_ld_ready),
      .lsu_st_ready   (lsu_st_ready),
      .seq_mem_uop    (seq_mem_uop),
      .seq_mem_tag    (seq_mem_tag),
      .unit_rdb_valid (unit_rdb_valid),
      .unit_rdb_tag   (unit_rdb_tag),
      .unit_rdb_slices(unit_rdb_slices),
      .unit_wrb_valid (unit_wrb_valid),
      .unit_wrb_tag   (unit_wrb_tag),
      .unit_wrb_slices(unit_wrb_slices),
      .unit_cmp_valid (unit_cmp_valid),
      .unit_cmp_tag   (unit_cmp_tag),
      .unit_cmp_fflags(unit_cmp_fflags),
      .unit_cmp_vxsat (unit_cmp_vxsat),
      .unit_rdp_tag   (unit_rdp_tag),
      .unit_wrp_tag   (unit_wrp_tag),
      .seq_rdp_ok     (seq_rdp_ok),
      .seq_wrp_ok     (seq_wrp_ok),
      .seq_head_tag   (seq_head_tag),
      .cmpl_valid     (cmpl_valid_ungated),
      .cmpl_fflags    (cmpl_fflags),
      .cmpl_vxsat     (cmpl_vxsat),
      .seq_idle       (seq_idle)
  );

  bv_vrf #(
      .NRD(NUM_RD),
      .NWR(NUM_WR)
  ) u_vrf (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .unit_rd_valid   (unit_rd_valid),
      .unit_rd_slice   (unit_rd_slice),
      .unit_rd_tag     (unit_rd_tag),
      .unit_rd_mask_en (unit_rd_mask_en),
      .unit_rd_mask_idx(unit_rd_mask_idx),
      .vrf_rd_grant    (vrf_rd_grant),
      .vrf_rd_valid    (vrf_rd_valid),
      .vrf_rd_data     (vrf_rd_data),
      .vrf_rd_mask     (vrf_rd_mask),
      .unit_wr_valid   (unit_wr_valid),
      .unit_wr_slice   (unit_wr_slice),
      .unit_wr_tag     (unit_wr_tag),
      .unit_wr_data    (unit_wr_data),
      .unit_wr_be      (unit_wr_be),
      .vrf_wr_grant    (vrf_wr_grant),
      .seq_head_tag    (seq_head_tag)
  );

  bv_fma u_fma (
      .clk            (clk),
      .rst_n          (rst_core_n),
      .seq_fma_valid  (seq_alu_valid[BV_UNIT_FMA]),
      .fma_ready      (fma_ready),
      .seq_alu_uop    (seq_alu_uop),
      .seq_alu_tag    (seq_alu_tag),
      .fma_rdp_tag    (unit_rdp_tag[RD_FMA*BV_TAG_W+:3*BV_TAG_W]),
      .seq_rdp_ok     (seq_rdp_ok[RD_FMA*BV_NUM_SLICES+:3*BV_NUM_SLICES]),
      .fma_wrp_tag    (unit_wrp_tag[WR_FMA*BV_TAG_W+:BV_TAG_W]),
      .seq_wrp_ok     (seq_wrp_ok[WR_FMA*BV_NUM_SLICES+:BV_NUM_SLICES]),
      .fma_rd_valid   (unit_rd_valid[RD_FMA+:3]),
      .fma_rd_mask_en (unit_rd_mask_en[RD_FMA+:3]),
      .fma_rd_slice   (unit_rd_slice[RD_FMA*BV_SLICE_IDX_W+:3*BV_SLICE_IDX_W]),
      .fma_rd_tag     (unit_rd_tag[RD_FMA*BV_TAG_W+:3*BV_TAG_W]),
      .fma_rd_mask_idx(unit_rd_mask_idx[RD_FMA*BV_ELEM_IDX_W+:3*BV_ELEM_IDX_W]),
      .vrf_rd_grant   (vrf_rd_grant[RD_FMA+:3]),
      .vrf_rd_valid   (vrf_rd_valid[RD_FMA+:3]),
      .vrf_rd_data    (vrf_rd_data[RD_FMA*BV_SLICE_W+:3*BV_SLICE_W]),
      .vrf_rd_mask    (vrf_rd_mask[RD_FMA*BV_MASK_BITS_W+:3*BV_MASK_BITS_W]),
      .fma_wr_valid   (unit_wr_valid[WR_FMA]),
      .fma_wr_slice   (unit_wr_slice[WR_FMA*BV_SLICE_IDX_W+:BV_SLICE_IDX_W]),
      .fma_wr_tag     (unit_wr_tag[WR_FMA*BV_TAG_W+:BV_TAG_W]),
      .fma_wr_data    (unit_wr_data[WR_FMA*BV_SLICE_W+:BV_SLICE_W]),
      .fma_wr_be      (unit_wr_be[WR_FMA*BV_SLICE_BYTES+:BV_SLICE_BYTES]),
      .vrf_wr_grant   (vrf_wr_grant[WR_FMA]),
      .fma_rdb_valid  (fma_rdb_valid),
      .fma_rdb_tag    (fma_rdb_tag),
      .fma_rdb_slices (fma_rdb_slices),
      .fma_wrb_valid  (fma_wrb_valid),
      .fma_wrb_tag    (fma_wrb_tag),
      .fma_wrb_slices (fma_wrb_slices),
      .fma_cmp_valid  (fma_cmp_valid),
      .fma_cmp_tag    (fma_cmp_tag),
      .fma_cmp_fflags (fma_cmp_fflags)
  );

  bv_ialu u_ialu (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .seq_ialu_valid  (seq_alu_valid[BV_UNIT_IALU]),
      .ialu_ready      (ialu_ready),
      .seq_alu_uop     (seq_alu_uop),
      .seq_alu_tag     (seq_alu_tag),
      .ialu_rdp_tag    (unit_rdp_tag[RD_IALU*BV_TAG_W+:3*BV_TAG_W]),
      .seq_rdp_ok      (seq_rdp_ok[RD_IALU*BV_NUM_SLICES+:3*BV_NUM_SLICES]),
      .ialu_wrp_tag    (unit_wrp_tag[WR_IALU*BV_TAG_W+:BV_TAG_W]),
      .seq_wrp_ok      (seq_wrp_ok[WR_IALU*BV_NUM_SLICES+:BV_NUM_SLICES]),
      .ialu_rd_valid   (unit_rd_valid[RD_IALU+:3]),
      .ialu_rd_mask_en (unit_rd_mask_en[RD_IALU+:3]),
      .ialu_rd_slice   (unit_rd_slice[RD_IALU*BV_SLICE_IDX_W+:3*BV_SLICE_IDX_W]),
      .ialu_rd_tag     (unit_rd_tag[RD_IALU*BV_TAG_W+:3*BV_TAG_W]),
      .ialu_rd_mask_idx(unit_rd_mask_idx[RD_IALU*BV_ELEM_IDX_W+:3*BV_ELEM_IDX_W]),
      .vrf_rd_grant    (vrf_rd_grant[RD_IALU+:3]),
      .vrf_rd_valid    (vrf_rd_valid[RD_IALU+:3]),
      .vrf_rd_data     (vrf_rd_data[RD_IALU*BV_SLICE_W+:3*BV_SLICE_W]),
      .vrf_rd_mask     (vrf_rd_mask[RD_IALU*BV_MASK_BITS_W+:3*BV_MASK_BITS_W]),
      .ialu_wr_valid   (unit_wr_valid[WR_IALU]),
      .ialu_wr_slice   (unit_wr_slice[WR_IALU*BV_SLICE_IDX_W+:BV_SLICE_IDX_W]),
      .ialu_wr_tag     (unit_wr_tag[WR_IALU*BV_TAG_W+:BV_TAG_W]),
      .ialu_wr_data    (unit_wr_data[WR_IALU*BV_SLICE_W+:BV_SLICE_W]),
      .ialu_wr_be      (unit_wr_be[WR_IALU*BV_SLICE_BYTES+:BV_SLICE_BYTES]),
      .vrf_wr_grant    (vrf_wr_grant[WR_IALU]),
      .ialu_rdb_valid  (ialu_rdb_valid),
      .ialu_rdb_tag    (ialu_rdb_tag),
      .ialu_rdb_slices (ialu_rdb_slices),
      .ialu_wrb_valid  (ialu_wrb_valid),
      .ialu_wrb_tag    (ialu_wrb_tag),
      .ialu_wrb_slices (ialu_wrb_slices),
      .ialu_cmp_valid  (ialu_cmp_valid),
      .ialu_cmp_tag    (ialu_cmp_tag),
      .ialu_cmp_vxsat  (ialu_cmp_vxsat)
  );

  bv_imul u_imul (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .seq_imul_valid  (seq_alu_valid[BV_UNIT_IMUL]),
      .imul_ready      (imul_ready),
      .seq_alu_uop     (seq_alu_uop),
      .seq_alu_tag     (seq_alu_tag),
      .imul_rdp_tag    (unit_rdp_tag[RD_IMUL*BV_TAG_W+:3*BV_TAG_W]),
      .seq_rdp_ok      (seq_rdp_ok[RD_IMUL*BV_NUM_SLICES+:3*BV_NUM_SLICES]),
      .imul_wrp_tag    (unit_wrp_tag[WR_IMUL*BV_TAG_W+:BV_TAG_W]),
      .seq_wrp_ok      (seq_wrp_ok[WR_IMUL*BV_NUM_SLICES+:BV_NUM_SLICES]),
      .imul_rd_valid   (unit_rd_valid[RD_IMUL+:3]),
      .imul_rd_mask_en (unit_rd_mask_en[RD_IMUL+:3]),
      .imul_rd_slice   (unit_rd_slice[RD_IMUL*BV_SLICE_IDX_W+:3*BV_SLICE_IDX_W]),
      .imul_rd_tag     (unit_rd_tag[RD_IMUL*BV_TAG_W+:3*BV_TAG_W]),
      .imul_rd_mask_idx(unit_rd_mask_idx[RD_IMUL*BV_ELEM_IDX_W+:3*BV_ELEM_IDX_W]),
      .vrf_rd_grant    (vrf_rd_grant[RD_IMUL+:3]),
      .vrf_rd_valid    (vrf_rd_valid[RD_IMUL+:3]),
      .vrf_rd_data     (vrf_rd_data[RD_IMUL*BV_SLICE_W+:3*BV_SLICE_W]),
      .vrf_rd_mask     (vrf_rd_mask[RD_IMUL*BV_MASK_BITS_W+:3*BV_MASK_BITS_W]),
      .imul_wr_valid   (unit_wr_valid[WR_IMUL]),
      .imul_wr_slice   (unit_wr_slice[WR_IMUL*BV_SLICE_IDX_W+:BV_SLICE_IDX_W]),
      .imul_wr_tag     (unit_wr_tag[WR_IMUL*BV_TAG_W+:BV_TAG_W]),
      .imul_wr_data    (unit_wr_data[WR_IMUL*BV_SLICE_W+:BV_SLICE_W]),
      .imul_wr_be      (unit_wr_be[WR_IMUL*BV_SLICE_BYTES+:BV_SLICE_BYTES]),
      .vrf_wr_grant    (vrf_wr_grant[WR_IMUL]),
      .imul_rdb_valid  (imul_rdb_valid),
      .imul_rdb_tag    (imul_rdb_tag),
      .imul_rdb_slices (imul_rdb_slices),
      .imul_wrb_valid  (imul_wrb_valid),
      .imul_wrb_tag    (imul_wrb_tag),
      .imul_wrb_slices (imul_wrb_slices),
      .imul_cmp_valid  (imul_cmp_valid),
      .imul_cmp_tag    (imul_cmp_tag),
      .imul_cmp_vxsat  (imul_cmp_vxsat)
  );

  bv_fdiv u_fdiv (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .seq_fdiv_valid  (seq_alu_valid[BV_UNIT_FDIV]),
      .fdiv_ready      (fdiv_ready),
      .seq_alu_uop     (seq_alu_uop),
      .seq_alu_tag     (seq_alu_tag),
      .fdiv_rdp_tag    (unit_rdp_tag[RD_FDIV*BV_TAG_W+:2*BV_TAG_W]),
      .seq_rdp_ok      (seq_rdp_ok[RD_FDIV*BV_NUM_SLICES+:2*BV_NUM_SLICES]),
      .fdiv_wrp_tag    (unit_wrp_tag[WR_FDIV*BV_TAG_W+:BV_TAG_W]),
      .seq_wrp_ok      (seq_wrp_ok[WR_FDIV*BV_NUM_SLICES+:BV_NUM_SLICES]),
      .fdiv_rd_valid   (unit_rd_valid[RD_FDIV+:2]),
      .fdiv_rd_mask_en (unit_rd_mask_en[RD_FDIV+:2]),
      .fdiv_rd_slice   (unit_rd_slice[RD_FDIV*BV_SLICE_IDX_W+:2*BV_SLICE_IDX_W]),
      .fdiv_rd_tag     (unit_rd_tag[RD_FDIV*BV_TAG_W+:2*BV_TAG_W]),
      .fdiv_rd_mask_idx(unit_rd_mask_idx[RD_FDIV*BV_ELEM_IDX_W+:2*BV_ELEM_IDX_W]),
      .vrf_rd_grant    (vrf_rd_grant[RD_FDIV+:2]),
      .vrf_rd_valid    (vrf_rd_valid[RD_FDIV+:2]),
      .vrf_rd_data     (vrf_rd_data[RD_FDIV*BV_SLICE_W+:2*BV_SLICE_W]),
      .vrf_rd_mask     (vrf_rd_mask[RD_FDIV*BV_MASK_BITS_W+:2*BV_MASK_BITS_W]),
      .fdiv_wr_valid   (unit_wr_valid[WR_FDIV]),
      .fdiv_wr_slice   (unit_wr_slice[WR_FDIV*BV_SLICE_IDX_W+:BV_SLICE_IDX_W]),
      .fdiv_wr_tag     (unit_wr_tag[WR_FDIV*BV_TAG_W+:BV_TAG_W]),
      .fdiv_wr_data    (unit_wr_data[WR_FDIV*BV_SLICE_W+:BV_SLICE_W]),
      .fdiv_wr_be      (unit_wr_be[WR_FDIV*BV_SLICE_BYTES+:BV_SLICE_BYTES]),
      .vrf_wr_grant    (vrf_wr_grant[WR_FDIV]),
      .fdiv_rdb_valid  (fdiv_rdb_valid),
      .fdiv_rdb_tag    (fdiv_rdb_tag),
      .fdiv_rdb_slices (fdiv_rdb_slices),
      .fdiv_wrb_valid  (fdiv_wrb_valid),
      .fdiv_wrb_tag    (fdiv_wrb_tag),
      .fdiv_wrb_slices (fdiv_wrb_slices),
      .fdiv_cmp_valid  (fdiv_cmp_valid),
      .fdiv_cmp_tag    (fdiv_cmp_tag),
      .fdiv_cmp_fflags (fdiv_cmp_fflags)
  );

  bv_perm u_perm (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .seq_perm_valid  (seq_alu_valid[BV_UNIT_PERM]),
      .perm_ready      (perm_ready),
      .seq_alu_uop     (seq_alu_uop),
      .seq_alu_tag     (seq_alu_tag),
      .perm_rdp_tag    (unit_rdp_tag[RD_PERM*BV_TAG_W+:3*BV_TAG_W]),
      .seq_rdp_ok      (seq_rdp_ok[RD_PERM*BV_NUM_SLICES+:3*BV_NUM_SLICES]),
      .perm_wrp_tag    (unit_wrp_tag[WR_PERM*BV_TAG_W+:BV_TAG_W]),
      .seq_wrp_ok      (seq_wrp_ok[WR_PERM*BV_NUM_SLICES+:BV_NUM_SLICES]),
      .perm_rd_valid   (unit_rd_valid[RD_PERM+:3]),
      .perm_rd_mask_en (unit_rd_mask_en[RD_PERM+:3]),
      .perm_rd_slice   (unit_rd_slice[RD_PERM*BV_SLICE_IDX_W+:3*BV_SLICE_IDX_W]),
      .perm_rd_tag     (unit_rd_tag[RD_PERM*BV_TAG_W+:3*BV_TAG_W]),
      .perm_rd_mask_idx(unit_rd_mask_idx[RD_PERM*BV_ELEM_IDX_W+:3*BV_ELEM_IDX_W]),
      .vrf_rd_grant    (vrf_rd_grant[RD_PERM+:3]),
      .vrf_rd_valid    (vrf_rd_valid[RD_PERM+:3]),
      .vrf_rd_data     (vrf_rd_data[RD_PERM*BV_SLICE_W+:3*BV_SLICE_W]),
      .vrf_rd_mask     (vrf_rd_mask[RD_PERM*BV_MASK_BITS_W+:3*BV_MASK_BITS_W]),
      .perm_wr_valid   (unit_wr_valid[WR_PERM]),
      .perm_wr_slice   (unit_wr_slice[WR_PERM*BV_SLICE_IDX_W+:BV_SLICE_IDX_W]),
      .perm_wr_tag     (unit_wr_tag[WR_PERM*BV_TAG_W+:BV_TAG_W]),
      .perm_wr_data    (unit_wr_data[WR_PERM*BV_SLICE_W+:BV_SLICE_W]),
      .perm_wr_be      (unit_wr_be[WR_PERM*BV_SLICE_BYTES+:BV_SLICE_BYTES]),
      .vrf_wr_grant    (vrf_wr_grant[WR_PERM]),
      .perm_rdb_valid  (perm_rdb_valid),
      .perm_rdb_tag    (perm_rdb_tag),
      .perm_rdb_slices (perm_rdb_slices),
      .perm_wrb_valid  (perm_wrb_valid),
      .perm_wrb_tag    (perm_wrb_tag),
      .perm_wrb_slices (perm_wrb_slices),
      .perm_cmp_valid  (perm_cmp_valid),
      .perm_cmp_tag    (perm_cmp_tag),
      .perm_cmp_fflags (perm_cmp_fflags),
      .perm_xres_valid (xres_valid),
      .perm_xres_data  (xres_data)
  );

  generate
    if (BV_HAS_DOT != 0) begin : g_dot
      bv_dot u_dot (
          .clk            (clk),
          .rst_n          (rst_core_n),
          .seq_dot_valid  (seq_alu_valid[BV_UNIT_DOT]),
          .dot_ready      (dot_ready),
          .seq_alu_uop    (seq_alu_uop),
          .seq_alu_tag    (seq_alu_tag),
          .dot_rdp_tag    (unit_rdp_tag[RD_DOT*BV_TAG_W+:2*BV_TAG_W]),
          .seq_rdp_ok     (seq_rdp_ok[RD_DOT*BV_NUM_SLICES+:2*BV_NUM_SLICES]),
          .dot_wrp_tag    (unit_wrp_tag[WR_DOT*BV_TAG_W+:BV_TAG_W]),
          .seq_wrp_ok     (seq_wrp_ok[WR_DOT*BV_NUM_SLICES+:BV_NUM_SLICES]),
          .dot_rd_valid   (unit_rd_valid[RD_DOT+:2]),
          .dot_rd_mask_en (unit_rd_mask_en[RD_DOT+:2]),
          .dot_rd_slice   (unit_rd_slice[RD_DOT*BV_SLICE_IDX_W+:2*BV_SLICE_IDX_W]),
          .dot_rd_tag     (unit_rd_tag[RD_DOT*BV_TAG_W+:2*BV_TAG_W]),
          .dot_rd_mask_idx(unit_rd_mask_idx[RD_DOT*BV_ELEM_IDX_W+:2*BV_ELEM_IDX_W]),
          .vrf_rd_grant   (vrf_rd_grant[RD_DOT+:2]),
          .vrf_rd_valid   (vrf_rd_valid[RD_DOT+:2]),
          .vrf_rd_data    (vrf_rd_data[RD_DOT*BV_SLICE_W+:2*BV_SLICE_W]),
          .vrf_rd_mask    (vrf_rd_mask[RD_DOT*BV_MASK_BITS_W+:2*BV_MASK_BITS_W]),
          .dot_wr_valid   (unit_wr_valid[WR_DOT]),
          .dot_wr_slice   (unit_wr_slice[WR_DOT*BV_SLICE_IDX_W+:BV_SLICE_IDX_W]),
          .dot_wr_tag     (unit_wr_tag[WR_DOT*BV_TAG_W+:BV_TAG_W]),
          .dot_wr_data    (unit_wr_data[WR_DOT*BV_SLICE_W+:BV_SLICE_W]),
          .dot_wr_be      (unit_wr_be[WR_DOT*BV_SLICE_BYTES+:BV_SLICE_BYTES]),
          .vrf_wr_grant   (vrf_wr_grant[WR_DOT]),
          .dot_rdb_valid  (dot_rdb_valid),
          .dot_rdb_tag    (dot_rdb_tag),
          .dot_rdb_slices (dot_rdb_slices),
          .dot_wrb_valid  (dot_wrb_valid),
          .dot_wrb_tag    (dot_wrb_tag),
          .dot_wrb_slices (dot_wrb_slices),
          .dot_cmp_valid  (dot_cmp_valid),
          .dot_cmp_tag    (dot_cmp_tag),
          .dot_cmp_fflags (dot_cmp_fflags)
      );
    end else begin : g_no_dot
      assign dot_ready = 1'b0;
      assign dot_rdb_valid = 1'b0;
      assign dot_rdb_tag = {BV_TAG_W{1'b0}};
      assign dot_rdb_slices = {BV_NUM_SLICES{1'b0}};
      assign dot_wrb_valid = 1'b0;
      assign dot_wrb_tag = {BV_TAG_W{1'b0}};
      assign dot_wrb_slices = {BV_NUM_SLICES{1'b0}};
      assign dot_cmp_valid = 1'b0;
      assign dot_cmp_tag = {BV_TAG_W{1'b0}};
      assign dot_cmp_fflags = {BV_FFLAGS_W{1'b0}};
    end
  endgenerate

  bv_lsu #(
      .TAG_W(BV_TAG_W)
  ) u_lsu (
      .clk            (clk),
      .rst_n          (rst_core_n),
      .axi_rst_n      (rst_axi_n),
      .xlt_rst_n      (rst_xlt_n),
      .disp_prb_valid (disp_prb_valid),
      .lsu_prb_ready  (lsu_prb_ready),
      .disp_prb_uop   (disp_prb_uop),
      .disp_prb_tag   (disp_prb_tag),
      .lsu_ans_valid  (lsu_ans_valid),
      .lsu_ans_fault  (lsu_ans_fault),
      .lsu_ans_cause  (lsu_ans_cause),
      .lsu_ans_tval   (lsu_ans_tval),
      .lsu_ans_vstart (lsu_ans_vstart),
      .lsu_ans_trim   (lsu_ans_trim),
      .seq_ld_valid   (seq_ld_valid),
      .seq_st_valid   (seq_st_valid),
      .lsu_ld_ready   (lsu_ld_ready),
      .lsu_st_ready   (lsu_st_ready),
      .seq_mem_uop    (seq_mem_uop),
      .seq_mem_tag    (seq_mem_tag),
      .lsu_rdp_tag    (unit_rdp_tag[RD_LSU*BV_TAG_W+:3*BV_TAG_W]),
      .seq_rdp_ok     (seq_rdp_ok[RD_LSU*BV_NUM_SLICES+:3*BV_NUM_SLICES]),
      .lsu_wrp_tag    (unit_wrp_tag[WR_LSU*BV_TAG_W+:BV_TAG_W]),
      .seq_wrp_ok     (seq_wrp_ok[WR_LSU*BV_NUM_SLICES+:BV_NUM_SLICES]),
      .lsu_rd_valid   (unit_rd_valid[RD_LSU+:3]),
      .lsu_rd_mask_en (unit_rd_mask_en[RD_LSU+:3]),
      .lsu_rd_slice   (unit_rd_slice[RD_LSU*BV_SLICE_IDX_W+:3*BV_SLICE_IDX_W]),
      .lsu_rd_tag     (unit_rd_tag[RD_LSU*BV_TAG_W+:3*BV_TAG_W]),
      .lsu_rd_mask_idx(unit_rd_mask_idx[RD_LSU*BV_ELEM_IDX_W+:3*BV_ELEM_IDX_W]),
      .vrf_rd_grant   (vrf_rd_grant[RD_LSU+:3]),
      .vrf_rd_valid   (vrf_rd_valid[RD_LSU+:3]),
      .vrf_rd_data    (vrf_rd_data[RD_LSU*BV_SLICE_W+:3*BV_SLICE_W]),
      .vrf_rd_mask    (vrf_rd_mask[RD_LSU*BV_MASK_BITS_W+:3*BV_MASK_BITS_W]),
      .lsu_wr_valid   (unit_wr_valid[WR_LSU]),
      .lsu_wr_slice   (unit_wr_slice[WR_LSU*BV_SLICE_IDX_W+:BV_SLICE_IDX_W]),
      .lsu_wr_tag     (unit_wr_tag[WR_LSU*BV_TAG_W+:BV_TAG_W]),
      .lsu_wr_data    (unit_wr_data[WR_LSU*BV_SLICE_W+:BV_SLICE_W]),
      .lsu_wr_be      (unit_wr_be[WR_LSU*BV_SLICE_BYTES+:BV_SLICE_BYTES]),
      .vrf_wr_grant   (vrf_wr_grant[WR_LSU]),
      .lsu_rdb_valid  (lsu_rdb_valid),
      .lsu_rdb_tag    (lsu_rdb_tag),
      .lsu_rdb_slices (lsu_rdb_slices),
      .lsu_wrb_valid  (lsu_wrb_valid),
      .lsu_wrb_tag    (lsu_wrb_tag),
      .lsu_wrb_slices (lsu_wrb_slices),
      .lsu_cmp_valid  (lsu_cmp_valid),
      .lsu_cmp_tag    (lsu_cmp_tag),
      .xlt_req_valid  (xlt_req_valid),
      .xlt_req_ready  (xlt_req_ready),
      .xlt_req_vpn    (xlt_req_vpn),
      .xlt_req_store  (xlt_req_store),
      .xlt_rsp_valid  (xlt_rsp_valid),
      .xlt_rsp_ppn    (xlt_rsp_ppn),
      .xlt_rsp_fault  (xlt_rsp_fault),
      .axi_arvalid    (axi_arvalid_ungated),
      .axi_arready    (axi_arready),
      .axi_arid       (axi_arid),
      .axi_araddr     (axi_araddr),
      .axi_arlen      (axi_arlen),
      .axi_arsize     (axi_arsize),
      .axi_arburst    (axi_arburst),
      .axi_arcache    (axi_arcache),
      .axi_arprot     (axi_arprot),
      .axi_rvalid     (axi_rvalid),
      .axi_rready     (axi_rready_ungated),
      .axi_rid        (axi_rid),
      .axi_rdata      (axi_rdata),
      .axi_rresp      (axi_rresp),
      .axi_rlast      (axi_rlast),
      .axi_awvalid    (axi_awvalid_ungated),
      .axi_awready    (axi_awready),
      .axi_awid       (axi_awid),
      .axi_awaddr     (axi_awaddr),
      .axi_awlen      (axi_awlen),
      .axi_awsize     (axi_awsize),
      .axi_awburst    (axi_awburst),
      .axi_awcache    (axi_awcache),
      .axi_awprot     (axi_awprot),
      .axi_wvalid     (axi_wvalid_ungated),
      .axi_wready     (axi_wready),
      .axi_wdata      (axi_wdata),
      .axi_wstrb      (axi_wstrb),
      .axi_wlast      (axi_wlast),
      .axi_bvalid     (axi_bvalid),
      .axi_bready     (axi_bready_ungated),
      .axi_bid        (axi_bid),
      .axi_bresp      (axi_bresp),
      .fence_valid    (fence_valid),
      .fence_flush_tlb(fence_flush_tlb),
      .fence_ready    (fence_ready_ungated),
      .disp_idle      (disp_idle),
      .seq_idle       (seq_idle),
      .buserr_valid   (buserr_valid_ungated),
      .buserr_ready   (buserr_ready),
      .buserr_write   (buserr_write),
      .buserr_resp    (buserr_resp),
      .buserr_addr    (buserr_addr),
      .buserr_overflow(buserr_overflow),
      .lsu_idle       (lsu_idle)
  );

endmodule
