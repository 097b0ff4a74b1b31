// Assertions on the ports of bv_lsu: AXI handshakes, nothing lost or duplicated,
// responses in order within each ID, probe answers and page queue order, resets
module bv_lsu_chk #(
    parameter int TAG_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic               axi_rst_n,
    input logic               xlt_rst_n,
    input logic               disp_prb_valid,
    input logic               lsu_prb_ready,
    input logic               lsu_ans_valid,
    input logic               seq_ld_valid,
    input logic               seq_st_valid,
    input logic               lsu_ld_ready,
    input logic               lsu_st_ready,
    input logic [  TAG_W-1:0] seq_mem_tag,
    input logic [        2:0] lsu_rd_valid,
    input logic [        2:0] vrf_rd_grant,
    input logic [        2:0] vrf_rd_valid,
    input logic               lsu_wr_valid,
    input logic [        1:0] lsu_rdb_valid,
    input logic               lsu_wrb_valid,
    input logic [        1:0] lsu_cmp_valid,
    input logic [2*TAG_W-1:0] lsu_cmp_tag,
    input logic               xlt_req_valid,
    input logic               xlt_req_ready,
    input logic               xlt_rsp_valid,
    input logic               axi_arvalid,
    input logic               axi_arready,
    input logic [        4:0] axi_arid,
    input logic [       55:0] axi_araddr,
    input logic [        7:0] axi_arlen,
    input logic               axi_rvalid,
    input logic               axi_rready,
    input logic [        4:0] axi_rid,
    input logic               axi_rlast,
    input logic               axi_awvalid,
    input logic               axi_awready,
    input logic [       55:0] axi_awaddr,
    input logic [        7:0] axi_awlen,
    input logic               axi_wvalid,
    input logic               axi_wready,
    input logic [      255:0] axi_wdata,
    input logic [       31:0] axi_wstrb,
    input logic               axi_wlast,
    input logic               axi_bvalid,
    input logic               axi_bready,
    input logic               fence_valid,
    input logic               fence_ready,
    input logic               buserr_valid,
    input logic               buserr_ready,
    input logic               lsu_idle,
    input logic               pageq_push,
    input logic [       70:0] pageq_push_data,
    input logic [        4:0] pageq_count,
    input logic               pageq_pop,
    input logic               aw_valid,
    input logic               aw_ready,
    input logic [        7:0] aw_len,
    input logic               b_valid,
    input logic [       15:0] st_wr_valid,
    input logic               bus_lost,
    input logic               ld_reads_open
);

  `include "bv_lsu_defs.vh"

  // Reads in flight per ID, writes in flight, burst lengths seen on AW and W
  logic [          31:0] rd_out_q;
  logic [           5:0] rd_ord_q;
  logic [           4:0] wr_out_q;
  int                    aw_lens      [$];
  int                    w_lens       [$];
  int                    w_beat_q;
  logic                  prb_open_q;
  logic [(1<<TAG_W)-1:0] tag_live_q;
  logic                  xlt_open_q;
  logic [           2:0] rd_inflight_q[3];
  logic [           4:0] wr_table_q;

  // A translation request stays open across a reset of the unit alone
  always_ff @(posedge clk or negedge xlt_rst_n) begin
    if (!xlt_rst_n) begin
      xlt_open_q <= 1'b0;
    end else if (xlt_req_valid && xlt_req_ready) begin
      xlt_open_q <= 1'b1;
    end else if (xlt_rsp_valid) begin
      xlt_open_q <= 1'b0;
    end
  end

  // Write data may go out before its address, so each burst's beat count is
  // matched with its AW length whichever comes first
  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      rd_out_q <= '0;
      rd_ord_q <= '0;
      wr_out_q <= '0;
      w_beat_q = 0;
      aw_lens.delete();
      w_lens.delete();
    end else begin
      if (axi_arvalid && axi_arready) rd_out_q[axi_arid] <= 1'b1;
      if (axi_rvalid && axi_rready && axi_rlast) rd_out_q[axi_rid] <= 1'b0;
      rd_ord_q <= rd_ord_q + 6'(axi_arvalid && axi_arready && axi_arid == LSU_ORD_ID) -
          6'(axi_rvalid && axi_rready && axi_rlast && axi_rid == LSU_ORD_ID);
      wr_out_q <= wr_out_q + 5'(axi_awvalid && axi_awready) - 5'(axi_bvalid && axi_bready);
      if (axi_wvalid && axi_wready) begin
        w_beat_q = w_beat_q + 1;
        if (axi_wlast) begin
          if (aw_lens.size() > 0) begin
            wlast_on_length : assert (aw_lens.pop_front() == w_beat_q);
          end else w_lens.push_back(w_beat_q);
          w_beat_q = 0;
        end
      end
      if (axi_awvalid && axi_awready) begin
        if (w_lens.size() > 0) begin
          wlast_before_address : assert (w_lens.pop_front() == int'(axi_awlen) + 1);
        end else aw_lens.push_back(int'(axi_awlen) + 1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_open_q <= 1'b0;
      tag_live_q <= '0;
      wr_table_q <= '0;
      for (int k = 0; k < 3; k++) begin
        rd_inflight_q[k] <= '0;
      end
    end else begin
      if (disp_prb_valid && lsu_prb_ready) prb_open_q <= 1'b1;
      else if (lsu_ans_valid) prb_open_q <= 1'b0;
      for (int p = 0; p < 2; p++) if (lsu_cmp_valid[p]) tag_live_q[lsu_cmp_tag[p*TAG_W+:TAG_W]] <= 1'b0;
      if ((seq_ld_valid && lsu_ld_ready) || (seq_st_valid && lsu_st_ready))
        tag_live_q[seq_mem_tag] <= 1'b1;
      // a bus reset retires the whole table
      if (bus_lost) wr_table_q <= '0;
      else wr_table_q <= wr_table_q + 5'(aw_valid && aw_ready) - 5'(b_valid);
      for (int k = 0; k < 3; k++)
      rd_inflight_q[k] <= rd_inflight_q[k] + 3'(lsu_rd_valid[k] && vrf_rd_grant[k]) -
          3'(vrf_rd_valid[k]);
    end
  end

  // AXI: valid held and payload stable until the handshake
  ar_stable :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
      axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      {axi_arid, axi_araddr, axi_arlen}
  ));
  aw_stable :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
      axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      {axi_awaddr, axi_awlen}
  ));
  w_stable :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
      axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ));

  // AXI: no ID but the ordered one reused while in flight, at most 32 reads on it,
  // every response belongs to a request
  ar_id_free :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
      axi_arvalid && axi_arready && axi_arid != LSU_ORD_ID |-> !rd_out_q[axi_arid]);
  ar_ord_bound :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
      axi_arvalid && axi_arready && axi_arid == LSU_ORD_ID |-> rd_ord_q < 6'd32);
  r_known :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
      axi_rvalid && axi_rready |-> (axi_rid == LSU_ORD_ID ? rd_ord_q != 6'd0 : rd_out_q[axi_rid]));
  b_known :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
      axi_bvalid && axi_bready |-> wr_out_q != 5'd0 || (axi_awvalid && axi_awready));
  writes_bounded :
  assert property (@(posedge clk) disable iff (!axi_rst_n) wr_out_q <= 5'd16);

  // Write table: one entry per accepted write until its response
  write_table_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(st_wr_valid) == wr_table_q);
  write_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> st_wr_valid != 16'd0);
  read_burst_in_page :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
      axi_arvalid |-> axi_araddr[4:0] == 5'd0 && axi_arlen <= 8'd3 &&
      {1'b0, axi_araddr[11:5]} + {1'b0, axi_arlen[6:0]} < 8'd128);
  write_burst_in_page :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
      axi_awvalid |-> axi_awaddr[4:0] == 5'd0 && axi_awlen <= 8'd7 &&
      {1'b0, axi_awaddr[11:5]} + {1'b0, axi_awlen[6:0]} < 8'd128);
  // Probe: one answer per request, in order; the answer follows the last page
  probe_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_prb_valid && lsu_prb_ready |-> !prb_open_q);
  answer_known :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_ans_valid |-> prb_open_q);
  answer_after_last_page :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_ans_valid |-> $past(
      pageq_push && pageq_push_data[0]
  ));
  last_page_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      pageq_push && pageq_push_data[0] |=> lsu_ans_valid);
  pageq_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      pageq_push && !pageq_pop |-> pageq_count != 5'd16);
  pageq_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) pageq_pop |-> pageq_count != 5'd0);

  // Micro-ops: launched once, completed once
  launch_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_ld_valid && lsu_ld_ready) || (seq_st_valid && lsu_st_ready) |->
      !tag_live_q[seq_mem_tag]);
  load_completion_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_cmp_valid[0] |-> tag_live_q[lsu_cmp_tag[0+:TAG_W]]);
  store_completion_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_cmp_valid[1] |-> tag_live_q[lsu_cmp_tag[TAG_W+:TAG_W]]);
  two_completions_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      &lsu_cmp_valid |-> lsu_cmp_tag[0+:TAG_W] != lsu_cmp_tag[TAG_W+:TAG_W]);

  // Translation: one request at a time, also across a reset of the unit alone, every
  // answer expected, and never idle while one is owed
  xlt_one :
  assert property (@(posedge clk) disable iff (!rst_n || !xlt_rst_n)
      xlt_req_valid && xlt_req_ready |-> !xlt_open_q);
  xlt_known :
  assert property (@(posedge clk) disable iff (!rst_n || !xlt_rst_n) xlt_rsp_valid |-> xlt_open_q);
  xlt_owed_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !xlt_rst_n) xlt_open_q |-> !lsu_idle);

  // Register file reads: data only for granted requests
  for (genvar k = 0; k < 3; k++) begin : g_rd
    rd_data_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        vrf_rd_valid[k] |-> rd_inflight_q[k] != 3'd0);
  end

  // A power-on reset reaches the flops at the first clock edge in simulation, because
  // the synchronizer output can start low with no falling edge, so the quiet checks
  // start at the second edge of a reset.
  reg chk_rst_seen_q;
  reg chk_axi_rst_seen_q;
  initial chk_rst_seen_q = 1'b0;
  initial chk_axi_rst_seen_q = 1'b0;
  always @(posedge clk) chk_rst_seen_q <= !rst_n;
  always @(posedge clk) chk_axi_rst_seen_q <= !axi_rst_n;

  // Reset: no valid or ready output while the logic behind it is in reset
  quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n && chk_rst_seen_q |-> !(lsu_prb_ready || lsu_ans_valid || lsu_ld_ready || lsu_st_ready ||
      |lsu_rd_valid || lsu_wr_valid || |lsu_rdb_valid || lsu_wrb_valid || |lsu_cmp_valid ||
      xlt_req_valid || fence_ready || buserr_valid));
  axi_quiet_in_reset :
  assert property (@(posedge clk)
      !axi_rst_n && chk_axi_rst_seen_q |-> !(axi_arvalid || axi_awvalid || axi_wvalid || axi_rready || axi_bready));

  // Fence: one acknowledge per request
  fence_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fence_ready |-> fence_valid);
  fence_once :
  assert property (@(posedge clk) disable iff (!rst_n) fence_ready |=> !fence_ready);

  // W beats only for bursts taken since the last bus reset, each burst exactly as
  // long as its address says
  int aw_owed_q[$];

  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      aw_owed_q.delete();
    end else begin
      if (axi_wvalid && axi_wready) begin
        w_after_address : assert (aw_owed_q.size() != 0 && axi_wlast == (aw_owed_q[0] == 1));
        if (aw_owed_q.size() != 0) begin
          if (aw_owed_q[0] == 1) void'(aw_owed_q.pop_front());
          else aw_owed_q[0] = aw_owed_q[0] - 1;
        end
      end
      if (aw_valid && aw_ready) aw_owed_q.push_back(int'(aw_len) + 1);
    end
  end

  // A bus reset that loses transactions is reported two edges later
  bus_reset_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      bus_lost && (ld_reads_open || st_wr_valid != 16'd0) |=> ##1 buserr_valid);

  // Bus error report held until taken
  buserr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      buserr_valid && !buserr_ready |=> buserr_valid);

endmodule

bind bv_lsu bv_lsu_chk #(
    .TAG_W(TAG_W)
) u_lsu_chk (.*);
