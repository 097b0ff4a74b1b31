// bv_ialu testbench: random micro-ops against an element-level model, with a
// behavioural register file and sequencer permissions
module tb_ialu;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int MAX_UOPS = 16;
  localparam int GROUP_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // Device under test
  logic seq_ialu_valid;
  logic ialu_ready;
  logic [BV_UOP_W-1:0] seq_alu_uop;
  logic [3:0] seq_alu_tag;
  logic [16*64-1:0] seq_rd_ok;
  logic [16*64-1:0] seq_wr_ok;
  logic [2:0] ialu_rd_valid;
  logic [2:0] ialu_rd_mask_en;
  logic [3*6-1:0] ialu_rd_slice;
  logic [3*4-1:0] ialu_rd_tag;
  logic [3*9-1:0] ialu_rd_mask_idx;
  logic [2:0] vrf_rd_grant;
  logic [2:0] vrf_rd_valid;
  logic [3*256-1:0] vrf_rd_data;
  logic [3*32-1:0] vrf_rd_mask;
  logic ialu_wr_valid;
  logic [5:0] ialu_wr_slice;
  logic [3:0] ialu_wr_tag;
  logic [255:0] ialu_wr_data;
  logic [31:0] ialu_wr_be;
  logic vrf_wr_grant;
  logic ialu_rdb_valid;
  logic [3:0] ialu_rdb_tag;
  logic [63:0] ialu_rdb_slices;
  logic ialu_wrb_valid;
  logic [3:0] ialu_wrb_tag;
  logic [63:0] ialu_wrb_slices;
  logic ialu_cmp_valid;
  logic [3:0] ialu_cmp_tag;
  logic ialu_cmp_vxsat;

  bv_ialu u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_ialu_valid(seq_ialu_valid),
      .ialu_ready(ialu_ready),
      .seq_alu_uop(seq_alu_uop),
      .seq_alu_tag(seq_alu_tag),
      .seq_rd_ok(seq_rd_ok),
      .seq_wr_ok(seq_wr_ok),
      .ialu_rd_valid(ialu_rd_valid),
      .ialu_rd_mask_en(ialu_rd_mask_en),
      .ialu_rd_slice(ialu_rd_slice),
      .ialu_rd_tag(ialu_rd_tag),
      .ialu_rd_mask_idx(ialu_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .ialu_wr_valid(ialu_wr_valid),
      .ialu_wr_slice(ialu_wr_slice),
      .ialu_wr_tag(ialu_wr_tag),
      .ialu_wr_data(ialu_wr_data),
      .ialu_wr_be(ialu_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .ialu_rdb_valid(ialu_rdb_valid),
      .ialu_rdb_tag(ialu_rdb_tag),
      .ialu_rdb_slices(ialu_rdb_slices),
      .ialu_wrb_valid(ialu_wrb_valid),
      .ialu_wrb_tag(ialu_wrb_tag),
      .ialu_wrb_slices(ialu_wrb_slices),
      .ialu_cmp_valid(ialu_cmp_valid),
      .ialu_cmp_tag(ialu_cmp_tag),
      .ialu_cmp_vxsat(ialu_cmp_vxsat)
  );

  // Group state
  logic [255:0] vrf[64];
  logic [255:0] expect_vrf[64];
  logic [BV_UOP_W-1:0] uops[MAX_UOPS];
  logic [63:0] uop_rdset[MAX_UOPS];
  logic [63:0] uop_wrset[MAX_UOPS];
  logic uop_vxsat[MAX_UOPS];
  string uop_text[MAX_UOPS];
  int n_uops;
  string group_name;

  int passed = 0;
  int failed = 0;
  int group_errors;
  bit random_delays;
  int launched;
  int completed;
  int uop_of_tag[16];
  logic [3:0] head_tag;
  int live;
  logic [63:0] pend_rd[16];
  logic [63:0] pend_wr[16];
  logic live_tag[16];
  int cycle;
  int first_launch_cycle;
  int last_cmp_cycle;
  int launch_wait;

  // Permissions: the scoreboard rule, then a random delay before the bit is given
  logic [63:0] rd_cond[16];
  logic [63:0] wr_cond[16];
  always_comb begin
    for (int t = 0; t < 16; t++) begin
      rd_cond[t] = '1;
      wr_cond[t] = '1;
      for (int o = 0; o < 16; o++) begin
        if (live_tag[o] && live_tag[t] && 4'(o - head_tag) < 4'(t - head_tag)) begin
          rd_cond[t] &= ~pend_wr[o];
          wr_cond[t] &= ~(pend_wr[o] | pend_rd[o]);
        end
      end
      if (!live_tag[t]) begin
        rd_cond[t] = '0;
        wr_cond[t] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < 16; t++) begin
      logic [63:0] rnd_rd;
      logic [63:0] rnd_wr;
      rnd_rd = random_delays ? {$urandom, $urandom} & {$urandom, $urandom} : '1;
      rnd_wr = random_delays ? {$urandom, $urandom} & {$urandom, $urandom} : '1;
      seq_rd_ok[t*64+:64] <= rd_cond[t] & (seq_rd_ok[t*64+:64] | rnd_rd);
      seq_wr_ok[t*64+:64] <= wr_cond[t] & (seq_wr_ok[t*64+:64] | rnd_wr);
    end
  end

  // Register file reads: one per bank a cycle, random stalls from other units
  logic [7:0] bank_blocked;
  logic [2:0] grant_coin;
  always_ff @(posedge clk) begin
    bank_blocked <= random_delays ? 8'($urandom) & 8'($urandom) : 8'd0;
    grant_coin   <= random_delays ? 3'($urandom) | 3'($urandom) : 3'b111;
  end

  always_comb begin
    logic [7:0] used;
    logic [3:0] age  [3];
    used = bank_blocked;
    vrf_rd_grant = 3'd0;
    for (int q = 0; q < 3; q++) age[q] = ialu_rd_tag[q*4+:4] - head_tag;
    for (int a = 0; a < 16; a++) begin
      for (int q = 0; q < 3; q++) begin
        if (ialu_rd_valid[q] && age[q] == 4'(a) && grant_coin[q] &&
            !used[ialu_rd_slice[q*6+:3]]) begin
          vrf_rd_grant[q] = 1'b1;
          used[ialu_rd_slice[q*6+:3]] = 1'b1;
        end
      end
    end
  end

  logic [  2:0] rd_v1;
  logic [255:0] rd_d1 [3];
  logic [ 31:0] rd_m1 [3];
  always_ff @(posedge clk) begin
    for (int q = 0; q < 3; q++) begin
      rd_v1[q] <= rst_n && vrf_rd_grant[q];
      rd_d1[q] <= vrf[ialu_rd_slice[q*6+:6]];
      rd_m1[q] <= ialu_rd_mask_en[q] ? 32'({vrf[1], vrf[0]} >> ialu_rd_mask_idx[q*9+:9]) : 32'($urandom);
      vrf_rd_valid[q] <= rd_v1[q] && rst_n;
      vrf_rd_data[q*256+:256] <= rd_d1[q];
      vrf_rd_mask[q*32+:32] <= rd_m1[q];
    end
  end

  // Register file write
  logic wr_coin;
  always_ff @(posedge clk) wr_coin <= random_delays ? ($urandom % 4 != 0) : 1'b1;
  assign vrf_wr_grant = ialu_wr_valid && wr_coin;

  always_ff @(posedge clk) begin
    if (vrf_wr_grant) begin
      for (int b = 0; b < 32; b++) begin
        if (ialu_wr_be[b]) vrf[ialu_wr_slice][b*8+:8] <= ialu_wr_data[b*8+:8];
      end
    end
  end

  // Sequencer bookkeeping and protocol checks
  initial cycle = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int q = 0; q < 3; q++) begin
        if (ialu_rd_valid[q] && !seq_rd_ok[{ialu_rd_tag[q*4+:4], ialu_rd_slice[q*6+:6]}]) begin
          $display("ERROR %s: read without permission", group_name);
          group_errors++;
        end
        if (vrf_rd_grant[q] && !uop_rdset[uop_of_tag[ialu_rd_tag[q*4+:4]]][ialu_rd_slice[q*6+:6]])
        begin
          $display("ERROR %s: read of slice %0d outside the read set", group_name,
                   ialu_rd_slice[q*6+:6]);
          group_errors++;
        end
      end
      if (ialu_wr_valid && !seq_wr_ok[{ialu_wr_tag, ialu_wr_slice}]) begin
        $display("ERROR %s: write without permission", group_name);
        group_errors++;
      end
      if (ialu_rdb_valid) begin
        if ((ialu_rdb_slices & ~pend_rd[ialu_rdb_tag]) != 0) begin
          $display("ERROR %s: read broadcast of slices %h not pending for tag %0d", group_name,
                   ialu_rdb_slices, ialu_rdb_tag);
          group_errors++;
        end
        pend_rd[ialu_rdb_tag] <= pend_rd[ialu_rdb_tag] & ~ialu_rdb_slices;
      end
      if (ialu_wrb_valid) begin
        if ((ialu_wrb_slices & ~pend_wr[ialu_wrb_tag]) != 0) begin
          $display("ERROR %s: write broadcast of slices %h not pending for tag %0d", group_name,
                   ialu_wrb_slices, ialu_wrb_tag);
          group_errors++;
        end
        pend_wr[ialu_wrb_tag] <= pend_wr[ialu_wrb_tag] & ~ialu_wrb_slices;
      end
      if (ialu_cmp_valid) begin
        int u;
        u = uop_of_tag[ialu_cmp_tag];
        if (ialu_cmp_tag != head_tag || !live_tag[ialu_cmp_tag]) begin
          $display("ERROR %s: completion of tag %0d out of order (head %0d)", group_name,
                   ialu_cmp_tag, head_tag);
          group_errors++;
        end else begin
          if (ialu_cmp_vxsat != uop_vxsat[u]) begin
            $display("ERROR %s: uop %0d (%s) vxsat %b, expected %b", group_name, u, uop_text[u],
                     ialu_cmp_vxsat, uop_vxsat[u]);
            group_errors++;
          end
          if (pend_rd[ialu_cmp_tag] != 0 || pend_wr[ialu_cmp_tag] != 0) begin
            $display("ERROR %s: uop %0d (%s) completed with reads %h writes %h not broadcast",
                     group_name, u, uop_text[u], pend_rd[ialu_cmp_tag], pend_wr[ialu_cmp_tag]);
            group_errors++;
          end
        end
        live_tag[ialu_cmp_tag] <= 1'b0;
        pend_rd[ialu_cmp_tag] <= '0;
        pend_wr[ialu_cmp_tag] <= '0;
        head_tag <= head_tag + 4'd1;
        completed <= completed + 1;
        last_cmp_cycle <= cycle;
      end
      if (seq_ialu_valid && ialu_ready) begin
        pend_rd[seq_alu_tag] <= uop_rdset[launched];
        pend_wr[seq_alu_tag] <= uop_wrset[launched];
        live_tag[seq_alu_tag] <= 1'b1;
        uop_of_tag[seq_alu_tag] <= launched;
        if (launched == 0) first_launch_cycle <= cycle;
        launched <= launched + 1;
      end
    end
  end

  // Launch with random gaps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_ialu_valid <= 1'b0;
      launch_wait <= 0;
    end else if (seq_ialu_valid && !ialu_ready) begin
      seq_ialu_valid <= 1'b1;
    end else begin
      int next;
      int took;
      took = (seq_ialu_valid && ialu_ready) ? 1 : 0;
      next = launched + took;
      seq_ialu_valid <= 1'b0;
      if (launch_wait > 0) begin
        launch_wait <= launch_wait - 1;
      end else if (next < n_uops && (live + took) < 16) begin
        seq_ialu_valid <= 1'b1;
        seq_alu_uop <= uops[next];
        seq_alu_tag <= 4'(head_tag + 4'(live + took));
        if (random_delays && $urandom % 3 == 0) launch_wait <= $urandom % 6;
      end
    end
  end

  always_comb begin
    live = 0;
    for (int t = 0; t < 16; t++) live += live_tag[t] ? 1 : 0;
  end

  `include "tb_ialu_model.svh"

  // One group: reset, launch every micro-op, wait for the completions, compare
  task automatic run_group(input bit check, input int reset_after);
    int start;
    bit cut;
    group_errors = 0;
    launched = 0;
    completed = 0;
    cut = 0;
    #1 rst_n = 1'b0;
    for (int t = 0; t < 16; t++) begin
      live_tag[t] = 1'b0;
      pend_rd[t]  = '0;
      pend_wr[t]  = '0;
    end
    head_tag = 4'($urandom % 16);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    start = cycle;
    while (completed < n_uops && cycle - start < GROUP_CYCLES) begin
      @(posedge clk);
      if (reset_after > 0 && cycle - start >= reset_after) begin
        cut = 1;
        break;
      end
    end
    if (cut) begin
      // Reset in mid-traffic: nothing to compare, the next group starts clean
      #1 rst_n = 1'b0;
      repeat (2) @(posedge clk);
      if (ialu_ready || ialu_rd_valid != 0 || ialu_wr_valid || ialu_cmp_valid) begin
        $display("ERROR %s: outputs active in reset", group_name);
        group_errors++;
      end
    end else begin
      repeat (4) @(posedge clk);
      if (completed < n_uops) begin
        $display("ERROR %s: watchdog, %0d of %0d micro-ops completed", group_name, completed,
                 n_uops);
        group_errors++;
      end
    end
    if (check && !cut) begin
      for (int s = 0; s < 64; s++) begin
        if (vrf[s] !== expect_vrf[s]) begin
          if (group_errors < 6) begin
            $display("ERROR %s: slice %0d\n  got    %h\n  expect %h", group_name, s, vrf[s],
                     expect_vrf[s]);
          end
          group_errors++;
        end
      end
    end
    if (group_errors != 0) begin
      for (int u = 0; u < n_uops; u++) $display("  uop %0d: %s", u, uop_text[u]);
    end
  endtask

  task automatic finish_group();
    if ($test$plusargs("progress")) $display("group %s done at cycle %0d", group_name, cycle);
    if (group_errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL ialu/%s (%0d errors)", group_name, group_errors);
    end
  endtask

  initial begin
    int groups;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("groups=%d", groups)) groups = 400;

    // Directed corners first, then random groups
    for (int d = 0; d < directed_count(); d++) begin
      random_delays = 1'b1;
      build_directed(d);
      run_group(1, 0);
      finish_group();
    end
    for (int g = 0; g < groups; g++) begin
      random_delays = (g % 8) != 7;
      build_random(g);
      run_group(1, 0);
      finish_group();
      if (g % 25 == 24) begin
        // Reset under traffic, then a group that must still run correctly
        build_random(g + 100000);
        group_name = $sformatf("reset_mid_%0d", g);
        run_group(0, 10 + $urandom % 60);
        finish_group();
      end
    end
    perf_group();
    $display("ialu: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1);
    $finish;
  end

  // Watchdog over the whole run
  initial begin
    #(64'd400_000_000);
    $display("FAIL ialu/watchdog");
    $display("ialu: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
