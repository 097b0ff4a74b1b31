// bv_dot testbench: behavioural register file and sequencer permissions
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
  logic [3:0] seq_alu_tag;
  logic [16*64-1:0] seq_rd_ok;
  logic [16*64-1:0] seq_wr_ok;
  logic [1:0] dot_rd_valid;
  logic [1:0] dot_rd_mask_en;
  logic [2*6-1:0] dot_rd_slice;
  logic [2*4-1:0] dot_rd_tag;
  logic [2*9-1:0] dot_rd_mask_idx;
  logic [1:0] vrf_rd_grant;
  logic [1:0] vrf_rd_valid;
  logic [2*256-1:0] vrf_rd_data;
  logic [2*32-1:0] vrf_rd_mask;
  logic dot_wr_valid;
  logic [5:0] dot_wr_slice;
  logic [3:0] dot_wr_tag;
  logic [255:0] dot_wr_data;
  logic [31:0] dot_wr_be;
  logic vrf_wr_grant;
  logic dot_rdb_valid;
  logic [3:0] dot_rdb_tag;
  logic [63:0] dot_rdb_slices;
  logic dot_wrb_valid;
  logic [3:0] dot_wrb_tag;
  logic [63:0] dot_wrb_slices;
  logic dot_cmp_valid;
  logic [3:0] dot_cmp_tag;
  logic [4:0] dot_cmp_fflags;

  bv_dot u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_dot_valid(seq_dot_valid),
      .dot_ready(dot_ready),
      .seq_alu_uop(seq_alu_uop),
      .seq_alu_tag(seq_alu_tag),
      .seq_rd_ok(seq_rd_ok),
      .seq_wr_ok(seq_wr_ok),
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
  logic [255:0] vrf[64];
  logic [255:0] init_vrf[64];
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
  int uop_of_tag[16];
  logic [3:0] head_tag;
  int live;
  logic [63:0] pend_rd[16];
  logic [63:0] pend_wr[16];
  logic [63:0] written[16];
  logic live_tag[16];
  int cycle;
  int cmp_cycle[MAX_UOPS];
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

  // Register file reads: one per bank a cycle, banks taken by other units at random
  logic [7:0] bank_blocked;
  logic [1:0] grant_coin;
  always_ff @(posedge clk) begin
    bank_blocked <= random_delays ? 8'($urandom) & 8'($urandom) : 8'd0;
    grant_coin   <= random_delays ? 2'($urandom) | 2'($urandom) : 2'b11;
  end

  always_comb begin
    logic [7:0] used;
    logic [3:0] age  [2];
    used = bank_blocked;
    vrf_rd_grant = 2'd0;
    for (int q = 0; q < 2; q++) age[q] = dot_rd_tag[q*4+:4] - head_tag;
    for (int a = 0; a < 16; a++) begin
      for (int q = 0; q < 2; q++) begin
        if (rst_n && dot_rd_valid[q] && age[q] == 4'(a) && grant_coin[q] &&
            !used[dot_rd_slice[q*6+:3]]) begin
          vrf_rd_grant[q] = 1'b1;
          used[dot_rd_slice[q*6+:3]] = 1'b1;
        end
      end
    end
  end

  logic [  1:0] rd_v1;
  logic [255:0] rd_d1 [2];
  always_ff @(posedge clk) begin
    for (int q = 0; q < 2; q++) begin
      rd_v1[q] <= rst_n && vrf_rd_grant[q];
      rd_d1[q] <= vrf[dot_rd_slice[q*6+:6]];
      vrf_rd_valid[q] <= rd_v1[q] && rst_n;
      vrf_rd_data[q*256+:256] <= rd_d1[q];
      vrf_rd_mask[q*32+:32] <= 32'($urandom);
    end
  end

  // Register file write
  logic wr_coin;
  always_ff @(posedge clk) wr_coin <= random_delays ? ($urandom % 4 != 0) : 1'b1;
  assign vrf_wr_grant = rst_n && dot_wr_valid && wr_coin;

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

  always_ff @(posedge clk) begin
    if (vrf_wr_grant) begin
      if ($test$plusargs("trace"))
        $display(
            "%0d write slice %0d tag %0d be %h data %h",
            cycle,
            dot_wr_slice,
            dot_wr_tag,
            dot_wr_be,
            dot_wr_data
        );
      for (int b = 0; b < 32; b++) begin
        if (dot_wr_be[b]) vrf[dot_wr_slice][b*8+:8] <= dot_wr_data[b*8+:8];
      end
    end
  end

  // Sequencer bookkeeping and protocol checks
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int q = 0; q < 2; q++) begin
        if (dot_rd_valid[q] && !seq_rd_ok[{dot_rd_tag[q*4+:4], dot_rd_slice[q*6+:6]}]) begin
          $display("ERROR %s: read without permission", group_name);
          group_errors++;
        end
      end
      if (dot_wr_valid && !seq_wr_ok[{dot_wr_tag, dot_wr_slice}]) begin
        $display("ERROR %s: write without permission", group_name);
        group_errors++;
      end

      // A destination slice is written once, with all its bytes
      if (vrf_wr_grant) begin
        int u;
        u = uop_of_tag[dot_wr_tag];
        if (written[dot_wr_tag][dot_wr_slice]) begin
          $display("ERROR %s: uop %0d wrote slice %0d twice", group_name, u, dot_wr_slice);
          group_errors++;
        end
        if (dot_wr_be != expected_be(u, int'(dot_wr_slice))) begin
          $display("ERROR %s: uop %0d slice %0d byte enables %h, expected %h", group_name, u,
                   dot_wr_slice, dot_wr_be, expected_be(u, int'(dot_wr_slice)));
          group_errors++;
        end
        written[dot_wr_tag][dot_wr_slice] <= 1'b1;
      end

      if (dot_rdb_valid) begin
        if ((dot_rdb_slices & ~pend_rd[dot_rdb_tag]) != 0) begin
          $display("ERROR %s: read broadcast of slices %h not pending for tag %0d", group_name,
                   dot_rdb_slices, dot_rdb_tag);
          group_errors++;
        end
        pend_rd[dot_rdb_tag] <= pend_rd[dot_rdb_tag] & ~dot_rdb_slices;
      end
      if (dot_wrb_valid) begin
        if ((dot_wrb_slices & ~pend_wr[dot_wrb_tag]) != 0) begin
          $display("ERROR %s: write broadcast of slices %h not pending for tag %0d", group_name,
                   dot_wrb_slices, dot_wrb_tag);
          group_errors++;
        end
        pend_wr[dot_wrb_tag] <= pend_wr[dot_wrb_tag] & ~dot_wrb_slices;
      end
      if (dot_cmp_valid) begin
        int u;
        u = uop_of_tag[dot_cmp_tag];
        if (dot_cmp_tag != head_tag || !live_tag[dot_cmp_tag]) begin
          $display("ERROR %s: completion of tag %0d out of order (head %0d)", group_name,
                   dot_cmp_tag, head_tag);
          group_errors++;
        end else begin
          if (dot_cmp_fflags != uop_flags[u]) begin
            $display("ERROR %s: uop %0d fflags %b, expected %b", group_name, u, dot_cmp_fflags,
                     uop_flags[u]);
            group_errors++;
          end
          if ((pend_rd[dot_cmp_tag] & ~(dot_rdb_valid && dot_rdb_tag == dot_cmp_tag ?
                                          dot_rdb_slices : 64'd0)) != 0 ||
              pend_wr[dot_cmp_tag] != 0) begin
            $display("ERROR %s: uop %0d completed with slices pending (read %h, write %h)",
                     group_name, u, pend_rd[dot_cmp_tag], pend_wr[dot_cmp_tag]);
            group_errors++;
          end
        end
        live_tag[dot_cmp_tag] <= 1'b0;
        pend_rd[dot_cmp_tag] <= '0;
        pend_wr[dot_cmp_tag] <= '0;
        head_tag <= head_tag + 4'd1;
        completed <= completed + 1;
        cmp_cycle[u] <= cycle;
      end
      if (seq_dot_valid && dot_ready) begin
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
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_dot_valid <= 1'b0;
      launch_wait   <= 0;
    end else if (seq_dot_valid && !dot_ready) begin
      seq_dot_valid <= 1'b1;
    end else begin
      int next;
      int now_live;
      next = launched + ((seq_dot_valid && dot_ready) ? 1 : 0);
      now_live = live + ((seq_dot_valid && dot_ready) ? 1 : 0);
      seq_dot_valid <= 1'b0;
      if (launch_wait > 0) begin
        launch_wait <= launch_wait - 1;
      end else if (next < n_uops && now_live < 16) begin
        seq_dot_valid <= 1'b1;
        seq_alu_uop   <= uops[next];
        seq_alu_tag   <= 4'(head_tag + 4'(now_live));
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
        n_uops++;
      end else if (line[0] == "X") begin
        return;
      end
    end
  endtask

  // Reset the unit and the bookkeeping, then load the register file
  task automatic reset_all();
    #1 rst_n = 1'b0;
    for (int t = 0; t < 16; t++) begin
      live_tag[t] = 1'b0;
      pend_rd[t]  = '0;
      pend_wr[t]  = '0;
    end
    launched  = 0;
    completed = 0;
    head_tag  = 4'($urandom % 16);
    for (int s = 0; s < 64; s++) vrf[s] = init_vrf[s];
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic run_group(bit mid_reset);
    int start;
    group_errors  = 0;
    random_delays = !perf;

    // A run cut short by reset must leave the unit ready for a clean rerun
    if (mid_reset) begin
      reset_all();
      repeat ($urandom_range(20, 120)) @(posedge clk);
    end
    reset_all();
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
    if (perf && completed == n_uops && n_uops > 2) begin
      int  vertices;
      int  cycles;
      real rate;
      vertices = 0;
      for (int u = 1; u < n_uops - 1; u++) begin
        vertices += int'(uops[u+1][BV_UOP_VL_LSB+:BV_VL_W]) / 4;
      end
      cycles = cmp_cycle[n_uops-1] - cmp_cycle[1];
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
    cycle = 0;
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
