// AXI transaction trackers, reset by the bus-side reset only
//
// Every AXI request leaves through a two-entry queue per channel, so the pipes see a
// ready that comes from the queue count alone and never from the bus's ready. While
// the unit is in reset, or after it until every old transaction is finished, the
// trackers are stale: they send what is queued, complete every owed write burst with
// all strobes low, take and discard old responses, and hold off new requests, so a
// response is never matched to a request issued after the unit reset. Read beats and
// write responses reach the pipes through two register stages, and a bus-side reset
// clears everything here, so the pipes end their own outstanding reads and writes when
// axi_alive falls.
module bv_lsu_axi (
    clk,
    axi_rst_n,
    lsu_alive,
    ar_req_valid,
    ar_req_ready,
    ar_req_id,
    ar_req_addr,
    ar_req_len,
    r_out_valid,
    r_out_id,
    r_out_data,
    r_out_resp,
    aw_req_valid,
    aw_req_ready,
    aw_req_addr,
    aw_req_len,
    w_req_valid,
    w_req_ready,
    w_req_data,
    w_req_strb,
    b_out_valid,
    b_out_resp,
    axi_idle,
    axi_alive,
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
    axi_bresp
);

  `include "bv_defs.vh"
  `include "bv_lsu_defs.vh"

  input wire clk;
  input wire axi_rst_n;
  input wire lsu_alive;

  // read requests from the load pipe
  input wire ar_req_valid;
  output wire ar_req_ready;
  input wire [LSU_LRB_ID_W-1:0] ar_req_id;
  input wire [LSU_PA_W-1:0] ar_req_addr;
  input wire [BV_AXI_LEN_W-1:0] ar_req_len;
  output wire r_out_valid;
  output wire [LSU_LRB_ID_W-1:0] r_out_id;
  output wire [BV_SLICE_W-1:0] r_out_data;
  output wire [BV_AXI_RESP_W-1:0] r_out_resp;

  // writes from the store pipe
  input wire aw_req_valid;
  output wire aw_req_ready;
  input wire [LSU_PA_W-1:0] aw_req_addr;
  input wire [BV_AXI_LEN_W-1:0] aw_req_len;
  input wire w_req_valid;
  output wire w_req_ready;
  input wire [BV_SLICE_W-1:0] w_req_data;
  input wire [BV_SLICE_BYTES-1:0] w_req_strb;
  output wire b_out_valid;
  output wire [BV_AXI_RESP_W-1:0] b_out_resp;
  output wire axi_idle;
  output wire axi_alive;

  // AXI4 manager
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

  // One write ID, so the response ID carries nothing
  // verilator lint_off UNUSEDSIGNAL
  input wire [BV_AXI_WID_W-1:0] axi_bid;
  // verilator lint_on UNUSEDSIGNAL
  input wire [BV_AXI_RESP_W-1:0] axi_bresp;

  // Bus side alive. The bus outputs and the requests from the pipes wait for it.
  reg axi_alive_q;

  always @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      axi_alive_q <= 1'b0;
    end else begin
      axi_alive_q <= 1'b1;
    end
  end

  reg stale_q;
  reg [LSU_READS_CNT_W-1:0] reads_q;
  reg [LSU_WRITES_CNT_W-1:0] writes_q;

  // write bursts whose beats are owed
  reg [BV_AXI_LEN_W-1:0] owed_len_q[0:3];
  reg [1:0] owed_rd_q;
  reg [1:0] owed_wr_q;
  reg [2:0] owed_count_q;
  reg [BV_AXI_LEN_W-1:0] owed_beat_q;

  // Responses, registered twice before the unit sees them. axi_rst_n comes from a
  // synchronizer and asserts two edges after the bus's own reset, while the bus inputs
  // may change at any time in those two cycles. What the first stage catches then is
  // cleared with the second before a pipe can see it.
  reg r_valid_s1_q;
  reg [LSU_LRB_ID_W-1:0] r_id_s1_q;
  reg [BV_SLICE_W-1:0] r_data_s1_q;
  reg [BV_AXI_RESP_W-1:0] r_resp_s1_q;
  reg b_valid_s1_q;
  reg [BV_AXI_RESP_W-1:0] b_resp_s1_q;
  reg r_valid_s2_q;
  reg [LSU_LRB_ID_W-1:0] r_id_s2_q;
  reg [BV_SLICE_W-1:0] r_data_s2_q;
  reg [BV_AXI_RESP_W-1:0] r_resp_s2_q;
  reg b_valid_s2_q;
  reg [BV_AXI_RESP_W-1:0] b_resp_s2_q;

  // request queues
  wire [1:0] ar_count;
  wire [1:0] aw_count;
  wire [1:0] w_count;
  wire ar_head_valid;
  wire aw_head_valid;
  wire w_head_valid;

  wire stale = stale_q || !lsu_alive;
  wire ar_free = ar_count != 2'd2;
  wire aw_free = aw_count != 2'd2;
  wire w_free = w_count != 2'd2;
  wire ar_take = ar_req_valid && ar_req_ready;
  wire aw_take = aw_req_valid && aw_req_ready;
  wire w_take = w_req_valid && w_req_ready;
  wire owed_head_last = owed_beat_q == owed_len_q[owed_rd_q];
  wire flush_beat = stale && w_free && owed_count_q != 3'd0;
  wire w_load = w_take || flush_beat;
  wire r_take = axi_rvalid && axi_rready;
  wire r_done = r_take && axi_rlast;
  wire b_done = axi_bvalid && axi_bready;
  wire queues_empty = reads_q == {LSU_READS_CNT_W{1'b0}} &&
      writes_q == {LSU_WRITES_CNT_W{1'b0}} && owed_count_q == 3'd0 && !ar_head_valid &&
      !aw_head_valid && !w_head_valid;

  assign ar_req_ready = axi_alive_q && !stale && ar_free;
  assign aw_req_ready = axi_alive_q && !stale && aw_free && owed_count_q != 3'd4 &&
      writes_q != LSU_MAX_WRITES[LSU_WRITES_CNT_W-1:0];
  assign w_req_ready = axi_alive_q && !stale && w_free && owed_count_q != 3'd0;

  assign axi_alive = axi_alive_q;
  assign axi_rready = axi_alive_q;
  assign axi_bready = axi_alive_q;
  assign axi_arvalid = ar_head_valid && axi_alive_q;
  assign axi_awvalid = aw_head_valid && axi_alive_q;
  assign axi_wvalid = w_head_valid && axi_alive_q;

  // Burst fields are held at zero while their valid is low, because the queue entries
  // have no reset and these fields count as control outputs after a reset
  wire [LSU_LRB_ID_W-1:0] ar_head_id;
  wire [BV_AXI_LEN_W-1:0] ar_head_len;
  wire [BV_AXI_LEN_W-1:0] aw_head_len;
  wire w_head_last;

  assign axi_arid = axi_arvalid ? ar_head_id : {BV_AXI_RID_W{1'b0}};
  assign axi_arlen = axi_arvalid ? ar_head_len : {BV_AXI_LEN_W{1'b0}};
  assign axi_awlen = axi_awvalid ? aw_head_len : {BV_AXI_LEN_W{1'b0}};
  assign axi_wlast = axi_wvalid && w_head_last;
  assign r_out_valid = r_valid_s2_q;
  assign r_out_id = r_id_s2_q;
  assign r_out_data = r_data_s2_q;
  assign r_out_resp = r_resp_s2_q;
  assign b_out_valid = b_valid_s2_q;
  assign b_out_resp = b_resp_s2_q;

  assign axi_arsize = 3'd5;
  assign axi_arburst = 2'd1;
  assign axi_arcache = 4'b0011;
  assign axi_arprot = 3'b000;
  assign axi_awid = 1'b0;
  assign axi_awsize = 3'd5;
  assign axi_awburst = 2'd1;
  assign axi_awcache = 4'b0011;
  assign axi_awprot = 3'b000;

  assign axi_idle = queues_empty && !stale_q && !r_valid_s1_q && !r_valid_s2_q && !b_valid_s1_q &&
      !b_valid_s2_q;

  integer i;
  always @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      stale_q      <= 1'b0;
      reads_q      <= {LSU_READS_CNT_W{1'b0}};
      writes_q     <= {LSU_WRITES_CNT_W{1'b0}};
      owed_rd_q    <= 2'd0;
      owed_wr_q    <= 2'd0;
      owed_count_q <= 3'd0;
      owed_beat_q  <= {BV_AXI_LEN_W{1'b0}};
      r_valid_s1_q <= 1'b0;
      b_valid_s1_q <= 1'b0;
      r_valid_s2_q <= 1'b0;
      b_valid_s2_q <= 1'b0;
      for (i = 0; i < 4; i = i + 1) begin
        owed_len_q[i] <= {BV_AXI_LEN_W{1'b0}};
      end
    end else begin
      // stale until every old transaction is finished
      stale_q <= !lsu_alive || (stale_q && !queues_empty);

      // An old response is dropped here, so the stale flag travels with it. One still in
      // the first stage when the unit resets is dropped as it moves on.
      r_valid_s1_q <= r_take && !stale;
      b_valid_s1_q <= b_done && !stale;
      r_valid_s2_q <= r_valid_s1_q && !stale;
      b_valid_s2_q <= b_valid_s1_q && !stale;

      reads_q <= reads_q + {{(LSU_READS_CNT_W - 1) {1'b0}}, ar_take} -
          {{(LSU_READS_CNT_W - 1) {1'b0}}, r_done};

      if (aw_take) begin
        owed_len_q[owed_wr_q] <= aw_req_len;
        owed_wr_q <= owed_wr_q + 2'd1;
      end
      writes_q <= writes_q + {{(LSU_WRITES_CNT_W - 1) {1'b0}}, aw_take} -
          {{(LSU_WRITES_CNT_W - 1) {1'b0}}, b_done};

      // write data, from the store pipe or owed
      if (w_load) begin
        owed_beat_q <= owed_head_last ? {BV_AXI_LEN_W{1'b0}} : owed_beat_q + 1'b1;
        if (owed_head_last) begin
          owed_rd_q <= owed_rd_q + 2'd1;
        end
      end
      owed_count_q <= owed_count_q + {2'd0, aw_take} - {2'd0, w_load && owed_head_last};
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      r_id_s1_q   <= axi_rid;
      r_data_s1_q <= axi_rdata;
      r_resp_s1_q <= axi_rresp;
    end
    if (b_done) begin
      b_resp_s1_q <= axi_bresp;
    end
    if (r_valid_s1_q) begin
      r_id_s2_q   <= r_id_s1_q;
      r_data_s2_q <= r_data_s1_q;
      r_resp_s2_q <= r_resp_s1_q;
    end
    if (b_valid_s1_q) begin
      b_resp_s2_q <= b_resp_s1_q;
    end
  end

  bv_lsu_fifo #(
      .DEPTH(2),
      .WIDTH(LSU_LRB_ID_W + LSU_PA_W + BV_AXI_LEN_W)
  ) u_ar (
      .clk       (clk),
      .rst_n     (axi_rst_n),
      .flush     (1'b0),
      .push      (ar_take),
      .push_data ({ar_req_id, ar_req_addr, ar_req_len}),
      .pop       (axi_arvalid && axi_arready),
      .head_valid(ar_head_valid),
      .head_data ({ar_head_id, axi_araddr, ar_head_len}),
      .count     (ar_count)
  );

  bv_lsu_fifo #(
      .DEPTH(2),
      .WIDTH(LSU_PA_W + BV_AXI_LEN_W)
  ) u_aw (
      .clk       (clk),
      .rst_n     (axi_rst_n),
      .flush     (1'b0),
      .push      (aw_take),
      .push_data ({aw_req_addr, aw_req_len}),
      .pop       (axi_awvalid && axi_awready),
      .head_valid(aw_head_valid),
      .head_data ({axi_awaddr, aw_head_len}),
      .count     (aw_count)
  );

  // owed beats go out with all strobes low
  wire [BV_SLICE_W+BV_SLICE_BYTES:0] w_push_data = {
    w_take ? w_req_data : {BV_SLICE_W{1'b0}},
    w_take ? w_req_strb : {BV_SLICE_BYTES{1'b0}},
    owed_head_last
  };

  bv_lsu_fifo #(
      .DEPTH(2),
      .WIDTH(BV_SLICE_W + BV_SLICE_BYTES + 1)
  ) u_w (
      .clk       (clk),
      .rst_n     (axi_rst_n),
      .flush     (1'b0),
      .push      (w_load),
      .push_data (w_push_data),
      .pop       (axi_wvalid && axi_wready),
      .head_valid(w_head_valid),
      .head_data ({axi_wdata, axi_wstrb, w_head_last}),
      .count     (w_count)
  );

endmodule
