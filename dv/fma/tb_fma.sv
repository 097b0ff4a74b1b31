// bv_fma testbench: vectors from the softfloat model against the unit
module tb_fma;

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
  logic seq_fma_valid;
  logic fma_ready;
  logic [BV_UOP_W-1:0] seq_alu_uop;
  logic [BV_TAG_W-1:0] seq_alu_tag;
  logic [3*BV_TAG_W-1:0] fma_rdp_tag;
  logic [3*64-1:0] seq_rdp_ok;
  logic [BV_TAG_W-1:0] fma_wrp_tag;
  logic [63:0] seq_wrp_ok;
  logic [2:0] fma_rd_valid;
  logic [2:0] fma_rd_mask_en;
  logic [3*6-1:0] fma_rd_slice;
  logic [3*BV_TAG_W-1:0] fma_rd_tag;
  logic [3*9-1:0] fma_rd_mask_idx;
  logic [2:0] vrf_rd_grant;
  logic [2:0] vrf_rd_valid;
  logic [3*256-1:0] vrf_rd_data;
  logic [3*32-1:0] vrf_rd_mask;
  logic fma_wr_valid;
  logic [5:0] fma_wr_slice;
  logic [BV_TAG_W-1:0] fma_wr_tag;
  logic [255:0] fma_wr_data;
  logic [31:0] fma_wr_be;
  logic vrf_wr_grant;
  logic fma_rdb_valid;
  logic [BV_TAG_W-1:0] fma_rdb_tag;
  logic [63:0] fma_rdb_slices;
  logic fma_wrb_valid;
  logic [BV_TAG_W-1:0] fma_wrb_tag;
  logic [63:0] fma_wrb_slices;
  logic fma_cmp_valid;
  logic [BV_TAG_W-1:0] fma_cmp_tag;
  logic [4:0] fma_cmp_fflags;

  bv_fma u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_fma_valid(seq_fma_valid),
      .fma_ready(fma_ready),
      .seq_alu_uop(seq_alu_uop),
      .seq_alu_tag(seq_alu_tag),
      .fma_rdp_tag(fma_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .fma_wrp_tag(fma_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
      .fma_rd_valid(fma_rd_valid),
      .fma_rd_mask_en(fma_rd_mask_en),
      .fma_rd_slice(fma_rd_slice),
      .fma_rd_tag(fma_rd_tag),
      .fma_rd_mask_idx(fma_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .fma_wr_valid(fma_wr_valid),
      .fma_wr_slice(fma_wr_slice),
      .fma_wr_tag(fma_wr_tag),
      .fma_wr_data(fma_wr_data),
      .fma_wr_be(fma_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .fma_rdb_valid(fma_rdb_valid),
      .fma_rdb_tag(fma_rdb_tag),
      .fma_rdb_slices(fma_rdb_slices),
      .fma_wrb_valid(fma_wrb_valid),
      .fma_wrb_tag(fma_wrb_tag),
      .fma_wrb_slices(fma_wrb_slices),
      .fma_cmp_valid(fma_cmp_valid),
      .fma_cmp_tag(fma_cmp_tag),
      .fma_cmp_fflags(fma_cmp_fflags)
  );

  // Register file, sequencer and launch
  bv_tb_unit_env #(
      .TAGS(BV_NUM_TAGS),
      .NRD(3),
      .STAT_W(BV_FFLAGS_W),
      .MAX_UOPS(MAX_UOPS),
      .UOP_W(BV_UOP_W),
      .UNIT("fma")
  ) u_env (
      .clk(clk),
      .rst_n(rst_n),
      .launch_valid(seq_fma_valid),
      .launch_ready(fma_ready),
      .launch_uop(seq_alu_uop),
      .launch_tag(seq_alu_tag),
      .rdp_tag(fma_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .wrp_tag(fma_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
      .rd_valid(fma_rd_valid),
      .rd_mask_en(fma_rd_mask_en),
      .rd_slice(fma_rd_slice),
      .rd_tag(fma_rd_tag),
      .rd_mask_idx(fma_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .wr_valid(fma_wr_valid),
      .wr_slice(fma_wr_slice),
      .wr_tag(fma_wr_tag),
      .wr_data(fma_wr_data),
      .wr_be(fma_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .rdb_valid(fma_rdb_valid),
      .rdb_tag(fma_rdb_tag),
      .rdb_slices(fma_rdb_slices),
      .wrb_valid(fma_wrb_valid),
      .wrb_tag(fma_wrb_tag),
      .wrb_slices(fma_wrb_slices),
      .cmp_valid(fma_cmp_valid),
      .cmp_tag(fma_cmp_tag),
      .cmp_stat(fma_cmp_fflags)
  );

  logic [255:0] expect_vrf[64];
  bit perf;
  int passed = 0;
  int failed = 0;

  always @(posedge clk) begin
    if ($test$plusargs("trace")) begin
      $display("%0d iv %b fire %b k %0d cnt %0d %0d %0d qv %b", u_env.cycle, u_dut.i_valid,
               u_dut.i_fire, u_dut.i_k, u_dut.opq_count[0], u_dut.opq_count[1], u_dut.opq_count[2],
               u_dut.entry_valid);
    end
  end

  // Vector file
  int fd;
  string line;
  string kind;

  task automatic read_group(output bit got);
    int op, sew, vd, vs1, vs2, vm, vdw, vs2w, vs1en, vs2en, vdrd, scen, vl, vstart, frm, flags;
    logic [63:0] scalar, rdset, wrset;
    int s;
    logic [255:0] value;
    got = 0;
    u_env.n_uops = 0;
    while (!$feof(
        fd
    )) begin
      void'($fgets(line, fd));
      if (line.len() < 1 || line[0] == "#") continue;
      if (line[0] == "G") begin
        void'($sscanf(line, "G %s %d", u_env.group_name, perf));
        got = 1;
      end else if (line[0] == "R") begin
        void'($sscanf(line, "R %d %h", s, value));
        u_env.vrf[s] = value;
      end else if (line[0] == "E") begin
        void'($sscanf(line, "E %d %h", s, value));
        expect_vrf[s] = value;
      end else if (line[0] == "U") begin
        logic [BV_UOP_W-1:0] u;
        void'($sscanf(
            line,
            "U %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %h %h %h %d",
            op,
            sew,
            vd,
            vs1,
            vs2,
            vm,
            vdw,
            vs2w,
            vs1en,
            vs2en,
            vdrd,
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
        u[BV_UOP_UNIT_LSB+:BV_UNIT_W] = BV_UNIT_FMA;
        u[BV_UOP_OP_LSB+:BV_UOP_OP_W] = 6'(op);
        u[BV_UOP_SEW_LSB+:BV_SEW_W] = 2'(sew);
        u[BV_UOP_VD_LSB+:5] = 5'(vd);
        u[BV_UOP_VS1_LSB+:5] = 5'(vs1);
        u[BV_UOP_VS2_LSB+:5] = 5'(vs2);
        u[BV_UOP_VM_BIT] = 1'(vm);
        u[BV_UOP_VD_WIDE_BIT] = 1'(vdw);
        u[BV_UOP_VS2_WIDE_BIT] = 1'(vs2w);
        u[BV_UOP_VS1_EN_BIT] = 1'(vs1en);
        u[BV_UOP_VS2_EN_BIT] = 1'(vs2en);
        u[BV_UOP_VD_RD_BIT] = 1'(vdrd);
        u[BV_UOP_VD_WR_BIT] = 1'b1;
        u[BV_UOP_SCALAR_EN_BIT] = 1'(scen);
        u[BV_UOP_VL_LSB+:BV_VL_W] = 10'(vl);
        u[BV_UOP_VSTART_LSB+:BV_VSTART_W] = 9'(vstart);
        u[BV_UOP_FRM_LSB+:BV_RM_W] = 3'(frm);
        u[BV_UOP_SCALAR_LSB+:64] = scalar;
        u[BV_UOP_RDSET_LSB+:64] = rdset;
        u[BV_UOP_WRSET_LSB+:64] = wrset;
        u_env.uops[u_env.n_uops] = u;
        u_env.uop_rdset[u_env.n_uops] = rdset;
        u_env.uop_wrset[u_env.n_uops] = wrset;
        u_env.uop_stat[u_env.n_uops] = 5'(flags);
        u_env.uop_text[u_env.n_uops] = line.substr(0, line.len() - 2);
        u_env.n_uops++;
      end else if (line[0] == "X") begin
        return;
      end
    end
  endtask

  task automatic run_group();
    int start;
    int errors;
    string name;
    u_env.random_delays = !perf;
    #1 rst_n = 1'b0;
    u_env.begin_group();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    start = u_env.cycle;
    while (u_env.completed < u_env.n_uops && u_env.cycle - start < GROUP_CYCLES) @(posedge clk);
    repeat (4) @(posedge clk);
    name   = u_env.group_name;
    errors = u_env.errors;
    if (u_env.completed < u_env.n_uops) begin
      $display("ERROR %s: watchdog, %0d of %0d micro-ops completed", name, u_env.completed,
               u_env.n_uops);
      errors++;
    end
    for (int s = 0; s < 64; s++) begin
      if (u_env.vrf[s] !== expect_vrf[s]) begin
        if (errors < 8) begin
          $display("ERROR %s: slice %0d\n  got    %h\n  expect %h", name, s, u_env.vrf[s],
                   expect_vrf[s]);
        end
        errors++;
      end
    end
    if (perf) begin
      int  slices;
      int  cycles;
      real rate;
      slices = 0;
      for (int u = 0; u < u_env.n_uops; u++) slices += $countones(u_env.uop_wrset[u]);
      cycles = u_env.last_cmp_cycle - u_env.first_launch_cycle + 1;
      rate   = real'(slices) / real'(cycles);
      $display("fma: %s sustained %0d slices in %0d cycles, %.3f slices per cycle", name, slices,
               cycles, rate);
      if (rate < 0.9) begin
        $display("ERROR %s: rate below 0.9 slices per cycle", name);
        errors++;
      end
    end
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL fma/%s (%0d errors)", name, errors);
    end
  endtask

  initial begin
    string path;
    bit got;
    if (!$value$plusargs("vectors=%s", path)) path = "build/fma/vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("fma: cannot open %s", path);
      $display("fma: 0 passed, 1 failed");
      $fatal(1);
    end
    void'($urandom(1));
    forever begin
      read_group(got);
      if (!got) break;
      run_group();
    end
    $display("fma: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1);
    $finish;
  end

endmodule
