// bv_imul testbench: micro-op groups against an element-level model, with a
// behavioural register file and sequencer permissions
module tb_imul;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int MAX_UOPS = 16;
  localparam int PERF_UOPS = 64;
  localparam int GROUP_CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // Device under test
  logic seq_imul_valid;
  logic imul_ready;
  logic [BV_UOP_W-1:0] seq_alu_uop;
  logic [3:0] seq_alu_tag;
  logic [16*64-1:0] seq_rd_ok;
  logic [16*64-1:0] seq_wr_ok;
  logic [2:0] imul_rd_valid;
  logic [2:0] imul_rd_mask_en;
  logic [3*6-1:0] imul_rd_slice;
  logic [3*4-1:0] imul_rd_tag;
  logic [3*9-1:0] imul_rd_mask_idx;
  logic [2:0] vrf_rd_grant;
  logic [2:0] vrf_rd_valid;
  logic [3*256-1:0] vrf_rd_data;
  logic [3*32-1:0] vrf_rd_mask;
  logic imul_wr_valid;
  logic [5:0] imul_wr_slice;
  logic [3:0] imul_wr_tag;
  logic [255:0] imul_wr_data;
  logic [31:0] imul_wr_be;
  logic vrf_wr_grant;
  logic imul_rdb_valid;
  logic [3:0] imul_rdb_tag;
  logic [63:0] imul_rdb_slices;
  logic imul_wrb_valid;
  logic [3:0] imul_wrb_tag;
  logic [63:0] imul_wrb_slices;
  logic imul_cmp_valid;
  logic [3:0] imul_cmp_tag;
  logic imul_cmp_vxsat;

  bv_imul u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_imul_valid(seq_imul_valid),
      .imul_ready(imul_ready),
      .seq_alu_uop(seq_alu_uop),
      .seq_alu_tag(seq_alu_tag),
      .seq_rd_ok(seq_rd_ok),
      .seq_wr_ok(seq_wr_ok),
      .imul_rd_valid(imul_rd_valid),
      .imul_rd_mask_en(imul_rd_mask_en),
      .imul_rd_slice(imul_rd_slice),
      .imul_rd_tag(imul_rd_tag),
      .imul_rd_mask_idx(imul_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .imul_wr_valid(imul_wr_valid),
      .imul_wr_slice(imul_wr_slice),
      .imul_wr_tag(imul_wr_tag),
      .imul_wr_data(imul_wr_data),
      .imul_wr_be(imul_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .imul_rdb_valid(imul_rdb_valid),
      .imul_rdb_tag(imul_rdb_tag),
      .imul_rdb_slices(imul_rdb_slices),
      .imul_wrb_valid(imul_wrb_valid),
      .imul_wrb_tag(imul_wrb_tag),
      .imul_wrb_slices(imul_wrb_slices),
      .imul_cmp_valid(imul_cmp_valid),
      .imul_cmp_tag(imul_cmp_tag),
      .imul_cmp_vxsat(imul_cmp_vxsat)
  );

  // Group state
  logic [255:0] vrf[64];
  logic [255:0] expect_vrf[64];
  logic [BV_UOP_W-1:0] uops[PERF_UOPS];
  logic [63:0] uop_rdset[PERF_UOPS];
  logic [63:0] uop_wrset[PERF_UOPS];
  logic uop_vxsat[PERF_UOPS];
  string uop_text[PERF_UOPS];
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
  logic [63:0] rd_released[16];
  logic live_tag[16];
  int cycle;
  int first_write_cycle;
  int last_write_cycle;
  int writes;
  int launch_wait;

  // Permissions: the scoreboard rule, each bit then given after a random delay
  logic [63:0] rd_rule[16];
  logic [63:0] wr_rule[16];
  always_comb begin
    for (int t = 0; t < 16; t++) begin
      rd_rule[t] = live_tag[t] ? '1 : '0;
      wr_rule[t] = live_tag[t] ? '1 : '0;
      for (int o = 0; o < 16; o++) begin
        if (live_tag[o] && 4'(o - head_tag) < 4'(t - head_tag)) begin
          rd_rule[t] &= ~pend_wr[o];
          wr_rule[t] &= ~(pend_wr[o] | pend_rd[o]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < 16; t++) begin
      logic [63:0] coin_rd;
      logic [63:0] coin_wr;
      coin_rd = random_delays ? {$urandom, $urandom} & {$urandom, $urandom} : '1;
      coin_wr = random_delays ? {$urandom, $urandom} & {$urandom, $urandom} : '1;
      seq_rd_ok[t*64+:64] <= rd_rule[t] & (seq_rd_ok[t*64+:64] | coin_rd);
      seq_wr_ok[t*64+:64] <= wr_rule[t] & (seq_wr_ok[t*64+:64] | coin_wr);
    end
  end

  // Register file reads: one per bank a cycle, oldest first, other units take banks at random
  logic [7:0] bank_taken;
  logic [2:0] grant_coin;
  always_ff @(posedge clk) begin
    bank_taken <= random_delays ? 8'($urandom) & 8'($urandom) : 8'd0;
    grant_coin <= random_delays ? 3'($urandom) | 3'($urandom) : 3'b111;
  end

  always_comb begin
    logic [7:0] used;
    used = bank_taken;
    vrf_rd_grant = 3'd0;
    for (int age = 0; age < 16; age++) begin
      for (int q = 0; q < 3; q++) begin
        logic [2:0] bank;
        bank = imul_rd_slice[q*6+:3];
        if (imul_rd_valid[q] && 4'(imul_rd_tag[q*4+:4] - head_tag) == 4'(age) &&
            grant_coin[q] && !used[bank]) begin
          vrf_rd_grant[q] = 1'b1;
          used[bank] = 1'b1;
        end
      end
    end
  end

  logic [  2:0] rd_valid_d;
  logic [255:0] rd_data_d  [3];
  logic [ 31:0] rd_mask_d  [3];
  always_ff @(posedge clk) begin
    for (int q = 0; q < 3; q++) begin
      rd_valid_d[q] <= rst_n && vrf_rd_grant[q];
      rd_data_d[q] <= vrf[imul_rd_slice[q*6+:6]];
      rd_mask_d[q] <= imul_rd_mask_en[q] ? 32'({vrf[1], vrf[0]} >> imul_rd_mask_idx[q*9+:9]) :
          32'($urandom);
      vrf_rd_valid[q] <= rd_valid_d[q] && rst_n;
      vrf_rd_data[q*256+:256] <= rd_data_d[q];
      vrf_rd_mask[q*32+:32] <= rd_mask_d[q];
    end
  end

  // Register file write
  logic wr_coin;
  always_ff @(posedge clk) wr_coin <= random_delays ? ($urandom % 4 != 0) : 1'b1;
  assign vrf_wr_grant = imul_wr_valid && wr_coin;

  always_ff @(posedge clk) begin
    if (vrf_wr_grant) begin
      for (int b = 0; b < 32; b++) begin
        if (imul_wr_be[b]) vrf[imul_wr_slice][b*8+:8] <= imul_wr_data[b*8+:8];
      end
    end
  end

  // Sequencer bookkeeping and protocol checks
  initial cycle = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int q = 0; q < 3; q++) begin
        if (imul_rd_valid[q] && !seq_rd_ok[{imul_rd_tag[q*4+:4], imul_rd_slice[q*6+:6]}]) begin
          $display("ERROR %s: read without permission", group_name);
          group_errors++;
        end
        if (vrf_rd_grant[q] && (rd_released[imul_rd_tag[q*4+:4]][imul_rd_slice[q*6+:6]] ||
            (imul_rd_mask_en[q] && rd_released[imul_rd_tag[q*4+:4]][1:0] != 2'd0))) begin
          $display("ERROR %s: slice %0d read after its read broadcast", group_name,
                   imul_rd_slice[q*6+:6]);
          group_errors++;
        end
        if (vrf_rd_grant[q] && !uop_rdset[uop_of_tag[imul_rd_tag[q*4+:4]]][imul_rd_slice[q*6+:6]])
        begin
          $display("ERROR %s: read of slice %0d outside the read set", group_name,
                   imul_rd_slice[q*6+:6]);
          group_errors++;
        end
      end
      if (imul_wr_valid && !seq_wr_ok[{imul_wr_tag, imul_wr_slice}]) begin
        $display("ERROR %s: write without permission", group_name);
        group_errors++;
      end
      if (vrf_wr_grant) begin
        if (!uop_wrset[uop_of_tag[imul_wr_tag]][imul_wr_slice]) begin
          $display("ERROR %s: write of slice %0d outside the write set", group_name, imul_wr_slice);
          group_errors++;
        end
        if (writes == 0) first_write_cycle <= cycle;
        last_write_cycle <= cycle;
        writes <= writes + 1;
      end
      if (imul_rdb_valid) begin
        if ((imul_rdb_slices & ~pend_rd[imul_rdb_tag]) != 0) begin
          $display("ERROR %s: read broadcast of slices %h not pending for tag %0d", group_name,
                   imul_rdb_slices, imul_rdb_tag);
          group_errors++;
        end
        pend_rd[imul_rdb_tag] <= pend_rd[imul_rdb_tag] & ~imul_rdb_slices;
        rd_released[imul_rdb_tag] <= rd_released[imul_rdb_tag] | imul_rdb_slices;
      end
      if (imul_wrb_valid) begin
        if ((imul_wrb_slices & ~pend_wr[imul_wrb_tag]) != 0) begin
          $display("ERROR %s: write broadcast of slices %h not pending for tag %0d", group_name,
                   imul_wrb_slices, imul_wrb_tag);
          group_errors++;
        end
        pend_wr[imul_wrb_tag] <= pend_wr[imul_wrb_tag] & ~imul_wrb_slices;
      end
      if (imul_cmp_valid) begin
        int u;
        u = uop_of_tag[imul_cmp_tag];
        if (imul_cmp_tag != head_tag || !live_tag[imul_cmp_tag]) begin
          $display("ERROR %s: completion of tag %0d out of order (head %0d)", group_name,
                   imul_cmp_tag, head_tag);
          group_errors++;
        end else begin
          if (imul_cmp_vxsat != uop_vxsat[u]) begin
            $display("ERROR %s: uop %0d (%s) vxsat %b, expected %b", group_name, u, uop_text[u],
                     imul_cmp_vxsat, uop_vxsat[u]);
            group_errors++;
          end
          if (pend_rd[imul_cmp_tag] != 0 || pend_wr[imul_cmp_tag] != 0) begin
            $display("ERROR %s: uop %0d (%s) completed with reads %h writes %h not broadcast",
                     group_name, u, uop_text[u], pend_rd[imul_cmp_tag], pend_wr[imul_cmp_tag]);
            group_errors++;
          end
        end
        live_tag[imul_cmp_tag] <= 1'b0;
        pend_rd[imul_cmp_tag] <= '0;
        pend_wr[imul_cmp_tag] <= '0;
        head_tag <= head_tag + 4'd1;
        completed <= completed + 1;
      end
      if (seq_imul_valid && imul_ready) begin
        pend_rd[seq_alu_tag] <= uop_rdset[launched];
        pend_wr[seq_alu_tag] <= uop_wrset[launched];
        rd_released[seq_alu_tag] <= '0;
        live_tag[seq_alu_tag] <= 1'b1;
        uop_of_tag[seq_alu_tag] <= launched;
        launched <= launched + 1;
      end
    end
  end

  // Launch with random gaps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_imul_valid <= 1'b0;
      launch_wait <= 0;
    end else if (seq_imul_valid && !imul_ready) begin
      seq_imul_valid <= 1'b1;
    end else begin
      int next;
      int took;
      took = (seq_imul_valid && imul_ready) ? 1 : 0;
      next = launched + took;
      seq_imul_valid <= 1'b0;
      if (launch_wait > 0) begin
        launch_wait <= launch_wait - 1;
      end else if (next < n_uops && (live + took) < 16) begin
        seq_imul_valid <= 1'b1;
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

  `include "tb_imul_model.svh"

  // One group: reset, launch every micro-op, wait for the completions, compare.
  // With reset_after set, reset is asserted in mid-traffic and nothing is compared.
  task automatic run_group(input int reset_after);
    int start;
    bit cut;
    group_errors = 0;
    launched = 0;
    completed = 0;
    writes = 0;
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
      #1 rst_n = 1'b0;
      @(posedge clk);
      #1;
      if (imul_ready || imul_rd_valid != 0 || imul_wr_valid || imul_rdb_valid ||
          imul_wrb_valid || imul_cmp_valid) begin
        $display("ERROR %s: outputs active in reset", group_name);
        group_errors++;
      end
      @(posedge clk);
    end else begin
      repeat (4) @(posedge clk);
      if (completed != n_uops) begin
        $display("ERROR %s: watchdog, %0d of %0d micro-ops completed", group_name, completed,
                 n_uops);
        group_errors++;
      end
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
      for (int u = 0; u < n_uops && u < 20; u++) $display("  uop %0d: %s", u, uop_text[u]);
    end
  endtask

  task automatic finish_group();
    if (group_errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL imul/%s (%0d errors)", group_name, group_errors);
    end
  endtask

  // Long streams without stalls from the environment: vmul.vv at e32 m8 must
  // write a slice a cycle, and the divide rate is reported
  task automatic perf_group(input int op, input int sew, input int count, input real min_rate);
    real rate;
    fill_registers();
    n_uops = count;
    for (int u = 0; u < n_uops; u++) begin
      mop_t m;
      m = random_mop(op, sew, 3);
      m.vd = 8 + 8 * (u % 3);
      m.vs1 = 8 + 8 * ((u + 1) % 3);
      m.vs2 = 8 + 8 * ((u + 2) % 3);
      m.vm = 1'b1;
      m.scalar_en = 1'b0;
      m.vl = 512 >> sew;
      m.vstart = 0;
      apply(u, m);
    end
    expect_vrf_from_arch();
    group_name = $sformatf("perf_%s_e%0dm8", op_name(op), 8 << sew);
    random_delays = 1'b0;
    run_group(0);
    rate = real'(writes) / real'(last_write_cycle - first_write_cycle + 1);
    $display("imul: %s wrote %0d slices in %0d cycles, %.3f slices per cycle", group_name, writes,
             last_write_cycle - first_write_cycle + 1, rate);
    if (rate < min_rate) begin
      $display("ERROR %s: rate below %.2f slices per cycle", group_name, min_rate);
      group_errors++;
    end
    finish_group();
  endtask

  initial begin
    int groups;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("groups=%d", groups)) groups = 300;

    // Every op at every SEW, then random mixed groups with resets in mid-traffic
    for (int d = 0; d < directed_count(); d++) begin
      random_delays = 1'b1;
      if (build_directed(d)) begin
        run_group(0);
        finish_group();
      end
    end
    for (int g = 0; g < groups; g++) begin
      random_delays = (g % 8) != 7;
      build_random(g);
      run_group(0);
      finish_group();
      if (g % 25 == 24) begin
        build_random(g + 100000);
        group_name = $sformatf("reset_mid_%0d", g);
        run_group(10 + $urandom % 80);
        finish_group();
      end
    end
    perf_group(BV_IMUL_MUL, 2, PERF_UOPS, 0.9);
    perf_group(BV_IMUL_DIVU, 0, 4, 0.0);
    perf_group(BV_IMUL_DIVU, 3, 4, 0.0);

    // Corner counts over the run, each of which must have been reached
    group_errors = 0;
    group_name   = "corner_counts";
    $display("imul: %0d zero divisors, %0d divide overflows, %0d vsmul saturations checked",
             cov_div_zero, cov_div_overflow, cov_sat);
    if (cov_div_zero == 0 || cov_div_overflow == 0 || cov_sat == 0) group_errors++;
    finish_group();
    $display("imul: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1);
    $finish;
  end

  // Watchdog over the whole run
  initial begin
    #(64'd600_000_000);
    $display("FAIL imul/watchdog");
    $display("imul: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
