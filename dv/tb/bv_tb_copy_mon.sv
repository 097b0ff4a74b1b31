// Cycle accounting of a load/store stream, read from the unit's state without driving it
module bv_tb_copy_mon
  import bv_tb_pkg::*;
#(
    parameter int PIPE_OPS = 16,
    parameter int LRB_ENTRIES = 32
) (
    input logic                   clk,
    input logic                   axi_arvalid,
    input logic                   axi_arready,
    input logic                   axi_rvalid,
    input logic                   axi_rready,
    input logic                   axi_rlast,
    input logic                   axi_wvalid,
    input logic                   axi_wready,
    input logic [           31:0] axi_wstrb,
    input logic                   mem_read_busy,
    input logic [            7:0] tags_live,
    input logic [            7:0] tags_total,
    input logic                   mem_ld_valid,
    input logic                   mem_st_valid,
    input logic                   lsu_ld_ready,
    input logic                   lsu_st_ready,
    input logic [   PIPE_OPS-1:0] ld_ops,
    input logic [   PIPE_OPS-1:0] st_ops,
    input logic [LRB_ENTRIES-1:0] lrb_used,
    input logic                   ag_busy,
    input logic                   ag_issue,
    input logic                   ag_page_wait,
    input logic                   ag_order_wait,
    input logic                   ag_desc_wait,
    input logic                   ag_lrb_ready,
    input logic                   drain_work,
    input logic                   drain_beat,
    input logic                   drain_wr_pending,
    input logic                   drain_wr_allowed,
    input logic                   drain_wr_grant,
    input logic                   st_rd_work,
    input logic                   st_rd_credit,
    input logic                   st_rd_fire
);

  typedef enum int {
    CYCLES,
    TAG_SUM,
    TAG_FULL,
    LD_SUM,
    LD_FULL,
    ST_SUM,
    ST_FULL,
    LRB_SUM,
    LRB_FULL,
    READS_SUM,
    BEATS,
    IDLE_STALL,
    IDLE_BACKPRESSURE,
    IDLE_LATENCY,
    IDLE_EMPTY,
    WHY_LRB_FULL,
    WHY_ISSUING,
    WHY_PAGE,
    WHY_ORDER,
    WHY_AR,
    WHY_DESC,
    WHY_LD_PIPE_FULL,
    WHY_STORE_AHEAD,
    WHY_NO_TAG,
    WHY_NO_OP,
    WHY_LAUNCH,
    DRAIN_WRITE,
    DRAIN_PERMISSION,
    DRAIN_GRANT,
    DRAIN_DATA,
    DRAIN_IDLE,
    ST_READ,
    ST_CREDIT,
    ST_PERMISSION,
    COUNTERS
  } counter_e;

  longint unsigned total[COUNTERS];
  longint unsigned at_first_r[COUNTERS];
  longint unsigned at_last_r[COUNTERS];
  longint unsigned at_last_w[COUNTERS];
  bit on;
  bit seen_r;
  int unsigned reads_open;

  function automatic void start();
    foreach (total[k]) begin
      total[k] = 0;
      at_first_r[k] = 0;
      at_last_r[k] = 0;
      at_last_w[k] = 0;
    end
    seen_r = 0;
    on = 1;
  endfunction

  // Reads in flight, from the AXI handshakes
  always @(posedge clk) begin
    if (axi_arvalid && axi_arready) reads_open++;
    if (axi_rvalid && axi_rready && axi_rlast && reads_open != 0) reads_open--;
  end

  // Sampled between clock edges, when this cycle's state has settled and the
  // R and W handshakes of the next edge are known
  always @(negedge clk) begin
    if (on) begin
      automatic bit r_beat = axi_rvalid && axi_rready;
      automatic bit w_beat = axi_wvalid && axi_wready && axi_wstrb != 0;
      automatic int unsigned loads = $countones(ld_ops);
      automatic int unsigned stores = $countones(st_ops);
      automatic int unsigned entries = $countones(lrb_used);
      if (r_beat && !seen_r) begin
        at_first_r = total;
        seen_r = 1;
      end

      total[CYCLES]++;
      total[TAG_SUM] += tags_live;
      if (tags_live == tags_total) total[TAG_FULL]++;
      total[LD_SUM] += loads;
      if (loads == PIPE_OPS) total[LD_FULL]++;
      total[ST_SUM] += stores;
      if (stores == PIPE_OPS) total[ST_FULL]++;
      total[LRB_SUM] += entries;
      if (entries == LRB_ENTRIES) total[LRB_FULL]++;
      total[READS_SUM] += reads_open;

      // Read channel idle, and for a cycle with no read due, what held back the reads
      if (r_beat) total[BEATS]++;
      else if (axi_rvalid) total[IDLE_BACKPRESSURE]++;
      else if (mem_read_busy) total[IDLE_STALL]++;
      else begin
        if (reads_open != 0) total[IDLE_LATENCY]++;
        else total[IDLE_EMPTY]++;
        if (!ag_lrb_ready) total[WHY_LRB_FULL]++;
        else if (ag_issue) total[WHY_ISSUING]++;
        else if (ag_busy) begin
          if (ag_page_wait) total[WHY_PAGE]++;
          else if (ag_order_wait) total[WHY_ORDER]++;
          else if (ag_desc_wait) total[WHY_DESC]++;
          else total[WHY_AR]++;
        end else if (loads == PIPE_OPS) total[WHY_LD_PIPE_FULL]++;
        else if (mem_st_valid && !lsu_st_ready) total[WHY_STORE_AHEAD]++;
        else if (mem_ld_valid) total[WHY_LAUNCH]++;
        else if (tags_live == tags_total) total[WHY_NO_TAG]++;
        else total[WHY_NO_OP]++;
      end

      // Load drain and store data reader
      if (drain_wr_pending && drain_wr_allowed && drain_wr_grant) total[DRAIN_WRITE]++;
      else if (drain_wr_pending && !drain_wr_allowed) total[DRAIN_PERMISSION]++;
      else if (drain_wr_pending) total[DRAIN_GRANT]++;
      else if (drain_work && !drain_beat) total[DRAIN_DATA]++;
      else if (!drain_work) total[DRAIN_IDLE]++;
      if (st_rd_fire) total[ST_READ]++;
      else if (st_rd_work && !st_rd_credit) total[ST_CREDIT]++;
      else if (st_rd_work) total[ST_PERMISSION]++;

      if (r_beat) at_last_r = total;
      if (w_beat && seen_r) at_last_w = total;
    end
  end

  function automatic real share(longint unsigned part, longint unsigned whole);
    return whole == 0 ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  function automatic void report(string name);
    longint unsigned r[COUNTERS];
    longint unsigned o[COUNTERS];
    longint unsigned idle;
    longint unsigned no_due;
    foreach (r[k]) begin
      r[k] = at_last_r[k] - at_first_r[k];
      o[k] = at_last_w[k] - at_first_r[k];
    end
    on = 0;
    idle = r[CYCLES] - r[BEATS];
    no_due = r[IDLE_LATENCY] + r[IDLE_EMPTY];
    $display("accounting %s: %0d cycles from the first read beat to the last write beat", name,
             o[CYCLES]);
    $display("accounting %s: tags in use %0.1f of %0d on average, all in use %0.1f%%", name,
             real'(o[TAG_SUM]) / real'(o[CYCLES]), tags_total, share(o[TAG_FULL], o[CYCLES]));
    $display(
        "accounting %s: load pipe %0.1f of %0d ops, full %0.1f%%; store pipe %0.1f, full %0.1f%%",
        name, real'(o[LD_SUM]) / real'(o[CYCLES]), PIPE_OPS, share(o[LD_FULL], o[CYCLES]),
        real'(o[ST_SUM]) / real'(o[CYCLES]), share(o[ST_FULL], o[CYCLES]));
    $display("accounting %s: reorder buffer %0.1f of %0d entries, full %0.1f%%", name,
             real'(o[LRB_SUM]) / real'(o[CYCLES]), LRB_ENTRIES, share(o[LRB_FULL], o[CYCLES]));
    $display("accounting %s: reads in flight %0.1f on average over the %0d read cycles", name,
             real'(r[READS_SUM]) / real'(r[CYCLES]), r[CYCLES]);
    $display(
        "accounting %s: read channel %0d beats, %0d idle cycles: memory stall %0d, unit not ready %0d, no read due %0d (%0d with reads outstanding, %0d with none)",
        name, r[BEATS], idle, r[IDLE_STALL], r[IDLE_BACKPRESSURE], no_due, r[IDLE_LATENCY],
        r[IDLE_EMPTY]);
    $display(
        "accounting %s: no read due, load address generator: reorder buffer full %0d, issuing %0d, page slot %0d, older store %0d, drain descriptors %0d, AR not ready %0d",
        name, r[WHY_LRB_FULL], r[WHY_ISSUING], r[WHY_PAGE], r[WHY_ORDER], r[WHY_DESC], r[WHY_AR]);
    $display(
        "accounting %s: no read due, no load to generate: load pipe full %0d, store at the memory queue head %0d, load not launched %0d, all tags in use %0d, no memory op issued %0d",
        name, r[WHY_LD_PIPE_FULL], r[WHY_STORE_AHEAD], r[WHY_LAUNCH], r[WHY_NO_TAG], r[WHY_NO_OP]);
    $display(
        "accounting %s: load drain writes %0d, waits for write permission %0d, for a write grant %0d, for reorder buffer data %0d, idle %0d",
        name, o[DRAIN_WRITE], o[DRAIN_PERMISSION], o[DRAIN_GRANT], o[DRAIN_DATA], o[DRAIN_IDLE]);
    $display(
        "accounting %s: store data reads %0d, reader waits for queue room %0d, for read permission or grant %0d",
        name, o[ST_READ], o[ST_CREDIT], o[ST_PERMISSION]);
  endfunction

endmodule
