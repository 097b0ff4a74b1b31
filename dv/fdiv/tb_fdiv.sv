// bv_fdiv testbench: vectors from the softfloat model against the unit
module tb_fdiv;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int MAX_UOPS = 16;
  localparam int GROUP_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // Device under test
  logic seq_fdiv_valid;
  logic fdiv_ready;
  logic [BV_UOP_W-1:0] seq_alu_uop;
  logic [BV_TAG_W-1:0] seq_alu_tag;
  logic [2*BV_TAG_W-1:0] fdiv_rdp_tag;
  logic [2*64-1:0] seq_rdp_ok;
  logic [BV_TAG_W-1:0] fdiv_wrp_tag;
  logic [63:0] seq_wrp_ok;
  logic [1:0] fdiv_rd_valid;
  logic [1:0] fdiv_rd_mask_en;
  logic [2*6-1:0] fdiv_rd_slice;
  logic [2*BV_TAG_W-1:0] fdiv_rd_tag;
  logic [2*9-1:0] fdiv_rd_mask_idx;
  logic [1:0] vrf_rd_grant;
  logic [1:0] vrf_rd_valid;
  logic [2*256-1:0] vrf_rd_data;
  logic [2*32-1:0] vrf_rd_mask;
  logic fdiv_wr_valid;
  logic [5:0] fdiv_wr_slice;
  logic [BV_TAG_W-1:0] fdiv_wr_tag;
  logic [255:0] fdiv_wr_data;
  logic [31:0] fdiv_wr_be;
  logic vrf_wr_grant;
  logic fdiv_rdb_valid;
  logic [BV_TAG_W-1:0] fdiv_rdb_tag;
  logic [63:0] fdiv_rdb_slices;
  logic fdiv_wrb_valid;
  logic [BV_TAG_W-1:0] fdiv_wrb_tag;
  logic [63:0] fdiv_wrb_slices;
  logic fdiv_cmp_valid;
  logic [BV_TAG_W-1:0] fdiv_cmp_tag;
  logic [4:0] fdiv_cmp_fflags;

  bv_fdiv u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_fdiv_valid(seq_fdiv_valid),
      .fdiv_ready(fdiv_ready),
      .seq_alu_uop(seq_alu_uop),
      .seq_alu_tag(seq_alu_tag),
      .fdiv_rdp_tag(fdiv_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .fdiv_wrp_tag(fdiv_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
      .fdiv_rd_valid(fdiv_rd_valid),
      .fdiv_rd_mask_en(fdiv_rd_mask_en),
      .fdiv_rd_slice(fdiv_rd_slice),
      .fdiv_rd_tag(fdiv_rd_tag),
      .fdiv_rd_mask_idx(fdiv_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .fdiv_wr_valid(fdiv_wr_valid),
      .fdiv_wr_slice(fdiv_wr_slice),
      .fdiv_wr_tag(fdiv_wr_tag),
      .fdiv_wr_data(fdiv_wr_data),
      .fdiv_wr_be(fdiv_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .fdiv_rdb_valid(fdiv_rdb_valid),
      .fdiv_rdb_tag(fdiv_rdb_tag),
      .fdiv_rdb_slices(fdiv_rdb_slices),
      .fdiv_wrb_valid(fdiv_wrb_valid),
      .fdiv_wrb_tag(fdiv_wrb_tag),
      .fdiv_wrb_slices(fdiv_wrb_slices),
      .fdiv_cmp_valid(fdiv_cmp_valid),
      .fdiv_cmp_tag(fdiv_cmp_tag),
      .fdiv_cmp_fflags(fdiv_cmp_fflags)
  );

  // Group contents
  logic [255:0] vrf[64];
  logic [255:0] expect_vrf[64];
  logic [BV_UOP_W-1:0] uops[MAX_UOPS];
  logic [63:0] uop_rdset[MAX_UOPS];
  logic [63:0] uop_wrset[MAX_UOPS];
  logic [4:0] uop_flags[MAX_UOPS];
  string uop_text[MAX_UOPS];
  int n_uops;
  string group_name;

  // Test state
  int passed = 0;
  int failed = 0;
  int group_errors;
  int cycle;

  // Register file, sequencer and launch
  bv_tb_unit_env #(
      .TAGS(BV_NUM_TAGS),
      .NRD(2),
      .STAT_W(BV_FFLAGS_W),
      .MAX_UOPS(MAX_UOPS),
      .UOP_W(BV_UOP_W),
      .UNIT("fdiv")
  ) u_env (
      .clk(clk),
      .rst_n(rst_n),
      .launch_valid(seq_fdiv_valid),
      .launch_ready(fdiv_ready),
      .launch_uop(seq_alu_uop),
      .launch_tag(seq_alu_tag),
      .rdp_tag(fdiv_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .wrp_tag(fdiv_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
      .rd_valid(fdiv_rd_valid),
      .rd_mask_en(fdiv_rd_mask_en),
      .rd_slice(fdiv_rd_slice),
      .rd_tag(fdiv_rd_tag),
      .rd_mask_idx(fdiv_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .wr_valid(fdiv_wr_valid),
      .wr_slice(fdiv_wr_slice),
      .wr_tag(fdiv_wr_tag),
      .wr_data(fdiv_wr_data),
      .wr_be(fdiv_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .rdb_valid(fdiv_rdb_valid),
      .rdb_tag(fdiv_rdb_tag),
      .rdb_slices(fdiv_rdb_slices),
      .wrb_valid(fdiv_wrb_valid),
      .wrb_tag(fdiv_wrb_tag),
      .wrb_slices(fdiv_wrb_slices),
      .cmp_valid(fdiv_cmp_valid),
      .cmp_tag(fdiv_cmp_tag),
      .cmp_stat(fdiv_cmp_fflags)
  );

  assign cycle = u_env.cycle;

  // Vector file
  int fd;
  string line;

  task automatic read_group(output bit got);
    int op, sew, vd, vs1, vs2, vm, vs1en, scen, vl, vstart, frm, flags;
    logic [63:0] scalar, rdset, wrset;
    int s;
    logic [255:0] value;
    got = 0;
    n_uops = 0;
    while (!$feof(
        fd
    )) begin
      void'($fgets(line, fd));
      if (line.len() < 1 || line[0] == "#") continue;
      if (line[0] == "G") begin
        void'($sscanf(line, "G %s", group_name));
        got = 1;
      end else if (line[0] == "R") begin
        void'($sscanf(line, "R %d %h", s, value));
        vrf[s] = value;
      end else if (line[0] == "E") begin
        void'($sscanf(line, "E %d %h", s, value));
        expect_vrf[s] = value;
      end else if (line[0] == "U") begin
        logic [BV_UOP_W-1:0] u;
        void'($sscanf(
            line,
            "U %d %d %d %d %d %d %d %d %d %d %d %h %h %h %d",
            op,
            sew,
            vd,
            vs1,
            vs2,
            vm,
            vs1en,
            scen,
            vl,
            vstart,
            frm,
            scalar,
            rdset,
            wrset,
            flags
        ));
        u = '0;
        u[BV_UOP_UNIT_LSB+:BV_UNIT_W] = BV_UNIT_FDIV;
        u[BV_UOP_OP_LSB+:BV_UOP_OP_W] = 6'(op);
        u[BV_UOP_SEW_LSB+:BV_SEW_W] = 2'(sew);
        u[BV_UOP_VD_LSB+:5] = 5'(vd);
        u[BV_UOP_VS1_LSB+:5] = 5'(vs1);
        u[BV_UOP_VS2_LSB+:5] = 5'(vs2);
        u[BV_UOP_VM_BIT] = 1'(vm);
        u[BV_UOP_VS1_EN_BIT] = 1'(vs1en);
        u[BV_UOP_VS2_EN_BIT] = 1'b1;
        u[BV_UOP_VD_WR_BIT] = 1'b1;
        u[BV_UOP_SCALAR_EN_BIT] = 1'(scen);
        u[BV_UOP_VL_LSB+:BV_VL_W] = 10'(vl);
        u[BV_UOP_VSTART_LSB+:BV_VSTART_W] = 9'(vstart);
        u[BV_UOP_FRM_LSB+:BV_RM_W] = 3'(frm);
        u[BV_UOP_SCALAR_LSB+:64] = scalar;
        u[BV_UOP_RDSET_LSB+:64] = rdset;
        u[BV_UOP_WRSET_LSB+:64] = wrset;
        uops[n_uops] = u;
        uop_rdset[n_uops] = rdset;
        uop_wrset[n_uops] = wrset;
        uop_flags[n_uops] = 5'(flags);
        uop_text[n_uops] = line.substr(0, line.len() - 2);
        n_uops++;
      end else if (line[0] == "X") begin
        return;
      end
    end
  endtask

  task automatic restart();
    #1 rst_n = 1'b0;
    group_errors += u_env.errors;
    u_env.begin_group();
    u_env.group_name = group_name;
    u_env.random_delays = 1'b1;
    u_env.n_uops = n_uops;
    for (int s = 0; s < 64; s++) u_env.vrf[s] = vrf[s];
    for (int u = 0; u < n_uops; u++) begin
      u_env.uops[u] = uops[u];
      u_env.uop_rdset[u] = uop_rdset[u];
      u_env.uop_wrset[u] = uop_wrset[u];
      u_env.uop_stat[u] = uop_flags[u];
      u_env.uop_text[u] = uop_text[u];
    end
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic run_group();
    int start;
    group_errors = 0;
    u_env.errors = 0;
    restart();

    // Reset while the first micro-op is in the lanes, then run the group from the start
    if (group_name.substr(0, 8) == "reset_mid") begin
      start = cycle;
      while (u_env.completed == 0 && cycle - start < 150 + int'($urandom % 200)) @(posedge clk);
      restart();
    end
    start = cycle;
    while (u_env.completed < n_uops && cycle - start < GROUP_CYCLES) @(posedge clk);
    repeat (4) @(posedge clk);
    group_errors += u_env.errors;
    if (u_env.completed < n_uops) begin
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
    if (group_name.substr(0, 11) == "lmul8_stream") begin
      int slices;
      slices = 0;
      for (int u = 0; u < n_uops; u++) slices += $countones(uop_wrset[u]);
      $display("fdiv: %s wrote %0d slices in %0d cycles", group_name, slices, cycle - start);
    end
    if (group_errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL fdiv/%s (%0d errors)", group_name, group_errors);
    end
  endtask

  initial begin
    string path;
    bit got;
    if (!$value$plusargs("vectors=%s", path)) path = "build/fdiv/vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("fdiv: cannot open %s", path);
      $display("fdiv: 0 passed, 1 failed");
      $fatal(1);
    end
    void'($urandom(1));
    forever begin
      read_group(got);
      if (!got) break;
      run_group();
    end
    $display("fdiv: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1);
    $finish;
  end

endmodule
