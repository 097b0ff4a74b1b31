// Sequencer checker, bound into every bv_seq

module bv_seq_chk #(
    parameter int NCMP  = 3,
    parameter int UOP_W = 330
) (
    clk,
    rst_n,
    disp_iss_valid,
    seq_iss_ready,
    disp_iss_uop,
    seq_iss_tag,
    seq_alu_valid,
    alu_ready,
    seq_alu_uop,
    seq_alu_tag,
    seq_ld_valid,
    seq_st_valid,
    lsu_ld_ready,
    lsu_st_ready,
    seq_mem_uop,
    seq_mem_tag,
    unit_cmp_valid,
    unit_cmp_tag,
    seq_head_tag,
    cmpl_valid,
    seq_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int TAGS = BV_NUM_TAGS;
  localparam int TAG_W = BV_TAG_W;
  localparam int COUNT_W = TAG_W + 1;
  localparam int DEPTH = 8;
  localparam int QIDX_W = $clog2(DEPTH);
  localparam int QCOUNT_W = QIDX_W + 1;
  localparam int ALU_UNITS = BV_NUM_ALU_UNITS;

  input logic clk;
  input logic rst_n;
  input logic disp_iss_valid;
  input logic seq_iss_ready;
  input logic [UOP_W-1:0] disp_iss_uop;
  input logic [TAG_W-1:0] seq_iss_tag;
  input logic [BV_NUM_ALU_UNITS-1:0] seq_alu_valid;
  input logic [BV_NUM_ALU_UNITS-1:0] alu_ready;
  input logic [UOP_W-1:0] seq_alu_uop;
  input logic [TAG_W-1:0] seq_alu_tag;
  input logic seq_ld_valid;
  input logic seq_st_valid;
  input logic lsu_ld_ready;
  input logic lsu_st_ready;
  input logic [UOP_W-1:0] seq_mem_uop;
  input logic [TAG_W-1:0] seq_mem_tag;
  input logic [NCMP-1:0] unit_cmp_valid;
  input logic [NCMP*TAG_W-1:0] unit_cmp_tag;
  input logic [TAG_W-1:0] seq_head_tag;
  input logic cmpl_valid;
  input logic seq_idle;

  // Shadow tag pool: live tags run from the head for count entries
  logic [TAG_W-1:0] chk_tail_q;
  logic [TAG_W-1:0] chk_head_q;
  logic [COUNT_W-1:0] chk_count_q;
  logic [TAGS-1:0] chk_done_q;
  logic [QCOUNT_W-1:0] alu_count_q;
  logic [QCOUNT_W-1:0] mem_count_q;
  logic [TAG_W-1:0] alu_tags_q[DEPTH];
  logic [TAG_W-1:0] mem_tags_q[DEPTH];
  logic [UOP_W-1:0] uop_q[TAGS];
  logic alu_hold_q;
  logic mem_hold_q;
  logic [ALU_UNITS-1:0] alu_valid_q;
  logic ld_valid_q;
  logic st_valid_q;
  logic [UOP_W-1:0] alu_uop_q;
  logic [UOP_W-1:0] mem_uop_q;
  logic exp_move_q;
  logic run_q;

  wire iss_fire = disp_iss_valid && seq_iss_ready;
  wire [BV_UNIT_W-1:0] iss_unit = disp_iss_uop[BV_UOP_UNIT_LSB+:BV_UNIT_W];
  wire iss_mem = iss_unit == BV_UNIT_LD || iss_unit == BV_UNIT_ST;
  wire alu_fire = |(seq_alu_valid & alu_ready);
  wire mem_fire = (seq_ld_valid && lsu_ld_ready) || (seq_st_valid && lsu_st_ready);
  wire head_moved = seq_head_tag != chk_head_q;

  // The head register moved at the last edge, so its old tag is already free here
  logic [TAGS-1:0] live;
  logic [TAGS-1:0] cur_done;
  logic [COUNT_W-1:0] cur_count;
  logic cmp_bad;

  always_comb begin
    cur_count = chk_count_q - COUNT_W'(head_moved);
    cur_done  = chk_done_q;
    if (head_moved) cur_done[chk_head_q] = 1'b0;
    for (int t = 0; t < TAGS; t++) begin
      logic [TAG_W-1:0] age;
      age = TAG_W'(t) - seq_head_tag;
      live[t] = {1'b0, age} < cur_count;
    end
    cmp_bad = 1'b0;
    for (int k = 0; k < NCMP; k++) begin
      if (unit_cmp_valid[k] && (!live[unit_cmp_tag[k*TAG_W+:TAG_W]] || cur_done[unit_cmp_tag[k*TAG_W+:TAG_W]])) begin
        cmp_bad = 1'b1;
      end
      for (int j = 0; j < k; j++) begin
        if (unit_cmp_valid[k] && unit_cmp_valid[j] && unit_cmp_tag[k*TAG_W+:TAG_W] == unit_cmp_tag[j*TAG_W+:TAG_W]) begin
          cmp_bad = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_tail_q  <= '0;
      chk_head_q  <= '0;
      chk_count_q <= '0;
      chk_done_q  <= '0;
      alu_count_q <= '0;
      mem_count_q <= '0;
      alu_hold_q  <= 1'b0;
      mem_hold_q  <= 1'b0;
      alu_valid_q <= '0;
      ld_valid_q  <= 1'b0;
      st_valid_q  <= 1'b0;
      exp_move_q  <= 1'b0;
      run_q       <= 1'b0;
    end else begin
      if (iss_fire) begin
        chk_tail_q <= chk_tail_q + 1'b1;
        uop_q[seq_iss_tag] <= disp_iss_uop;
      end
      for (int k = 0; k < NCMP; k++) begin
        if (unit_cmp_valid[k]) chk_done_q[unit_cmp_tag[k*TAG_W+:TAG_W]] <= 1'b1;
      end
      if (head_moved) begin
        chk_head_q <= seq_head_tag;
        chk_done_q[chk_head_q] <= 1'b0;
      end
      chk_count_q <= cur_count + COUNT_W'(iss_fire);
      exp_move_q  <= cur_count != '0 && cur_done[seq_head_tag];
      run_q       <= 1'b1;

      // Queue shadows
      if (alu_fire) begin
        for (int i = 0; i < DEPTH - 1; i++) alu_tags_q[i] <= alu_tags_q[i+1];
      end
      if (iss_fire && !iss_mem) alu_tags_q[QIDX_W'(alu_count_q-QCOUNT_W'(alu_fire))] <= seq_iss_tag;
      alu_count_q <= alu_count_q + QCOUNT_W'(iss_fire && !iss_mem) - QCOUNT_W'(alu_fire);
      if (mem_fire) begin
        for (int i = 0; i < DEPTH - 1; i++) mem_tags_q[i] <= mem_tags_q[i+1];
      end
      if (iss_fire && iss_mem) mem_tags_q[QIDX_W'(mem_count_q-QCOUNT_W'(mem_fire))] <= seq_iss_tag;
      mem_count_q <= mem_count_q + QCOUNT_W'(iss_fire && iss_mem) - QCOUNT_W'(mem_fire);

      alu_hold_q  <= |seq_alu_valid && !alu_fire;
      mem_hold_q  <= (seq_ld_valid || seq_st_valid) && !mem_fire;
      alu_valid_q <= seq_alu_valid;
      ld_valid_q  <= seq_ld_valid;
      st_valid_q  <= seq_st_valid;
      alu_uop_q   <= seq_alu_uop;
      mem_uop_q   <= seq_mem_uop;
    end
  end

  // A power-on reset reaches the flops at the first clock edge in simulation, because
  // the synchronizer output can start low with no falling edge, so the quiet checks
  // start at the second edge of a reset.
  reg chk_rst_seen_q;
  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) chk_rst_seen_q <= !rst_n;

  // Reset holds every valid and ready low
  seq_reset_quiet :
  assert property (@(posedge clk)
      rst_n || !chk_rst_seen_q || (!seq_iss_ready && seq_alu_valid == '0 && !seq_ld_valid && !seq_st_valid &&
      !cmpl_valid));

  // Tags allocated in order
  seq_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n) !iss_fire || seq_iss_tag == chk_tail_q);

  // Ready exactly when a tag is free and the target queue has room, from the second
  // cycle after reset
  seq_ready_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_iss_ready == (run_q && cur_count < COUNT_W'(TAGS) &&
      (iss_mem ? mem_count_q < QCOUNT_W'(DEPTH) : alu_count_q < QCOUNT_W'(DEPTH))));

  // Queues never overflow
  seq_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      alu_count_q <= QCOUNT_W'(DEPTH) && mem_count_q <= QCOUNT_W'(DEPTH) && chk_count_q <= COUNT_W'(TAGS));

  // Tags freed in order: the head steps over one completed live tag
  seq_reclaim_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !head_moved || (seq_head_tag == chk_head_q + 1'b1 && chk_count_q != '0 &&
      chk_done_q[chk_head_q]));

  // No tag lost: completions name live, not yet completed tags, once each
  seq_cmp_live :
  assert property (@(posedge clk) disable iff (!rst_n) !cmp_bad);

  // A completed head tag is reclaimed as soon as it is seen completed
  seq_reclaim_progress :
  assert property (@(posedge clk) disable iff (!rst_n) head_moved == exp_move_q);

  // Every reclaim is reported once on the completion channel
  seq_cmpl_once :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_valid == head_moved);

  // Launch: one unit at a time, the oldest queued micro-op of its queue, unchanged
  seq_alu_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(seq_alu_valid));

  seq_alu_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_alu_valid == '0 || (alu_count_q != '0 && seq_alu_tag == alu_tags_q[0] &&
      seq_alu_uop == uop_q[seq_alu_tag] && seq_alu_valid == ALU_UNITS'(1) << seq_alu_uop[BV_UOP_UNIT_LSB+:BV_UNIT_W]));

  seq_mem_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seq_ld_valid || seq_st_valid) || (mem_count_q != '0 && seq_mem_tag == mem_tags_q[0] &&
      seq_mem_uop == uop_q[seq_mem_tag] && !(seq_ld_valid && seq_st_valid) &&
      seq_ld_valid == (seq_mem_uop[BV_UOP_UNIT_LSB+:BV_UNIT_W] == BV_UNIT_LD)));

  seq_launch_eager :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alu_count_q == '0 || seq_alu_valid != '0) &&
      (mem_count_q == '0 || seq_ld_valid || seq_st_valid));

  // Launch payload holds until taken
  seq_alu_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !alu_hold_q || (seq_alu_valid == alu_valid_q && seq_alu_uop == alu_uop_q));

  seq_mem_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mem_hold_q || (seq_ld_valid == ld_valid_q && seq_st_valid == st_valid_q &&
      seq_mem_uop == mem_uop_q));

  // Idle exactly when nothing is live, queued or unreported
  seq_idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_idle == (cur_count == '0 && alu_count_q == '0 && mem_count_q == '0 && !cmpl_valid));

  seq_head_report :
  assert property (@(posedge clk) disable iff (!rst_n) seq_head_tag == chk_head_q || head_moved);

endmodule

bind bv_seq bv_seq_chk #(
    .NCMP (NCMP),
    .UOP_W(UOP_W)
) u_seq_chk (.*);
