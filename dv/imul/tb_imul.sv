// bv_imul testbench: micro-op groups against an element-level model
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
  logic [BV_TAG_W-1:0] seq_alu_tag;
  logic [3*BV_TAG_W-1:0] imul_rdp_tag;
  logic [3*64-1:0] seq_rdp_ok;
  logic [BV_TAG_W-1:0] imul_wrp_tag;
  logic [63:0] seq_wrp_ok;
  logic [2:0] imul_rd_valid;
  logic [2:0] imul_rd_mask_en;
  logic [3*6-1:0] imul_rd_slice;
  logic [3*BV_TAG_W-1:0] imul_rd_tag;
  logic [3*9-1:0] imul_rd_mask_idx;
  logic [2:0] vrf_rd_grant;
  logic [2:0] vrf_rd_valid;
  logic [3*256-1:0] vrf_rd_data;
  logic [3*32-1:0] vrf_rd_mask;
  logic imul_wr_valid;
  logic [5:0] imul_wr_slice;
  logic [BV_TAG_W-1:0] imul_wr_tag;
  logic [255:0] imul_wr_data;
  logic [31:0] imul_wr_be;
  logic vrf_wr_grant;
  logic imul_rdb_valid;
  logic [BV_TAG_W-1:0] imul_rdb_tag;
  logic [63:0] imul_rdb_slices;
  logic imul_wrb_valid;
  logic [BV_TAG_W-1:0] imul_wrb_tag;
  logic [63:0] imul_wrb_slices;
  logic imul_cmp_valid;
  logic [BV_TAG_W-1:0] imul_cmp_tag;
  logic imul_cmp_vxsat;

  bv_imul u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_imul_valid(seq_imul_valid),
      .imul_ready(imul_ready),
      .seq_alu_uop(seq_alu_uop),
      .seq_alu_tag(seq_alu_tag),
      .imul_rdp_tag(imul_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .imul_wrp_tag(imul_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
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
  int cycle;
  int first_write_cycle;
  int last_write_cycle;
  int writes;

  // Register file, sequencer and launch
  bv_tb_unit_env #(
      .TAGS(BV_NUM_TAGS),
      .NRD(3),
      .STAT_W(1),
      .MAX_UOPS(PERF_UOPS),
      .UOP_W(BV_UOP_W),
      .UNIT("imul")
  ) u_env (
      .clk(clk),
      .rst_n(rst_n),
      .launch_valid(seq_imul_valid),
      .launch_ready(imul_ready),
      .launch_uop(seq_alu_uop),
      .launch_tag(seq_alu_tag),
      .rdp_tag(imul_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .wrp_tag(imul_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
      .rd_valid(imul_rd_valid),
      .rd_mask_en(imul_rd_mask_en),
      .rd_slice(imul_rd_slice),
      .rd_tag(imul_rd_tag),
      .rd_mask_idx(imul_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .wr_valid(imul_wr_valid),
      .wr_slice(imul_wr_slice),
      .wr_tag(imul_wr_tag),
      .wr_data(imul_wr_data),
      .wr_be(imul_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .rdb_valid(imul_rdb_valid),
      .rdb_tag(imul_rdb_tag),
      .rdb_slices(imul_rdb_slices),
      .wrb_valid(imul_wrb_valid),
      .wrb_tag(imul_wrb_tag),
      .wrb_slices(imul_wrb_slices),
      .cmp_valid(imul_cmp_valid),
      .cmp_tag(imul_cmp_tag),
      .cmp_stat(imul_cmp_vxsat)
  );

  assign cycle = u_env.cycle;

  // Write rate
  always_ff @(posedge clk) begin
    if (rst_n && vrf_wr_grant) begin
      if (writes == 0) first_write_cycle <= cycle;
      last_write_cycle <= cycle;
      writes <= writes + 1;
    end
  end

  `include "tb_imul_model.svh"

  // One group: reset, launch every micro-op, wait for the completions, compare.
  // With reset_after set, reset is asserted in mid-traffic and nothing is compared.
  task automatic run_group(input int reset_after);
    int start;
    bit cut;
    group_errors = 0;
    writes = 0;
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
      group_errors += u_env.errors;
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
      group_errors += u_env.errors;
      if (u_env.completed != n_uops) begin
        $display("ERROR %s: watchdog, %0d of %0d micro-ops completed", group_name, u_env.completed,
                 n_uops);
        group_errors++;
      end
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
