// Top-level testbench of bv_top
`timescale 1ns / 1ps

// The synthesized netlist keeps the units' ports but none of the names inside them, so
// its build (BV_TB_GATE) ties the monitors' internal signals to zero. The tests that read
// them (copy accounting, the page-queue wait) are not run on the netlist.
`ifdef BV_TB_GATE
`define BV_TB_INTERNAL(signal) '0
`else
`define BV_TB_INTERNAL(signal) signal
`endif

module tb_top;
  import bv_tb_pkg::*;
  import bv_ref_pkg::*;

  // Clock and resets
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic axi_rst_n = 1'b1;

  always #1.25 clk = ~clk;

  always @(posedge clk) cycle++;

  // Dispatch, completion, fence, bus error
  logic disp_req_valid, disp_req_ready;
  logic [31:0] disp_req_insn;
  logic [63:0] disp_req_rs1, disp_req_rs2;
  logic [2:0] disp_req_frm;
  logic [1:0] disp_req_vxrm;
  logic [8:0] disp_req_vstart;
  logic disp_rsp_valid, disp_rsp_ready;
  logic [1:0] disp_rsp_status;
  logic [4:0] disp_rsp_cause;
  logic [63:0] disp_rsp_tval;
  logic [8:0] disp_rsp_vstart;
  logic [63:0] disp_rsp_result;
  logic disp_rsp_vl_valid;
  logic [9:0] disp_rsp_vl;
  logic [63:0] disp_rsp_vtype;
  logic disp_trap_ack;
  logic cmpl_valid;
  logic [4:0] cmpl_fflags;
  logic cmpl_vxsat;
  logic fence_valid, fence_flush_tlb, fence_ready;
  logic buserr_valid, buserr_ready, buserr_write, buserr_overflow;
  logic [1:0] buserr_resp;
  logic [55:0] buserr_addr;
  logic bv_idle;

  // Translation
  logic xlt_req_valid, xlt_req_ready, xlt_req_store;
  logic [51:0] xlt_req_vpn;
  logic xlt_rsp_valid;
  logic [43:0] xlt_rsp_ppn;
  logic [1:0] xlt_rsp_fault;

  // AXI4
  logic axi_arvalid, axi_arready;
  logic [ 4:0] axi_arid;
  logic [55:0] axi_araddr;
  logic [ 7:0] axi_arlen;
  logic [ 2:0] axi_arsize;
  logic [ 1:0] axi_arburst;
  logic [ 3:0] axi_arcache;
  logic [ 2:0] axi_arprot;
  logic axi_rvalid, axi_rready;
  logic [4:0] axi_rid;
  logic [255:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_awvalid, axi_awready;
  logic [ 0:0] axi_awid;
  logic [55:0] axi_awaddr;
  logic [ 7:0] axi_awlen;
  logic [ 2:0] axi_awsize;
  logic [ 1:0] axi_awburst;
  logic [ 3:0] axi_awcache;
  logic [ 2:0] axi_awprot;
  logic axi_wvalid, axi_wready;
  logic [255:0] axi_wdata;
  logic [31:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid, axi_bready;
  logic [0:0] axi_bid;
  logic [1:0] axi_bresp;

  bv_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .axi_rst_n        (axi_rst_n),
      .disp_req_valid   (disp_req_valid),
      .disp_req_ready   (disp_req_ready),
      .disp_req_insn    (disp_req_insn),
      .disp_req_rs1     (disp_req_rs1),
      .disp_req_rs2     (disp_req_rs2),
      .disp_req_frm     (disp_req_frm),
      .disp_req_vxrm    (disp_req_vxrm),
      .disp_req_vstart  (disp_req_vstart),
      .disp_rsp_valid   (disp_rsp_valid),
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
      .cmpl_valid       (cmpl_valid),
      .cmpl_fflags      (cmpl_fflags),
      .cmpl_vxsat       (cmpl_vxsat),
      .fence_valid      (fence_valid),
      .fence_flush_tlb  (fence_flush_tlb),
      .fence_ready      (fence_ready),
      .buserr_valid     (buserr_valid),
      .buserr_ready     (buserr_ready),
      .buserr_write     (buserr_write),
      .buserr_resp      (buserr_resp),
      .buserr_addr      (buserr_addr),
      .buserr_overflow  (buserr_overflow),
      .xlt_req_valid    (xlt_req_valid),
      .xlt_req_ready    (xlt_req_ready),
      .xlt_req_vpn      (xlt_req_vpn),
      .xlt_req_store    (xlt_req_store),
      .xlt_rsp_valid    (xlt_rsp_valid),
      .xlt_rsp_ppn      (xlt_rsp_ppn),
      .xlt_rsp_fault    (xlt_rsp_fault),
      .axi_arvalid      (axi_arvalid),
      .axi_arready      (axi_arready),
      .axi_arid         (axi_arid),
      .axi_araddr       (axi_araddr),
      .axi_arlen        (axi_arlen),
      .axi_arsize       (axi_arsize),
      .axi_arburst      (axi_arburst),
      .axi_arcache      (axi_arcache),
      .axi_arprot       (axi_arprot),
      .axi_rvalid       (axi_rvalid),
      .axi_rready       (axi_rready),
      .axi_rid          (axi_rid),
      .axi_rdata        (axi_rdata),
      .axi_rresp        (axi_rresp),
      .axi_rlast        (axi_rlast),
      .axi_awvalid      (axi_awvalid),
      .axi_awready      (axi_awready),
      .axi_awid         (axi_awid),
      .axi_awaddr       (axi_awaddr),
      .axi_awlen        (axi_awlen),
      .axi_awsize       (axi_awsize),
      .axi_awburst      (axi_awburst),
      .axi_awcache      (axi_awcache),
      .axi_awprot       (axi_awprot),
      .axi_wvalid       (axi_wvalid),
      .axi_wready       (axi_wready),
      .axi_wdata        (axi_wdata),
      .axi_wstrb        (axi_wstrb),
      .axi_wlast        (axi_wlast),
      .axi_bvalid       (axi_bvalid),
      .axi_bready       (axi_bready),
      .axi_bid          (axi_bid),
      .axi_bresp        (axi_bresp),
      .bv_idle          (bv_idle)
  );

  // Register-file write ports, the only signals watched inside the unit. They are
  // zero-extended to TB_WR_PORTS, so every writer of the build is seen.
  wire [         TB_WR_PORTS-1:0] vrf_wr_valid = dut.u_vrf.unit_wr_valid;
  wire [       TB_WR_PORTS*6-1:0] vrf_wr_slice = dut.u_vrf.unit_wr_slice;
  wire [TB_WR_PORTS*BV_TAG_W-1:0] vrf_wr_tag = dut.u_vrf.unit_wr_tag;
  wire [     TB_WR_PORTS*256-1:0] vrf_wr_data = dut.u_vrf.unit_wr_data;
  wire [      TB_WR_PORTS*32-1:0] vrf_wr_be = dut.u_vrf.unit_wr_be;
  wire [         TB_WR_PORTS-1:0] vrf_wr_grant = dut.u_vrf.vrf_wr_grant;

  bv_tb_core u_core (
      .clk              (clk),
      .rst_n            (rst_n),
      .disp_req_valid   (disp_req_valid),
      .disp_req_ready   (disp_req_ready),
      .disp_req_insn    (disp_req_insn),
      .disp_req_rs1     (disp_req_rs1),
      .disp_req_rs2     (disp_req_rs2),
      .disp_req_frm     (disp_req_frm),
      .disp_req_vxrm    (disp_req_vxrm),
      .disp_req_vstart  (disp_req_vstart),
      .disp_rsp_valid   (disp_rsp_valid),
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
      .cmpl_valid       (cmpl_valid),
      .cmpl_fflags      (cmpl_fflags),
      .cmpl_vxsat       (cmpl_vxsat),
      .fence_valid      (fence_valid),
      .fence_flush_tlb  (fence_flush_tlb),
      .fence_ready      (fence_ready),
      .buserr_valid     (buserr_valid),
      .buserr_ready     (buserr_ready),
      .buserr_write     (buserr_write),
      .buserr_resp      (buserr_resp),
      .buserr_addr      (buserr_addr),
      .buserr_overflow  (buserr_overflow),
      .vrf_wr_valid     (vrf_wr_valid),
      .vrf_wr_slice     (vrf_wr_slice),
      .vrf_wr_tag       (vrf_wr_tag),
      .vrf_wr_data      (vrf_wr_data),
      .vrf_wr_be        (vrf_wr_be),
      .vrf_wr_grant     (vrf_wr_grant)
  );

  bv_tb_tlb u_tlb (
      .clk          (clk),
      .rst_n        (rst_n),
      .axi_rst_n    (axi_rst_n),
      .xlt_req_valid(xlt_req_valid),
      .xlt_req_ready(xlt_req_ready),
      .xlt_req_vpn  (xlt_req_vpn),
      .xlt_req_store(xlt_req_store),
      .xlt_rsp_valid(xlt_rsp_valid),
      .xlt_rsp_ppn  (xlt_rsp_ppn),
      .xlt_rsp_fault(xlt_rsp_fault)
  );

  bv_tb_axi_mem u_mem (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi_rst_n  (axi_rst_n),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arcache(axi_arcache),
      .axi_arprot (axi_arprot),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awcache(axi_awcache),
      .axi_awprot (axi_awprot),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp)
  );

  // Copy loop accounting, from the LSU's and the sequencer's state
  bv_tb_copy_mon #(
      .PIPE_OPS   (16),
      .LRB_ENTRIES(32)
  ) u_copy_mon (
      .clk(clk),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .axi_rlast(axi_rlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_wstrb(axi_wstrb),
      .mem_read_busy(u_mem.read_busy),
      .tags_live(8'(`BV_TB_INTERNAL(dut.u_seq.seq_live_q))),
      .tags_total(8'(`BV_TB_INTERNAL(dut.u_seq.ALL_TAGS))),
      .mem_ld_valid(`BV_TB_INTERNAL(dut.u_lsu.seq_ld_valid)),
      .mem_st_valid(`BV_TB_INTERNAL(dut.u_lsu.seq_st_valid)),
      .lsu_ld_ready(`BV_TB_INTERNAL(dut.u_lsu.lsu_ld_ready)),
      .lsu_st_ready(`BV_TB_INTERNAL(dut.u_lsu.lsu_st_ready)),
      .ld_ops(`BV_TB_INTERNAL(dut.u_lsu.u_ld.op_valid_q)),
      .st_ops(`BV_TB_INTERNAL(dut.u_lsu.u_st.op_valid_q)),
      .lrb_used(`BV_TB_INTERNAL(dut.u_lsu.u_ld.u_lrb.lrb_valid_q)),
      .ag_busy(`BV_TB_INTERNAL(dut.u_lsu.u_ld.ag_active || dut.u_lsu.u_ld.ag_eactive)),
      .ag_issue(`BV_TB_INTERNAL(dut.u_lsu.u_ld.ag_step || dut.u_lsu.u_ld.ag_kept || dut.u_lsu.u_ld.ag_eread)),
      .ag_page_wait(`BV_TB_INTERNAL(dut.u_lsu.u_ld.ag_active && dut.u_lsu.u_ld.ag_slot == 2'd0)),
      .ag_order_wait(`BV_TB_INTERNAL(dut.u_lsu.u_ld.ag_hazard)),
      .ag_desc_wait(`BV_TB_INTERNAL(!dut.u_lsu.u_ld.ag_room)),
      .ag_lrb_ready(`BV_TB_INTERNAL(dut.u_lsu.u_ld.lrb_alloc_ready)),
      .drain_work(`BV_TB_INTERNAL(dut.u_lsu.u_ld.u_drain.desc_valid)),
      .drain_beat(`BV_TB_INTERNAL(dut.u_lsu.u_ld.u_drain.beat_valid)),
      .drain_wr_pending(`BV_TB_INTERNAL(dut.u_lsu.u_ld.u_drain.wr_valid_q)),
      .drain_wr_allowed(`BV_TB_INTERNAL(dut.u_lsu.u_ld.u_drain.dr_wr_valid)),
      .drain_wr_grant(`BV_TB_INTERNAL(dut.u_lsu.u_ld.u_drain.dr_wr_grant)),
      .st_rd_work(`BV_TB_INTERNAL(dut.u_lsu.u_st.u_rd.walk_run || dut.u_lsu.u_st.u_rd.req_valid_q)),
      .st_rd_credit(`BV_TB_INTERNAL(dut.u_lsu.u_st.u_rd.rd_room || dut.u_lsu.u_st.u_rd.req_valid_q)),
      .st_rd_fire(`BV_TB_INTERNAL(dut.u_lsu.u_st.u_rd.rd_fire))
  );

  // Port rules around reset and the fence, reset ones from the second edge as in the core model.
  // The AXI trackers leave reset at the second edge that samples axi_rst_n high, so the
  // edges after the release see the ready outputs low up to the third and the valid
  // outputs low up to the fourth. xlt_req_valid has no gate on rst_n and falls with the
  // unit's synchronized reset, so it is low from the third edge that samples rst_n low.
  bit power_on_edge = 1;
  int unsigned axi_release_edges = 0;
  int unsigned unit_reset_edges = 0;
  always @(posedge clk) begin
    if (!axi_rst_n && !power_on_edge &&
        (axi_arvalid || axi_rready || axi_awvalid || axi_wvalid || axi_bready))
      tb_error("an AXI valid or ready output is high in bus reset");
    if (!axi_rst_n) axi_release_edges = 0;
    else if (axi_release_edges < 5) axi_release_edges++;
    if (axi_rst_n && axi_release_edges <= 3 && (axi_rready || axi_bready))
      tb_error($sformatf("axi_rready or axi_bready high at edge %0d after the bus reset ended",
                         axi_release_edges));
    if (axi_rst_n && axi_release_edges <= 4 && (axi_arvalid || axi_awvalid || axi_wvalid))
      tb_error($sformatf("an AXI valid output high at edge %0d after the bus reset ended",
                         axi_release_edges));
    if (rst_n) unit_reset_edges = 0;
    else if (unit_reset_edges < 3) unit_reset_edges++;
    if (unit_reset_edges == 3 && xlt_req_valid) tb_error("xlt_req_valid is high in reset");
    power_on_edge = 0;
    if (fence_valid && fence_ready && !u_mem.quiet_at_fence())
      tb_error("fence answered with AXI transactions outstanding");
    if (fence_valid && disp_req_valid) tb_error("testbench: request presented during a fence");
  end

  always @(posedge clk) if (u_core.ignore_writes && u_mem.quiet()) u_core.ignore_writes = 0;

  always @(posedge clk) begin
    if (trace) begin
      if (xlt_req_valid && xlt_req_ready)
        tb_note($sformatf("xlt req vpn %h store %0d", xlt_req_vpn, xlt_req_store));
      if (xlt_rsp_valid) tb_note($sformatf("xlt rsp ppn %h fault %0d", xlt_rsp_ppn, xlt_rsp_fault));
      if (axi_arvalid && axi_arready)
        tb_note($sformatf("ar id %0d addr %h len %0d", axi_arid, axi_araddr, axi_arlen));
      if (axi_rvalid && axi_rready)
        tb_note($sformatf("r id %0d resp %0d last %0d", axi_rid, axi_rresp, axi_rlast));
      if (axi_awvalid && axi_awready)
        tb_note($sformatf("aw addr %h len %0d", axi_awaddr, axi_awlen));
      if (axi_wvalid && axi_wready) tb_note($sformatf("w strb %h last %0d", axi_wstrb, axi_wlast));
      if (axi_bvalid && axi_bready) tb_note($sformatf("b resp %0d", axi_bresp));
      if (fence_valid && fence_ready) tb_note("fence done");
    end
  end

  // Watchdog: no port moves for too long while a program runs
  longint unsigned last_activity;
  int unsigned stall_limit = 20000;
  always @(posedge clk) begin
    if (disp_req_valid && disp_req_ready || disp_rsp_valid || cmpl_valid || axi_rvalid ||
        axi_bvalid || axi_wvalid || axi_arvalid || axi_awvalid || fence_ready || xlt_req_valid ||
        !u_core.running)
      last_activity = cycle;
    if (cycle - last_activity > stall_limit) begin
      tb_error($sformatf("watchdog: no progress for %0d cycles", stall_limit));
      finish_test();
    end
  end

  // Resets
  task automatic pulse_resets(bit unit, bit bus, int unsigned cycles);
    #($urandom_range(1, 20) * 0.1);
    if (unit) rst_n = 1'b0;
    if (bus) axi_rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.6;
    if (unit) rst_n = 1'b1;
    if (bus) axi_rst_n = 1'b1;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  string test_name;
  string stim_path;
  int unsigned seed;
  longint unsigned max_cycles;
  int unsigned error_limit;

  function automatic void print_figure(string name, real value, real target);
    $display("figure: %s = %0.2f (target %0.1f)", name, value, target);
  endfunction

  // A measured figure that has no target in the requirements
  function automatic void print_reported(string name, real value);
    $display("figure: %s = %0.2f (reported, no target)", name, value);
  endfunction

  task automatic finish_test();
    if (bv_tb_log::errors == 0) $display("PASS top/%s seed %0d cycles %0d", test_name, seed, cycle);
    else
      $display(
          "FAIL top/%s seed %0d cycles %0d errors %0d", test_name, seed, cycle, bv_tb_log::errors
      );
    $finish;
  endtask

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      tb_error($sformatf("test ran past %0d cycles", max_cycles));
      finish_test();
    end
  end

  `include "bv_tb_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if ($value$plusargs("error_limit=%d", error_limit)) bv_tb_log::limit = error_limit;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);

    // Power-on reset, both domains. The reset synchronizers start from random values and
    // pass the reset on only at the second edge, and until then the units run from their
    // random state, which the bound checkers would check. The testbench holds the
    // synchronized resets low over those edges instead. The netlist of the whole bv_top
    // has no checkers and keeps none of these names.
`ifndef BV_TB_GATE_WHOLE
    force dut.rst_core_n = 1'b0;
    force dut.rst_axi_n = 1'b0;
`endif
    #0.1;
    rst_n = 1'b0;
    axi_rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.1;
`ifndef BV_TB_GATE_WHOLE
    release dut.rst_core_n;
    release dut.rst_axi_n;
`endif
    repeat (3) @(posedge clk);
    #0.6;
    rst_n = 1'b1;
    axi_rst_n = 1'b1;
    u_core.unit_reset_state();
    u_core.dut_fflags = 0;
    u_core.dut_vxsat = 0;
    u_core.model_fflags = 0;
    u_core.model_vxsat = 0;

    run_test(test_name);
    finish_test();
  end

endmodule
