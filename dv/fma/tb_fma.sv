// bv_fma testbench: behavioural register file and sequencer permissions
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
  logic [3:0] seq_alu_tag;
  logic [16*64-1:0] seq_rd_ok;
  logic [16*64-1:0] seq_wr_ok;
  logic [2:0] fma_rd_valid;
  logic [2:0] fma_rd_mask_en;
  logic [3*6-1:0] fma_rd_slice;
  logic [3*4-1:0] fma_rd_tag;
  logic [3*9-1:0] fma_rd_mask_idx;
  logic [2:0] vrf_rd_grant;
  logic [2:0] vrf_rd_valid;
  logic [3*256-1:0] vrf_rd_data;
  logic [3*32-1:0] vrf_rd_mask;
  logic fma_wr_valid;
  logic [5:0] fma_wr_slice;
  logic [3:0] fma_wr_tag;
  logic [255:0] fma_wr_data;
  logic [31:0] fma_wr_be;
  logic vrf_wr_grant;
  logic fma_rdb_valid;
  logic [3:0] fma_rdb_tag;
  logic [63:0] fma_rdb_slices;
  logic fma_wrb_valid;
  logic [3:0] fma_wrb_tag;
  logic [63:0] fma_wrb_slices;
  logic fma_cmp_valid;
  logic [3:0] fma_cmp_tag;
  logic [4:0] fma_cmp_fflags;

  bv_fma u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_fma_valid(seq_fma_valid),
      .fma_ready(fma_ready),
      .seq_alu_uop(seq_alu_uop),
      .seq_alu_tag(seq_alu_tag),
      .seq_rd_ok(seq_rd_ok),
      .seq_wr_ok(seq_wr_ok),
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

  // Group contents
  logic [255:0] vrf[64];
  logic [255:0] expect_vrf[64];
  logic [BV_UOP_W-1:0] uops[MAX_UOPS];
  logic [63:0] uop_rdset[MAX_UOPS];
  logic [63:0] uop_wrset[MAX_UOPS];
  logic [4:0] uop_flags[MAX_UOPS];
  int n_uops;
  bit perf;
  string group_name;

  // Test state
  int passed = 0;
  int failed = 0;
  int group_errors;
  bit random_delays;
  int launched;
  int completed;
  int tag_of_uop[MAX_UOPS];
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
    for (int q = 0; q < 3; q++) begin
      age[q] = fma_rd_tag[q*4+:4] - head_tag;
    end
    // Oldest first, then lower index
    for (int a = 0; a < 16; a++) begin
      for (int q = 0; q < 3; q++) begin
        if (fma_rd_valid[q] && age[q] == 4'(a) && grant_coin[q] &&
            !used[fma_rd_slice[q*6+:3]]) begin
          vrf_rd_grant[q] = 1'b1;
          used[fma_rd_slice[q*6+:3]] = 1'b1;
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
      rd_d1[q] <= vrf[fma_rd_slice[q*6+:6]];
      rd_m1[q] <= fma_rd_mask_en[q] ? 32'({vrf[1], vrf[0]} >> fma_rd_mask_idx[q*9+:9]) : 32'd0;
      vrf_rd_valid[q] <= rd_v1[q] && rst_n;
      vrf_rd_data[q*256+:256] <= rd_d1[q];
      vrf_rd_mask[q*32+:32] <= rd_m1[q];
    end
  end

  // Register file write
  logic wr_coin;
  always_ff @(posedge clk) wr_coin <= random_delays ? ($urandom % 4 != 0) : 1'b1;
  assign vrf_wr_grant = fma_wr_valid && wr_coin;

  always_ff @(posedge clk) begin
    if (vrf_wr_grant) begin
      if ($test$plusargs("trace"))
        $display(
            "%0d write slice %0d tag %0d be %h data %h",
            cycle,
            fma_wr_slice,
            fma_wr_tag,
            fma_wr_be,
            fma_wr_data
        );
      for (int b = 0; b < 32; b++) begin
        if (fma_wr_be[b]) vrf[fma_wr_slice][b*8+:8] <= fma_wr_data[b*8+:8];
      end
    end
  end

  // Sequencer bookkeeping
  always_ff @(posedge clk) begin
    if ($test$plusargs("trace"))
      $display(
          "%0d iv %b fire %b k %0d cnt %0d %0d %0d wres %0d rdv %b grant %b slices %h %h %h qv %b%b",
          cycle,
          u_dut.i_valid,
          u_dut.i_fire,
          u_dut.i_k,
          u_dut.opq_count[0],
          u_dut.opq_count[1],
          u_dut.opq_count[2],
          u_dut.u_wbuf.wres,
          fma_rd_valid,
          vrf_rd_grant,
          fma_rd_slice[5:0],
          fma_rd_slice[11:6],
          fma_rd_slice[17:12],
          u_dut.entry_valid[0],
          u_dut.entry_valid[1]
      );
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int q = 0; q < 3; q++) begin
        if (fma_rd_valid[q] && !seq_rd_ok[{fma_rd_tag[q*4+:4], fma_rd_slice[q*6+:6]}]) begin
          $display("ERROR %s: read without permission", group_name);
          group_errors++;
        end
      end
      if (fma_wr_valid && !seq_wr_ok[{fma_wr_tag, fma_wr_slice}]) begin
        $display("ERROR %s: write without permission", group_name);
        group_errors++;
      end
      if (fma_rdb_valid) pend_rd[fma_rdb_tag] <= pend_rd[fma_rdb_tag] & ~fma_rdb_slices;
      if (fma_wrb_valid) begin
        if ((fma_wrb_slices & ~pend_wr[fma_wrb_tag]) != 0) begin
          $display("ERROR %s: write broadcast of slices %h not pending for tag %0d", group_name,
                   fma_wrb_slices, fma_wrb_tag);
          group_errors++;
        end
        pend_wr[fma_wrb_tag] <= pend_wr[fma_wrb_tag] & ~fma_wrb_slices;
      end
      if (fma_cmp_valid) begin
        int u;
        u = uop_of_tag[fma_cmp_tag];
        if (fma_cmp_tag != head_tag || !live_tag[fma_cmp_tag]) begin
          $display("ERROR %s: completion of tag %0d out of order (head %0d)", group_name,
                   fma_cmp_tag, head_tag);
          group_errors++;
        end else if (fma_cmp_fflags != uop_flags[u]) begin
          $display("ERROR %s: uop %0d fflags %b, expected %b", group_name, u, fma_cmp_fflags,
                   uop_flags[u]);
          group_errors++;
        end
        live_tag[fma_cmp_tag] <= 1'b0;
        pend_rd[fma_cmp_tag] <= '0;
        pend_wr[fma_cmp_tag] <= '0;
        head_tag <= head_tag + 4'd1;
        completed <= completed + 1;
        last_cmp_cycle <= cycle;
      end
      if (seq_fma_valid && fma_ready) begin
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
      seq_fma_valid <= 1'b0;
      launch_wait   <= 0;
    end else if (seq_fma_valid && !fma_ready) begin
      seq_fma_valid <= 1'b1;
    end else begin
      int next;
      next = launched + ((seq_fma_valid && fma_ready) ? 1 : 0);
      seq_fma_valid <= 1'b0;
      if (launch_wait > 0) begin
        launch_wait <= launch_wait - 1;
      end else if (next < n_uops && (live + (seq_fma_valid && fma_ready ? 1 : 0)) < 16) begin
        seq_fma_valid <= 1'b1;
        seq_alu_uop   <= uops[next];
        seq_alu_tag   <= 4'(head_tag + 4'(live + ((seq_fma_valid && fma_ready) ? 1 : 0)));
        if (random_delays && $urandom % 3 == 0) launch_wait <= $urandom % 6;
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
  string kind;

  task automatic read_group(output bit got);
    int op, sew, vd, vs1, vs2, vm, vdw, vs2w, vs1en, vs2en, vdrd, scen, vl, vstart, frm, flags;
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
        void'($sscanf(line, "G %s %d", group_name, perf));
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

  task automatic run_group();
    int start;
    group_errors = 0;
    launched = 0;
    completed = 0;
    random_delays = !perf;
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
    while (completed < n_uops && cycle - start < GROUP_CYCLES) @(posedge clk);
    repeat (4) @(posedge clk);
    if (completed < n_uops) begin
      $display("ERROR %s: watchdog, %0d of %0d micro-ops completed", group_name, completed, n_uops);
      group_errors++;
    end
    for (int s = 0; s < 64; s++) begin
      if (vrf[s] !== expect_vrf[s]) begin
        if (group_errors < 8) begin
          $display("ERROR %s: slice %0d\n  got    %h\n  expect %h", group_name, s, vrf[s],
                   expect_vrf[s]);
        end
        group_errors++;
      end
    end
    if (perf) begin
      int  slices;
      real rate;
      slices = 0;
      for (int u = 0; u < n_uops; u++) slices += $countones(uop_wrset[u]);
      rate = real'(slices) / real'(last_cmp_cycle - first_launch_cycle + 1);
      $display("fma: %s sustained %0d slices in %0d cycles, %.3f slices per cycle", group_name,
               slices, last_cmp_cycle - first_launch_cycle + 1, rate);
      if (rate < 0.9) begin
        $display("ERROR %s: rate below 0.9 slices per cycle", group_name);
        group_errors++;
      end
    end
    if (group_errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL fma/%s (%0d errors)", group_name, group_errors);
    end
  endtask

  initial begin
    string path;
    bit got;
    cycle = 0;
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
