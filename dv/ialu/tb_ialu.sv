// bv_ialu testbench: random micro-ops against an element-level model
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
  logic [BV_TAG_W-1:0] seq_alu_tag;
  logic [3*BV_TAG_W-1:0] ialu_rdp_tag;
  logic [3*64-1:0] seq_rdp_ok;
  logic [BV_TAG_W-1:0] ialu_wrp_tag;
  logic [63:0] seq_wrp_ok;
  logic [2:0] ialu_rd_valid;
  logic [2:0] ialu_rd_mask_en;
  logic [3*6-1:0] ialu_rd_slice;
  logic [3*BV_TAG_W-1:0] ialu_rd_tag;
  logic [3*9-1:0] ialu_rd_mask_idx;
  logic [2:0] vrf_rd_grant;
  logic [2:0] vrf_rd_valid;
  logic [3*256-1:0] vrf_rd_data;
  logic [3*32-1:0] vrf_rd_mask;
  logic ialu_wr_valid;
  logic [5:0] ialu_wr_slice;
  logic [BV_TAG_W-1:0] ialu_wr_tag;
  logic [255:0] ialu_wr_data;
  logic [31:0] ialu_wr_be;
  logic vrf_wr_grant;
  logic ialu_rdb_valid;
  logic [BV_TAG_W-1:0] ialu_rdb_tag;
  logic [63:0] ialu_rdb_slices;
  logic ialu_wrb_valid;
  logic [BV_TAG_W-1:0] ialu_wrb_tag;
  logic [63:0] ialu_wrb_slices;
  logic ialu_cmp_valid;
  logic [BV_TAG_W-1:0] ialu_cmp_tag;
  logic ialu_cmp_vxsat;

  bv_ialu u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_ialu_valid(seq_ialu_valid),
      .ialu_ready(ialu_ready),
      .seq_alu_uop(seq_alu_uop),
      .seq_alu_tag(seq_alu_tag),
      .ialu_rdp_tag(ialu_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .ialu_wrp_tag(ialu_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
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
  int cycle;
  int first_launch_cycle;
  int last_cmp_cycle;

  // Register file, sequencer and launch
  bv_tb_unit_env #(
      .TAGS(BV_NUM_TAGS),
      .NRD(3),
      .STAT_W(1),
      .MAX_UOPS(MAX_UOPS),
      .UOP_W(BV_UOP_W),
      .UNIT("ialu")
  ) u_env (
      .clk(clk),
      .rst_n(rst_n),
      .launch_valid(seq_ialu_valid),
      .launch_ready(ialu_ready),
      .launch_uop(seq_alu_uop),
      .launch_tag(seq_alu_tag),
      .rdp_tag(ialu_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .wrp_tag(ialu_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
      .rd_valid(ialu_rd_valid),
      .rd_mask_en(ialu_rd_mask_en),
      .rd_slice(ialu_rd_slice),
      .rd_tag(ialu_rd_tag),
      .rd_mask_idx(ialu_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .wr_valid(ialu_wr_valid),
      .wr_slice(ialu_wr_slice),
      .wr_tag(ialu_wr_tag),
      .wr_data(ialu_wr_data),
      .wr_be(ialu_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .rdb_valid(ialu_rdb_valid),
      .rdb_tag(ialu_rdb_tag),
      .rdb_slices(ialu_rdb_slices),
      .wrb_valid(ialu_wrb_valid),
      .wrb_tag(ialu_wrb_tag),
      .wrb_slices(ialu_wrb_slices),
      .cmp_valid(ialu_cmp_valid),
      .cmp_tag(ialu_cmp_tag),
      .cmp_stat(ialu_cmp_vxsat)
  );

  assign cycle = u_env.cycle;

  `include "tb_ialu_model.svh"

  // One group: reset, launch every micro-op, wait for the completions, compare
  task automatic run_group(input bit check, input int reset_after);
    int start;
    bit cut;
    group_errors = 0;
    cut = 0;
    #1 rst_n = 1'b0;
    u_env.begin_group();
    u_env.group_name = group_name;
    u_env.random_delays = random_delays;
    u_env.n_uops = n_uops;
    for (int s = 0; s < 64; s++) u_env.vrf[s] = vrf[s];
    for (int u = 0; u < n_uops; u++) begin
      u_env.uops[u] = uops[u];
      u_env.uop_rdset[u] = uop_rdset[u];
      u_env.uop_wrset[u] = uop_wrset[u];
      u_env.uop_stat[u] = uop_vxsat[u];
      u_env.uop_text[u] = uop_text[u];
    end
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    start = cycle;
    while (u_env.completed < n_uops && cycle - start < GROUP_CYCLES) begin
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
      if (u_env.completed < n_uops) begin
        $display("ERROR %s: watchdog, %0d of %0d micro-ops completed", group_name, u_env.completed,
                 n_uops);
        group_errors++;
      end
    end
    group_errors += u_env.errors;
    first_launch_cycle = u_env.first_launch_cycle;
    last_cmp_cycle = u_env.last_cmp_cycle;
    if (check && !cut) begin
      for (int s = 0; s < 64; s++) begin
        if (u_env.vrf[s] !== expect_vrf[s]) begin
          if (group_errors < 6) begin
            $display("ERROR %s: slice %0d\n  got    %h\n  expect %h", group_name, s, u_env.vrf[s],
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
