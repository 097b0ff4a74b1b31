// bv_fdiv testbench: behavioural register file and sequencer permissions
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
  logic [3:0] seq_alu_tag;
  logic [16*64-1:0] seq_rd_ok;
  logic [16*64-1:0] seq_wr_ok;
  logic [1:0] fdiv_rd_valid;
  logic [1:0] fdiv_rd_mask_en;
  logic [2*6-1:0] fdiv_rd_slice;
  logic [2*4-1:0] fdiv_rd_tag;
  logic [2*9-1:0] fdiv_rd_mask_idx;
  logic [1:0] vrf_rd_grant;
  logic [1:0] vrf_rd_valid;
  logic [2*256-1:0] vrf_rd_data;
  logic [2*32-1:0] vrf_rd_mask;
  logic fdiv_wr_valid;
  logic [5:0] fdiv_wr_slice;
  logic [3:0] fdiv_wr_tag;
  logic [255:0] fdiv_wr_data;
  logic [31:0] fdiv_wr_be;
  logic vrf_wr_grant;
  logic fdiv_rdb_valid;
  logic [3:0] fdiv_rdb_tag;
  logic [63:0] fdiv_rdb_slices;
  logic fdiv_wrb_valid;
  logic [3:0] fdiv_wrb_tag;
  logic [63:0] fdiv_wrb_slices;
  logic fdiv_cmp_valid;
  logic [3:0] fdiv_cmp_tag;
  logic [4:0] fdiv_cmp_fflags;

  bv_fdiv u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_fdiv_valid(seq_fdiv_valid),
      .fdiv_ready(fdiv_ready),
      .seq_alu_uop(seq_alu_uop),
      .seq_alu_tag(seq_alu_tag),
      .seq_rd_ok(seq_rd_ok),
      .seq_wr_ok(seq_wr_ok),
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
  int n_uops;
  string group_name;

  // Test state
  int passed = 0;
  int failed = 0;
  int group_errors;
  int launched;
  int completed;
  int uop_of_tag[16];
  logic [3:0] head_tag;
  int live;
  logic [63:0] pend_rd[16];
  logic [63:0] pend_wr[16];
  logic [63:0] written[16];
  logic live_tag[16];
  int cycle;
  int launch_wait;

  // Permissions: the rule holds, then a random delay before the bit is given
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

  always @(posedge clk) begin
    for (int t = 0; t < 16; t++) begin
      logic [63:0] rnd_rd;
      logic [63:0] rnd_wr;
      rnd_rd = {$urandom, $urandom} & {$urandom, $urandom};
      rnd_wr = {$urandom, $urandom} & {$urandom, $urandom};
      seq_rd_ok[t*64+:64] <= rd_cond[t] & (seq_rd_ok[t*64+:64] | rnd_rd);
      seq_wr_ok[t*64+:64] <= wr_cond[t] & (seq_wr_ok[t*64+:64] | rnd_wr);
    end
  end

  // Register file reads: one per bank a cycle, random stalls from other units
  logic [7:0] bank_blocked;
  logic [1:0] grant_coin;
  always @(posedge clk) begin
    bank_blocked <= 8'($urandom) & 8'($urandom);
    grant_coin   <= 2'($urandom) | 2'($urandom);
  end

  always_comb begin
    logic [7:0] used;
    logic [3:0] age  [2];
    used = bank_blocked;
    vrf_rd_grant = 2'd0;
    for (int q = 0; q < 2; q++) begin
      age[q] = fdiv_rd_tag[q*4+:4] - head_tag;
    end
    for (int a = 0; a < 16; a++) begin
      for (int q = 0; q < 2; q++) begin
        if (fdiv_rd_valid[q] && age[q] == 4'(a) && grant_coin[q] &&
            !used[fdiv_rd_slice[q*6+:3]]) begin
          vrf_rd_grant[q] = 1'b1;
          used[fdiv_rd_slice[q*6+:3]] = 1'b1;
        end
      end
    end
  end

  logic [  1:0] rd_v1;
  logic [255:0] rd_d1 [2];
  logic [ 31:0] rd_m1 [2];
  always @(posedge clk) begin
    for (int q = 0; q < 2; q++) begin
      rd_v1[q] <= rst_n && vrf_rd_grant[q];
      rd_d1[q] <= vrf[fdiv_rd_slice[q*6+:6]];
      rd_m1[q] <= fdiv_rd_mask_en[q] ? 32'({vrf[1], vrf[0]} >> fdiv_rd_mask_idx[q*9+:9]) : 32'd0;
      vrf_rd_valid[q] <= rd_v1[q] && rst_n;
      vrf_rd_data[q*256+:256] <= rd_d1[q];
      vrf_rd_mask[q*32+:32] <= rd_m1[q];
    end
  end

  // Register file write
  logic wr_coin;
  always @(posedge clk) wr_coin <= ($urandom % 4 != 0);
  assign vrf_wr_grant = fdiv_wr_valid && wr_coin;

  always @(posedge clk) begin
    if (vrf_wr_grant) begin
      for (int b = 0; b < 32; b++) begin
        if (fdiv_wr_be[b]) vrf[fdiv_wr_slice][b*8+:8] <= fdiv_wr_data[b*8+:8];
      end
    end
  end

  // Sequencer bookkeeping and port rules
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int q = 0; q < 2; q++) begin
        if (fdiv_rd_valid[q] && !seq_rd_ok[{fdiv_rd_tag[q*4+:4], fdiv_rd_slice[q*6+:6]}]) begin
          $display("ERROR %s: read without permission", group_name);
          group_errors++;
        end
      end
      if (fdiv_rd_valid[1] && fdiv_rd_mask_en[1] && !seq_rd_ok[{fdiv_rd_tag[7:4], 6'd0}]) begin
        $display("ERROR %s: mask read without permission for v0", group_name);
        group_errors++;
      end
      if (fdiv_wr_valid && !seq_wr_ok[{fdiv_wr_tag, fdiv_wr_slice}]) begin
        $display("ERROR %s: write without permission", group_name);
        group_errors++;
      end
      if (vrf_wr_grant) begin
        if (written[fdiv_wr_tag][fdiv_wr_slice] || !pend_wr[fdiv_wr_tag][fdiv_wr_slice]) begin
          $display("ERROR %s: slice %0d written twice or outside the write set by tag %0d",
                   group_name, fdiv_wr_slice, fdiv_wr_tag);
          group_errors++;
        end
        written[fdiv_wr_tag][fdiv_wr_slice] <= 1'b1;
      end
      if (fdiv_rdb_valid) begin
        if ((fdiv_rdb_slices & ~pend_rd[fdiv_rdb_tag]) != 0) begin
          $display("ERROR %s: read broadcast of slices %h not pending for tag %0d", group_name,
                   fdiv_rdb_slices, fdiv_rdb_tag);
          group_errors++;
        end
        pend_rd[fdiv_rdb_tag] <= pend_rd[fdiv_rdb_tag] & ~fdiv_rdb_slices;
      end
      if (fdiv_wrb_valid) begin
        if ((fdiv_wrb_slices & ~pend_wr[fdiv_wrb_tag]) != 0) begin
          $display("ERROR %s: write broadcast of slices %h not pending for tag %0d", group_name,
                   fdiv_wrb_slices, fdiv_wrb_tag);
          group_errors++;
        end
        pend_wr[fdiv_wrb_tag] <= pend_wr[fdiv_wrb_tag] & ~fdiv_wrb_slices;
      end
      if (fdiv_cmp_valid) begin
        int u;
        u = uop_of_tag[fdiv_cmp_tag];
        if (fdiv_cmp_tag != head_tag || !live_tag[fdiv_cmp_tag]) begin
          $display("ERROR %s: completion of tag %0d out of order (head %0d)", group_name,
                   fdiv_cmp_tag, head_tag);
          group_errors++;
        end else begin
          if (fdiv_cmp_fflags != uop_flags[u]) begin
            $display("ERROR %s: uop %0d fflags %b, expected %b", group_name, u, fdiv_cmp_fflags,
                     uop_flags[u]);
            group_errors++;
          end
          if (pend_rd[fdiv_cmp_tag] != 0 || (pend_wr[fdiv_cmp_tag] & ~fdiv_wrb_slices) != 0) begin
            $display("ERROR %s: uop %0d completed with slices %h %h not broadcast", group_name, u,
                     pend_rd[fdiv_cmp_tag], pend_wr[fdiv_cmp_tag]);
            group_errors++;
          end
        end
        live_tag[fdiv_cmp_tag] <= 1'b0;
        pend_rd[fdiv_cmp_tag] <= '0;
        pend_wr[fdiv_cmp_tag] <= '0;
        head_tag <= head_tag + 4'd1;
        completed <= completed + 1;
      end
      if (seq_fdiv_valid && fdiv_ready) begin
        pend_rd[seq_alu_tag] <= uop_rdset[launched];
        pend_wr[seq_alu_tag] <= uop_wrset[launched];
        written[seq_alu_tag] <= '0;
        live_tag[seq_alu_tag] <= 1'b1;
        uop_of_tag[seq_alu_tag] <= launched;
        launched <= launched + 1;
      end
    end
  end

  // Launch with random gaps
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_fdiv_valid <= 1'b0;
      launch_wait <= 0;
    end else if (seq_fdiv_valid && !fdiv_ready) begin
      seq_fdiv_valid <= 1'b1;
    end else begin
      int next;
      next = launched + ((seq_fdiv_valid && fdiv_ready) ? 1 : 0);
      seq_fdiv_valid <= 1'b0;
      if (launch_wait > 0) begin
        launch_wait <= launch_wait - 1;
      end else if (next < n_uops && (live + (seq_fdiv_valid && fdiv_ready ? 1 : 0)) < 16) begin
        seq_fdiv_valid <= 1'b1;
        seq_alu_uop <= uops[next];
        seq_alu_tag <= 4'(head_tag + 4'(live + ((seq_fdiv_valid && fdiv_ready) ? 1 : 0)));
        if ($urandom % 3 == 0) launch_wait <= $urandom % 6;
      end
    end
  end

  always_comb begin
    live = 0;
    for (int t = 0; t < 16; t++) live += live_tag[t] ? 1 : 0;
  end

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
        n_uops++;
      end else if (line[0] == "X") begin
        return;
      end
    end
  endtask

  task automatic restart();
    launched  = 0;
    completed = 0;
    #1 rst_n = 1'b0;
    for (int t = 0; t < 16; t++) begin
      live_tag[t] = 1'b0;
      pend_rd[t]  = '0;
      pend_wr[t]  = '0;
    end
    head_tag = 4'($urandom % 16);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic run_group();
    int start;
    logic [255:0] init_vrf[64];
    group_errors = 0;
    restart();

    // Reset while the first micro-op is in the lanes, then run the group from the start
    if (group_name.substr(0, 8) == "reset_mid") begin
      init_vrf = vrf;
      start = cycle;
      while (completed == 0 && cycle - start < 150 + int'($urandom % 200)) @(posedge clk);
      restart();
      vrf = init_vrf;
    end
    start = cycle;
    while (completed < n_uops && cycle - start < GROUP_CYCLES) @(posedge clk);
    repeat (4) @(posedge clk);
    if (completed < n_uops) begin
      $display("ERROR %s: watchdog, %0d of %0d micro-ops completed", group_name, completed, n_uops);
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
    cycle = 0;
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
