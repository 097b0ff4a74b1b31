// bv_dot testbench: vfdot4 and vftrv4 vectors against the unit
module tb_dot;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int MAX_UOPS = 64;
  localparam int GROUP_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // Device under test
  logic seq_dot_valid;
  logic dot_ready;
  logic [BV_UOP_W-1:0] seq_alu_uop;
  logic [BV_TAG_W-1:0] seq_alu_tag;
  logic [2*BV_TAG_W-1:0] dot_rdp_tag;
  logic [2*64-1:0] seq_rdp_ok;
  logic [BV_TAG_W-1:0] dot_wrp_tag;
  logic [63:0] seq_wrp_ok;
  logic [1:0] dot_rd_valid;
  logic [1:0] dot_rd_mask_en;
  logic [2*6-1:0] dot_rd_slice;
  logic [2*BV_TAG_W-1:0] dot_rd_tag;
  logic [2*9-1:0] dot_rd_mask_idx;
  logic [1:0] vrf_rd_grant;
  logic [1:0] vrf_rd_valid;
  logic [2*256-1:0] vrf_rd_data;
  logic [2*32-1:0] vrf_rd_mask;
  logic dot_wr_valid;
  logic [5:0] dot_wr_slice;
  logic [BV_TAG_W-1:0] dot_wr_tag;
  logic [255:0] dot_wr_data;
  logic [31:0] dot_wr_be;
  logic vrf_wr_grant;
  logic dot_rdb_valid;
  logic [BV_TAG_W-1:0] dot_rdb_tag;
  logic [63:0] dot_rdb_slices;
  logic dot_wrb_valid;
  logic [BV_TAG_W-1:0] dot_wrb_tag;
  logic [63:0] dot_wrb_slices;
  logic dot_cmp_valid;
  logic [BV_TAG_W-1:0] dot_cmp_tag;
  logic [4:0] dot_cmp_fflags;

  bv_dot u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_dot_valid(seq_dot_valid),
      .dot_ready(dot_ready),
      .seq_alu_uop(seq_alu_uop),
      .seq_alu_tag(seq_alu_tag),
      .dot_rdp_tag(dot_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .dot_wrp_tag(dot_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
      .dot_rd_valid(dot_rd_valid),
      .dot_rd_mask_en(dot_rd_mask_en),
      .dot_rd_slice(dot_rd_slice),
      .dot_rd_tag(dot_rd_tag),
      .dot_rd_mask_idx(dot_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .dot_wr_valid(dot_wr_valid),
      .dot_wr_slice(dot_wr_slice),
      .dot_wr_tag(dot_wr_tag),
      .dot_wr_data(dot_wr_data),
      .dot_wr_be(dot_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .dot_rdb_valid(dot_rdb_valid),
      .dot_rdb_tag(dot_rdb_tag),
      .dot_rdb_slices(dot_rdb_slices),
      .dot_wrb_valid(dot_wrb_valid),
      .dot_wrb_tag(dot_wrb_tag),
      .dot_wrb_slices(dot_wrb_slices),
      .dot_cmp_valid(dot_cmp_valid),
      .dot_cmp_tag(dot_cmp_tag),
      .dot_cmp_fflags(dot_cmp_fflags)
  );

  // Group contents
  logic [255:0] init_vrf[64];
  logic [255:0] expect_vrf[64];
  logic [BV_UOP_W-1:0] uops[MAX_UOPS];
  logic [63:0] uop_rdset[MAX_UOPS];
  logic [63:0] uop_wrset[MAX_UOPS];
  logic [4:0] uop_flags[MAX_UOPS];
  string uop_text[MAX_UOPS];
  bit random_delays;
  int n_uops;
  bit perf;
  string group_name;

  // Test state
  int passed = 0;
  int failed = 0;
  int group_errors;
  int be_errors;
  int cycle;

  // Register file, sequencer and launch
  bv_tb_unit_env #(
      .TAGS(BV_NUM_TAGS),
      .NRD(2),
      .STAT_W(BV_FFLAGS_W),
      .MAX_UOPS(MAX_UOPS),
      .UOP_W(BV_UOP_W),
      .UNIT("dot")
  ) u_env (
      .clk(clk),
      .rst_n(rst_n),
      .launch_valid(seq_dot_valid),
      .launch_ready(dot_ready),
      .launch_uop(seq_alu_uop),
      .launch_tag(seq_alu_tag),
      .rdp_tag(dot_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .wrp_tag(dot_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
      .rd_valid(dot_rd_valid),
      .rd_mask_en(dot_rd_mask_en),
      .rd_slice(dot_rd_slice),
      .rd_tag(dot_rd_tag),
      .rd_mask_idx(dot_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .wr_valid(dot_wr_valid),
      .wr_slice(dot_wr_slice),
      .wr_tag(dot_wr_tag),
      .wr_data(dot_wr_data),
      .wr_be(dot_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .rdb_valid(dot_rdb_valid),
      .rdb_tag(dot_rdb_tag),
      .rdb_slices(dot_rdb_slices),
      .wrb_valid(dot_wrb_valid),
      .wrb_tag(dot_wrb_tag),
      .wrb_slices(dot_wrb_slices),
      .cmp_valid(dot_cmp_valid),
      .cmp_tag(dot_cmp_tag),
      .cmp_stat(dot_cmp_fflags)
  );

  assign cycle = u_env.cycle;

  // Bytes a micro-op must write in a slice of vd: FP32 results in [vstart, vl)
  function automatic logic [31:0] expected_be(int u, int slice);
    int vd;
    int vl;
    int vstart;
    int first;
    logic [31:0] be;
    vd = int'(uops[u][BV_UOP_VD_LSB+:5]);
    vl = int'(uops[u][BV_UOP_VL_LSB+:BV_VL_W]);
    vstart = int'(uops[u][BV_UOP_VSTART_LSB+:BV_VSTART_W]);
    first = (slice - 2 * vd) * 8;
    be = '0;
    for (int e = 0; e < 8; e++) begin
      if (first + e >= vstart && first + e < vl) be[e*4+:4] = 4'hf;
    end
    return be;
  endfunction

  // A destination slice is written with all its bytes
  always_ff @(posedge clk) begin
    if (rst_n && vrf_wr_grant) begin
      int u;
      u = u_env.uop_of_tag[dot_wr_tag];
      if (dot_wr_be != expected_be(u, int'(dot_wr_slice))) begin
        $display("ERROR %s: uop %0d slice %0d byte enables %h, expected %h", group_name, u,
                 dot_wr_slice, dot_wr_be, expected_be(u, int'(dot_wr_slice)));
        be_errors <= be_errors + 1;
      end
    end
  end

  // Vector file
  int fd;
  string line;

  task automatic read_group(output bit got);
    int op, sew, vd, vs1, vs2, vl, vstart, frm, flags;
    logic [63:0] rdset, wrset;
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
        void'($sscanf(line, "G %s %d", group_name, perf));
        got = 1;
      end else if (line[0] == "R") begin
        void'($sscanf(line, "R %d %h", s, value));
        init_vrf[s] = value;
      end else if (line[0] == "E") begin
        void'($sscanf(line, "E %d %h", s, value));
        expect_vrf[s] = value;
      end else if (line[0] == "U") begin
        logic [BV_UOP_W-1:0] u;
        void'($sscanf(
            line,
            "U %d %d %d %d %d %d %d %d %h %h %d",
            op,
            sew,
            vd,
            vs1,
            vs2,
            vl,
            vstart,
            frm,
            rdset,
            wrset,
            flags
        ));
        u = '0;
        u[BV_UOP_UNIT_LSB+:BV_UNIT_W] = BV_UNIT_DOT;
        u[BV_UOP_OP_LSB+:BV_UOP_OP_W] = 6'(op);
        u[BV_UOP_SEW_LSB+:BV_SEW_W] = 2'(sew);
        u[BV_UOP_VD_LSB+:5] = 5'(vd);
        u[BV_UOP_VS1_LSB+:5] = 5'(vs1);
        u[BV_UOP_VS2_LSB+:5] = 5'(vs2);
        u[BV_UOP_VM_BIT] = 1'b1;
        u[BV_UOP_VS1_EN_BIT] = 1'b1;
        u[BV_UOP_VS2_EN_BIT] = 1'b1;
        u[BV_UOP_VD_WR_BIT] = 1'b1;
        u[BV_UOP_VL_LSB+:BV_VL_W] = 10'(vl);
        u[BV_UOP_VSTART_LSB+:BV_VSTART_W] = 9'(vstart);
        u[BV_UOP_FRM_LSB+:BV_RM_W] = 3'(frm);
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

  // Reset the unit and the bookkeeping, then load the register file
  task automatic reset_all();
    #1 rst_n = 1'b0;
    group_errors += u_env.errors;
    u_env.begin_group();
    u_env.group_name = group_name;
    u_env.random_delays = random_delays;
    u_env.n_uops = n_uops;
    for (int s = 0; s < 64; s++) u_env.vrf[s] = init_vrf[s];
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

  task automatic run_group(bit mid_reset);
    int start;
    group_errors = 0;
    be_errors = 0;
    u_env.errors = 0;
    random_delays = !perf;

    // A run cut short by reset must leave the unit ready for a clean rerun
    if (mid_reset) begin
      reset_all();
      repeat ($urandom_range(20, 120)) @(posedge clk);
    end
    reset_all();
    start = cycle;
    while (u_env.completed < n_uops && cycle - start < GROUP_CYCLES) @(posedge clk);
    repeat (4) @(posedge clk);
    group_errors += u_env.errors + be_errors;
    if (u_env.completed < n_uops) begin
      $display("ERROR %s: watchdog, %0d of %0d micro-ops completed", group_name, u_env.completed,
               n_uops);
      group_errors++;
    end
    for (int s = 0; s < 64; s++) begin
      if (u_env.vrf[s] !== expect_vrf[s]) begin
        if (group_errors < 8) begin
          $display("ERROR %s: slice %0d\n  got    %h\n  expect %h", group_name, s, u_env.vrf[s],
                   expect_vrf[s]);
        end
        group_errors++;
      end
    end
    if (perf && u_env.completed == n_uops && n_uops > 2) begin
      int  vertices;
      int  cycles;
      real rate;
      vertices = 0;
      for (int u = 1; u < n_uops - 1; u++) begin
        vertices += int'(uops[u+1][BV_UOP_VL_LSB+:BV_VL_W]) / 4;
      end
      cycles = u_env.cmp_cycle[n_uops-1] - u_env.cmp_cycle[1];
      rate   = real'(vertices) / real'(cycles);
      $display("figure: dot vftrv4 LMUL 8 steady state %0d vertices in %0d cycles, %.3f a cycle",
               vertices, cycles, rate);
      if (rate < 0.95) begin
        $display("ERROR %s: vftrv4 below 0.95 vertices a cycle", group_name);
        group_errors++;
      end
    end
    if (group_errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL dot/%s (%0d errors)", group_name, group_errors);
    end
  endtask

  `include "tb_dot_accuracy.svh"

  initial begin
    string path;
    string results;
    bit got;
    int index;
    void'($urandom(1));
    if ($value$plusargs("accuracy=%s", path)) begin
      if (!$value$plusargs("results=%s", results)) results = "build/dot/accuracy/results.txt";
      run_accuracy(path, results);
      $finish;
    end
    if (!$value$plusargs("vectors=%s", path)) path = "build/dot/vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("dot: cannot open %s", path);
      $display("dot: 0 passed, 1 failed");
      $fatal(1);
    end
    index = 0;
    forever begin
      read_group(got);
      if (!got) break;
      run_group(index % 5 == 4);
      index++;
    end
    $display("dot: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1);
    $finish;
  end

endmodule
