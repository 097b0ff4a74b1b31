// bv_seq testbench: random micro-op streams against behavioural units and a hazard model

module tb_seq;

  `include "bv_defs.vh"
  `include "bv_uop.vh"

  localparam int NRDB = 3;
  localparam int NWRB = 2;
  localparam int NCMP = 3;
  localparam int NUNITS = 8;
  localparam int UNIT_LD = 6;
  localparam int UNIT_ST = 7;
  localparam int MAX_OPS = 4096;
  localparam int WATCHDOG = 3000;

  // Unit behaviour
  localparam int MODE_IN_ORDER = 0;
  localparam int MODE_RANDOM = 1;
  localparam int MODE_AT_END = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  logic disp_iss_valid;
  logic seq_iss_ready;
  logic [BV_UOP_W-1:0] disp_iss_uop;
  logic [BV_TAG_W-1:0] seq_iss_tag;
  logic [5:0] seq_alu_valid;
  logic [5:0] alu_ready;
  logic [BV_UOP_W-1:0] seq_alu_uop;
  logic [BV_TAG_W-1:0] seq_alu_tag;
  logic seq_ld_valid;
  logic seq_st_valid;
  logic lsu_ld_ready;
  logic lsu_st_ready;
  logic [BV_UOP_W-1:0] seq_mem_uop;
  logic [BV_TAG_W-1:0] seq_mem_tag;
  logic [NRDB-1:0] unit_rdb_valid;
  logic [NRDB*BV_TAG_W-1:0] unit_rdb_tag;
  logic [NRDB*64-1:0] unit_rdb_slices;
  logic [NWRB-1:0] unit_wrb_valid;
  logic [NWRB*BV_TAG_W-1:0] unit_wrb_tag;
  logic [NWRB*64-1:0] unit_wrb_slices;
  logic [NCMP-1:0] unit_cmp_valid;
  logic [NCMP*BV_TAG_W-1:0] unit_cmp_tag;
  logic [NCMP*5-1:0] unit_cmp_fflags;
  logic [NCMP-1:0] unit_cmp_vxsat;
  logic [NUNITS*BV_TAG_W-1:0] unit_rdp_tag;
  logic [NUNITS*BV_TAG_W-1:0] unit_wrp_tag;
  logic [NUNITS*64-1:0] seq_rdp_ok;
  logic [NUNITS*64-1:0] seq_wrp_ok;
  logic [BV_TAG_W-1:0] seq_head_tag;
  logic cmpl_valid;
  logic [4:0] cmpl_fflags;
  logic cmpl_vxsat;
  logic seq_idle;

  bv_seq #(
      .NRDB(NRDB),
      .NWRB(NWRB),
      .NCMP(NCMP),
      .NRDP(NUNITS),
      .NWRP(NUNITS)
  ) dut (
      .*
  );

  // Random numbers, xorshift on a fixed seed per test
  longint unsigned rng_state;

  function automatic int unsigned rnd(int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return range == 0 ? 0 : int'(rng_state[47:16] % range);
  endfunction

  function automatic bit chance(int percent);
    return rnd(100) < percent;
  endfunction

  // Test knobs
  int knob_ops;
  int knob_mem_pct;
  int knob_v0_pct;
  int knob_mask_pct;
  int knob_sparse_pct;
  int knob_empty_pct;
  int knob_reg_lo;
  int knob_reg_hi;
  int knob_issue_pct;
  int knob_ready_pct;
  int knob_bc_pct;
  int knob_cmp_pct;
  int knob_lat_max;
  int knob_chain;
  int unit_mode[NUNITS];
  int unit_cap[NUNITS];
  int unit_reads[NUNITS];

  // Micro-ops in program order
  int op_unit[MAX_OPS];
  logic [63:0] op_rdset[MAX_OPS];
  logic [63:0] op_wrset[MAX_OPS];
  bit op_masked[MAX_OPS];
  logic [4:0] op_fflags[MAX_OPS];
  bit op_vxsat[MAX_OPS];
  logic [BV_UOP_W-1:0] op_uop[MAX_OPS];
  int op_tag[MAX_OPS];

  // Hazard model: slices not yet released, and completion, by program order
  logic [63:0] model_rd_pend[MAX_OPS];
  logic [63:0] model_wr_pend[MAX_OPS];
  bit model_done[MAX_OPS];

  // Unit model state per micro-op
  logic [63:0] unit_rd_left[MAX_OPS];
  logic [63:0] unit_wr_left[MAX_OPS];
  logic [63:0] unit_rd_bc[MAX_OPS];
  logic [63:0] unit_wr_bc[MAX_OPS];
  longint unit_wr_start[MAX_OPS];
  longint unit_last_bc[MAX_OPS];
  int unit_list[NUNITS][$];

  int tag_to_op[BV_NUM_TAGS];
  int next_issue;
  int next_alu_launch;
  int next_mem_launch;
  int next_report;
  int oldest_live;
  bit issue_presenting;
  longint cycle;
  longint last_progress;
  longint first_issue_cycle;
  longint last_issue_cycle;
  int errors;
  bit release_pending;
  int chained_reads;
  int bc_rotate;

  task automatic fail(string msg);
    if (errors < 10) $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  // Operand groups
  function automatic logic [63:0] group_set();
    int lmul_log;
    int regs;
    int base;
    logic [63:0] set;
    lmul_log = rnd(4);
    regs = 1 << lmul_log;
    base = knob_reg_lo + rnd(knob_reg_hi - knob_reg_lo + 1);
    base = base & ~(regs - 1);
    if (base + regs > 32) base = 32 - regs;
    set = '0;
    for (int r = base; r < base + regs; r++) set[2*r+:2] = 2'b11;
    if (chance(20)) set &= ~(64'd1 << (2 * base + 2 * regs - 1));
    return set;
  endfunction

  function automatic logic [63:0] sparse_set();
    logic [63:0] set;
    set = {rnd(32'hffff_ffff), rnd(32'hffff_ffff)};
    set &= {rnd(32'hffff_ffff), rnd(32'hffff_ffff)};
    set &= {rnd(32'hffff_ffff), rnd(32'hffff_ffff)};
    return set;
  endfunction

  task automatic make_op(int id);
    int unit;
    logic [63:0] rdset;
    logic [63:0] wrset;
    bit masked;
    logic [BV_UOP_W-1:0] uop;
    if (chance(knob_mem_pct)) unit = chance(50) ? UNIT_LD : UNIT_ST;
    else unit = rnd(6);
    masked = chance(knob_mask_pct);
    rdset  = '0;
    wrset  = '0;
    if (knob_chain != 0 && id > 0) begin
      rdset = op_wrset[id-1] | (chance(50) ? group_set() : '0);
      wrset = group_set();
    end else if (chance(knob_sparse_pct)) begin
      rdset = sparse_set();
      wrset = sparse_set();
    end else if (unit == UNIT_LD) begin
      wrset = group_set();
      if (chance(20)) rdset = group_set();
    end else if (unit == UNIT_ST) begin
      rdset = group_set();
    end else begin
      if (chance(80)) rdset |= group_set();
      if (chance(60)) rdset |= group_set();
      wrset = chance(knob_v0_pct) ? 64'h3 : group_set();
      if (chance(30)) rdset |= wrset;
    end
    if (unit == UNIT_ST) wrset = '0;
    if (masked) rdset |= 64'h3;
    if (chance(knob_empty_pct)) rdset = '0;
    if (chance(knob_empty_pct)) wrset = '0;
    uop = '0;
    for (int w = 0; w < BV_UOP_W; w += 32) uop[w+:32] = rnd(32'hffff_ffff);
    uop[BV_UOP_UNIT_LSB+:BV_UNIT_W] = unit[2:0];
    uop[BV_UOP_RDSET_LSB+:64] = rdset;
    uop[BV_UOP_WRSET_LSB+:64] = wrset;
    op_unit[id] = unit;
    op_rdset[id] = rdset;
    op_wrset[id] = wrset;
    op_masked[id] = masked && rdset[1:0] == 2'b11;
    op_fflags[id] = 5'(rnd(32));
    op_vxsat[id] = chance(30);
    op_uop[id] = uop;
  endtask

  function automatic int lowest(logic [63:0] set);
    for (int a = 0; a < 64; a++) if (set[a]) return a;
    return -1;
  endfunction

  function automatic int pick(logic [63:0] set, bit random_order);
    int count;
    int nth;
    if (!random_order) return lowest(set);
    count = $countones(set);
    if (count == 0) return -1;
    nth = rnd(count);
    for (int a = 0; a < 64; a++) begin
      if (set[a]) begin
        if (nth == 0) return a;
        nth--;
      end
    end
    return -1;
  endfunction

  // Hazard model checks, on program order only
  task automatic check_read(int id, int a);
    bit chained;
    chained = 1'b0;
    for (int o = oldest_live; o < id; o++) begin
      if (!model_done[o] && model_wr_pend[o][a]) begin
        fail($sformatf(
             "op %0d (tag %0d) reads slice %0d before older op %0d wrote it", id, op_tag[id], a, o
             ));
      end
      if (!model_done[o] && op_wrset[o][a]) chained = 1'b1;
    end
    if (chained) chained_reads++;
  endtask

  task automatic check_write(int id, int a);
    for (int o = oldest_live; o < id; o++) begin
      if (!model_done[o] && model_rd_pend[o][a]) begin
        fail($sformatf(
             "op %0d (tag %0d) writes slice %0d before older op %0d read it", id, op_tag[id], a, o
             ));
      end
      if (!model_done[o] && model_wr_pend[o][a]) begin
        fail($sformatf(
             "op %0d (tag %0d) writes slice %0d before older op %0d wrote it", id, op_tag[id], a, o
             ));
      end
    end
  endtask

  task automatic clear_inputs();
    disp_iss_valid = 1'b0;
    disp_iss_uop = '0;
    alu_ready = '0;
    lsu_ld_ready = 1'b0;
    lsu_st_ready = 1'b0;
    unit_rdb_valid = '0;
    unit_rdb_tag = '0;
    unit_rdb_slices = '0;
    unit_wrb_valid = '0;
    unit_wrb_tag = '0;
    unit_wrb_slices = '0;
    unit_cmp_valid = '0;
    unit_cmp_tag = '0;
    unit_cmp_fflags = '0;
    unit_cmp_vxsat = '0;
  endtask

  task automatic reset_model();
    next_issue = 0;
    next_alu_launch = 0;
    next_mem_launch = 0;
    next_report = 0;
    oldest_live = 0;
    issue_presenting = 1'b0;
    chained_reads = 0;
    bc_rotate = 0;
    first_issue_cycle = -1;
    last_issue_cycle = 0;
    for (int u = 0; u < NUNITS; u++) unit_list[u].delete();
    for (int t = 0; t < BV_NUM_TAGS; t++) tag_to_op[t] = -1;
  endtask

  function automatic bit is_alu(int id);
    return op_unit[id] < 6;
  endfunction

  // Unit accesses in this cycle, using this cycle's permissions
  // Each unit names on its permission ports the micro-op it reads for and the one it
  // writes for, then looks at the rows that come back.
  task automatic unit_accesses();
    int reader_of[NUNITS];
    int writer_of[NUNITS];
    for (int u = 0; u < NUNITS; u++) begin
      reader_of[u] = -1;
      writer_of[u] = -1;
      foreach (unit_list[u][i]) begin
        int id;
        id = unit_list[u][i];
        if (reader_of[u] < 0 && unit_rd_left[id] != '0) reader_of[u] = id;
        if (writer_of[u] < 0 && unit_wr_left[id] != '0) writer_of[u] = id;
      end
      unit_rdp_tag[u*BV_TAG_W+:BV_TAG_W] = reader_of[u] < 0 ? '0 : BV_TAG_W'(op_tag[reader_of[u]]);
      unit_wrp_tag[u*BV_TAG_W+:BV_TAG_W] = writer_of[u] < 0 ? '0 : BV_TAG_W'(op_tag[writer_of[u]]);
    end
    #1;

    for (int u = 0; u < NUNITS; u++) begin
      int reader;
      int writer;
      bit random_order;
      random_order = unit_mode[u] == MODE_RANDOM;
      reader = reader_of[u];
      writer = writer_of[u];

      // Reads
      if (reader >= 0) begin
        int budget;
        budget = 1 + rnd(unit_reads[u]);
        for (int n = 0; n < budget && unit_rd_left[reader] != '0; n++) begin
          int a;
          a = pick(unit_rd_left[reader], random_order);
          if (!seq_rdp_ok[u*64+a]) break;
          check_read(reader, a);
          unit_rd_left[reader][a] = 1'b0;
          if (unit_mode[u] != MODE_AT_END) unit_rd_bc[reader][a] = 1'b1;
          last_progress = cycle;
        end
        if (unit_rd_left[reader] == '0) unit_wr_start[reader] = cycle + 1 + rnd(knob_lat_max);
      end

      // Writes, one slice a cycle, after the micro-op has read everything
      if (writer >= 0 && unit_rd_left[writer] == '0 && cycle >= unit_wr_start[writer]) begin
        int a;
        a = pick(unit_wr_left[writer], random_order);
        if (seq_wrp_ok[u*64+a]) begin
          check_write(writer, a);
          unit_wr_left[writer][a] = 1'b0;
          if (unit_mode[u] != MODE_AT_END) unit_wr_bc[writer][a] = 1'b1;
          last_progress = cycle;
        end
      end
    end
  endtask

  // Broadcasts and completions presented in this cycle; the model releases them at once
  // because every check of this cycle has been made
  task automatic unit_reports();
    unit_rdb_valid = '0;
    unit_wrb_valid = '0;
    unit_cmp_valid = '0;
    bc_rotate++;
    for (int step = 0; step < NUNITS; step++) begin
      int u;
      u = (step + bc_rotate) % NUNITS;
      foreach (unit_list[u][i]) begin
        int id;
        logic [63:0] rd_send;
        id = unit_list[u][i];
        rd_send = unit_rd_bc[id];
        // v0 as a mask is released after the last data slice
        if (op_masked[id] && unit_rd_left[id] != '0) rd_send &= ~64'h3;
        if (rd_send != '0 && !unit_rdb_valid[u%NRDB] && chance(knob_bc_pct)) begin
          unit_rdb_valid[u%NRDB] = 1'b1;
          unit_rdb_tag[(u%NRDB)*BV_TAG_W+:BV_TAG_W] = BV_TAG_W'(op_tag[id]);
          unit_rdb_slices[(u%NRDB)*64+:64] = rd_send;
          unit_rd_bc[id] &= ~rd_send;
          model_rd_pend[id] &= ~rd_send;
          unit_last_bc[id] = cycle;
          last_progress = cycle;
        end
        if (unit_wr_bc[id] != '0 && !unit_wrb_valid[u%NWRB] && chance(knob_bc_pct)) begin
          unit_wrb_valid[u%NWRB] = 1'b1;
          unit_wrb_tag[(u%NWRB)*BV_TAG_W+:BV_TAG_W] = BV_TAG_W'(op_tag[id]);
          unit_wrb_slices[(u%NWRB)*64+:64] = unit_wr_bc[id];
          model_wr_pend[id] &= ~unit_wr_bc[id];
          unit_wr_bc[id] = '0;
          unit_last_bc[id] = cycle;
          last_progress = cycle;
        end
      end
    end
    for (int step = 0; step < NUNITS; step++) begin
      int u;
      int done_at;
      u = (step + bc_rotate) % NUNITS;
      done_at = -1;
      foreach (unit_list[u][i]) begin
        int id;
        id = unit_list[u][i];
        if (done_at < 0 && unit_rd_left[id] == '0 && unit_wr_left[id] == '0 &&
            unit_rd_bc[id] == '0 && unit_wr_bc[id] == '0 && unit_last_bc[id] < cycle &&
            !unit_cmp_valid[u%NCMP] && chance(
                knob_cmp_pct
            )) begin
          done_at = i;
          unit_cmp_valid[u%NCMP] = 1'b1;
          unit_cmp_tag[(u%NCMP)*BV_TAG_W+:BV_TAG_W] = BV_TAG_W'(op_tag[id]);
          unit_cmp_fflags[(u%NCMP)*5+:5] = op_fflags[id];
          unit_cmp_vxsat[u%NCMP] = op_vxsat[id];
          model_done[id] = 1'b1;
          model_rd_pend[id] = '0;
          model_wr_pend[id] = '0;
          last_progress = cycle;
        end
      end
      if (done_at >= 0) unit_list[u].delete(done_at);
    end
  endtask

  task automatic accept_launch(int u, int id, logic [BV_UOP_W-1:0] uop, int expected);
    if (id < 0) begin
      fail($sformatf("launch of unit %0d with a tag that holds no micro-op", u));
      return;
    end
    if (id != expected) fail($sformatf("unit %0d got op %0d, expected op %0d", u, id, expected));
    if (op_unit[id] != u)
      fail($sformatf("op %0d of unit %0d launched to unit %0d", id, op_unit[id], u));
    if (uop != op_uop[id]) fail($sformatf("op %0d launched with a changed micro-op", id));
    unit_list[u].push_back(id);
    unit_rd_left[id] = op_rdset[id];
    unit_wr_left[id] = op_wrset[id];
    unit_rd_bc[id] = '0;
    unit_wr_bc[id] = '0;
    unit_last_bc[id] = -1;
    unit_wr_start[id] = cycle + 1 + rnd(knob_lat_max);
    last_progress = cycle;
  endtask

  function automatic int next_of_kind(int from, bit alu);
    for (int id = from; id < next_issue; id++) if (is_alu(id) == alu) return id;
    return -1;
  endfunction

  // One clock cycle, run from the falling edge
  task automatic step_cycle(bit issue_enable);
    next_cycle();

    // Completion channel, reported in program order
    if (cmpl_valid) begin
      if (next_report >= next_issue) fail("completion reported with nothing issued");
      else begin
        if (!model_done[next_report])
          fail($sformatf("op %0d reported before it completed", next_report));
        if (cmpl_fflags != op_fflags[next_report] || cmpl_vxsat != op_vxsat[next_report]) begin
          fail($sformatf(
               "op %0d reported flags %0h/%0d, expected %0h/%0d",
               next_report,
               cmpl_fflags,
               cmpl_vxsat,
               op_fflags[next_report],
               op_vxsat[next_report]
               ));
        end
        tag_to_op[op_tag[next_report]] = -1;
        next_report++;
      end
    end
    while (oldest_live < next_issue && model_done[oldest_live]) oldest_live++;

    unit_accesses();
    unit_reports();

    // Issue, held stable until taken
    if (!issue_presenting && issue_enable && next_issue < knob_ops && chance(knob_issue_pct)) begin
      make_op(next_issue);
      issue_presenting = 1'b1;
    end
    disp_iss_valid = issue_presenting;
    if (issue_presenting) disp_iss_uop = op_uop[next_issue];

    // Unit readiness never looks at the valids
    for (int u = 0; u < 6; u++) begin
      alu_ready[u] = unit_list[u].size() < unit_cap[u] && chance(knob_ready_pct);
    end
    lsu_ld_ready = unit_list[UNIT_LD].size() < unit_cap[UNIT_LD] && chance(knob_ready_pct);
    lsu_st_ready = unit_list[UNIT_ST].size() < unit_cap[UNIT_ST] && chance(knob_ready_pct);

    #1;
    if (disp_iss_valid && seq_iss_ready) begin
      if (int'(seq_iss_tag) != next_issue % BV_NUM_TAGS)
        fail($sformatf("op %0d got tag %0d", next_issue, seq_iss_tag));
      if (tag_to_op[seq_iss_tag] >= 0)
        fail($sformatf("tag %0d reused while op %0d holds it", seq_iss_tag, tag_to_op[seq_iss_tag]
             ));
      op_tag[next_issue] = seq_iss_tag;
      tag_to_op[seq_iss_tag] = next_issue;
      model_rd_pend[next_issue] = op_rdset[next_issue];
      model_wr_pend[next_issue] = op_wrset[next_issue];
      model_done[next_issue] = 1'b0;
      if (first_issue_cycle < 0) first_issue_cycle = cycle;
      last_issue_cycle = cycle;
      next_issue++;
      issue_presenting = 1'b0;
      last_progress = cycle;
    end
    if ($countones(seq_alu_valid) > 1) fail("two ALU launches at once");
    for (int u = 0; u < 6; u++) begin
      if (seq_alu_valid[u] && alu_ready[u]) begin
        int expected;
        expected = next_of_kind(next_alu_launch, 1'b1);
        accept_launch(u, tag_to_op[seq_alu_tag], seq_alu_uop, expected);
        next_alu_launch = expected + 1;
      end
    end
    if ((seq_ld_valid && lsu_ld_ready) || (seq_st_valid && lsu_st_ready)) begin
      int expected;
      expected = next_of_kind(next_mem_launch, 1'b0);
      accept_launch(seq_ld_valid ? UNIT_LD : UNIT_ST, tag_to_op[seq_mem_tag], seq_mem_uop,
                    expected);
      next_mem_launch = expected + 1;
    end
  endtask

  // Runs the stream to the end and checks that everything drained
  task automatic run_stream();
    last_progress = cycle;
    while (next_report < knob_ops) begin
      step_cycle(1'b1);
      if (cycle - last_progress > WATCHDOG) begin
        fail($sformatf("watchdog: no progress, %0d issued, %0d reported", next_issue, next_report));
        return;
      end
      if (errors > 20) return;
    end
    for (int n = 0; n < 3; n++) step_cycle(1'b0);
    if (!seq_idle) fail("not idle after every completion was reported");
  endtask

  task automatic default_knobs(longint unsigned seed);
    rng_state = seed * 64'h9e37_79b9_7f4a_7c15 + 64'd1;
    knob_ops = 400;
    knob_mem_pct = 30;
    knob_v0_pct = 10;
    knob_mask_pct = 20;
    knob_sparse_pct = 0;
    knob_empty_pct = 5;
    knob_reg_lo = 0;
    knob_reg_hi = 31;
    knob_issue_pct = 80;
    knob_ready_pct = 80;
    knob_bc_pct = 70;
    knob_cmp_pct = 70;
    knob_lat_max = 6;
    knob_chain = 0;
    for (int u = 0; u < NUNITS; u++) begin
      unit_mode[u]  = MODE_IN_ORDER;
      unit_cap[u]   = u >= 6 ? 8 : 2;
      unit_reads[u] = 2;
    end
  endtask

  task automatic randomize_units();
    for (int u = 0; u < NUNITS; u++) begin
      unit_mode[u]  = rnd(3);
      unit_cap[u]   = u >= 6 ? 1 + rnd(8) : 1 + rnd(3);
      unit_reads[u] = 1 + rnd(3);
    end
  endtask

  task automatic do_reset();
    clear_inputs();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      #1;
      if (seq_iss_ready || seq_alu_valid != '0 || seq_ld_valid || seq_st_valid || cmpl_valid) begin
        fail("a valid or ready is high in reset");
      end
    end
    reset_model();
    release_pending = 1'b1;
  endtask

  // Reset ends at a falling edge, so inputs driven there meet the first cycle out of reset
  task automatic next_cycle();
    @(negedge clk);
    cycle++;
    if (release_pending) begin
      rst_n = 1'b1;
      release_pending = 1'b0;
    end
  endtask

  int passed;
  int failed;

  task automatic finish_test(string name);
    if (errors == 0) begin
      passed++;
      $display("PASS seq/%s (%0d cycles)", name, cycle);
    end else begin
      failed++;
      $display("FAIL seq/%s (%0d errors)", name, errors);
    end
  endtask

  task automatic start_test(longint unsigned seed);
    errors = 0;
    cycle  = 0;
    default_knobs(seed);
    do_reset();
  endtask

  // Tests
  task automatic test_random(string name, longint unsigned seed, int profile);
    start_test(seed);
    randomize_units();
    case (profile)
      0: ;
      1: begin
        knob_reg_lo = 8;
        knob_reg_hi = 15;
      end
      2: begin
        knob_sparse_pct = 60;
        knob_ready_pct  = 40;
      end
      3: begin
        knob_mem_pct = 70;
        knob_lat_max = 30;
        knob_bc_pct  = 20;
      end
      4: begin
        knob_issue_pct = 100;
        knob_ready_pct = 100;
        knob_bc_pct = 100;
        knob_cmp_pct = 100;
        knob_lat_max = 2;
      end
      default: begin
        knob_v0_pct   = 40;
        knob_mask_pct = 60;
        knob_reg_lo   = 0;
        knob_reg_hi   = 7;
      end
    endcase
    run_stream();
    finish_test(name);
  endtask

  // Dependent chain: every micro-op reads what the previous one writes
  task automatic test_chain();
    start_test(11);
    knob_chain = 1;
    knob_mem_pct = 0;
    knob_mask_pct = 0;
    knob_empty_pct = 0;
    knob_ready_pct = 100;
    knob_bc_pct = 100;
    knob_cmp_pct = 100;
    knob_issue_pct = 100;
    for (int u = 0; u < NUNITS; u++) unit_reads[u] = 1;
    run_stream();
    if (chained_reads == 0) fail("no read overlapped an older writer of its slice");
    $display("seq chain: %0d chained reads in %0d micro-ops", chained_reads, knob_ops);
    finish_test("chain");
  endtask

  // v0 written, read as a mask, and written again
  task automatic test_v0_mask();
    start_test(12);
    knob_v0_pct   = 50;
    knob_mask_pct = 70;
    knob_mem_pct  = 20;
    knob_reg_lo   = 0;
    knob_reg_hi   = 3;
    knob_lat_max  = 10;
    run_stream();
    finish_test("v0_mask");
  endtask

  // Slow loads hold every tag, and completions arrive out of order
  task automatic test_tag_pool();
    int max_live;
    start_test(13);
    knob_mem_pct = 60;
    knob_lat_max = 60;
    knob_issue_pct = 100;
    knob_cmp_pct = 30;
    unit_cap[UNIT_LD] = BV_NUM_TAGS / 2;
    unit_cap[UNIT_ST] = BV_NUM_TAGS / 2;
    max_live = 0;
    last_progress = cycle;
    while (next_report < knob_ops && cycle - last_progress <= WATCHDOG && errors <= 20) begin
      step_cycle(1'b1);
      if (next_issue - next_report > max_live) max_live = next_issue - next_report;
    end
    if (next_report < knob_ops) fail("stream did not drain");
    if (max_live < BV_NUM_TAGS)
      fail($sformatf("only %0d micro-ops were ever live at once", max_live));
    if (max_live > BV_NUM_TAGS + 1) fail($sformatf("%0d micro-ops live at once", max_live));
    finish_test("tag_pool");
  endtask

  // A unit that stops taking work fills its queue, then ready drops for its micro-ops
  task automatic test_queue_full();
    int accepted;
    start_test(14);
    knob_ops = 40;
    knob_mem_pct = 0;
    knob_issue_pct = 100;
    for (int id = 0; id < knob_ops; id++) begin
      make_op(id);
      op_unit[id] = 3;
      op_uop[id][BV_UOP_UNIT_LSB+:BV_UNIT_W] = 3'd3;
    end
    for (int n = 0; n < 30; n++) begin
      next_cycle();
      alu_ready = '0;
      lsu_ld_ready = 1'b0;
      lsu_st_ready = 1'b0;
      disp_iss_valid = 1'b1;
      disp_iss_uop = op_uop[next_issue];
      #1;
      if (disp_iss_valid && seq_iss_ready) begin
        op_tag[next_issue] = seq_iss_tag;
        tag_to_op[seq_iss_tag] = next_issue;
        model_rd_pend[next_issue] = op_rdset[next_issue];
        model_wr_pend[next_issue] = op_wrset[next_issue];
        model_done[next_issue] = 1'b0;
        next_issue++;
      end
    end
    accepted = next_issue;
    if (accepted != 8)
      fail($sformatf("%0d micro-ops accepted into a stalled queue of 8", accepted));
    if (!seq_alu_valid[3]) fail("queue head not presented to its unit");
    // Release the unit and drain; the rest of the stream is issued from the same table
    issue_presenting = 1'b1;
    last_progress = cycle;
    while (next_report < knob_ops && cycle - last_progress <= WATCHDOG && errors <= 20) begin
      next_cycle();
      if (cmpl_valid) begin
        if (cmpl_fflags != op_fflags[next_report]) fail("flags out of order");
        next_report++;
      end
      while (oldest_live < next_issue && model_done[oldest_live]) oldest_live++;
      unit_accesses();
      unit_reports();
      disp_iss_valid = next_issue < knob_ops;
      disp_iss_uop   = next_issue < knob_ops ? op_uop[next_issue] : '0;
      for (int u = 0; u < 6; u++) alu_ready[u] = unit_list[u].size() < unit_cap[u];
      #1;
      if (disp_iss_valid && seq_iss_ready) begin
        op_tag[next_issue] = seq_iss_tag;
        tag_to_op[seq_iss_tag] = next_issue;
        model_rd_pend[next_issue] = op_rdset[next_issue];
        model_wr_pend[next_issue] = op_wrset[next_issue];
        model_done[next_issue] = 1'b0;
        next_issue++;
        last_progress = cycle;
      end
      if (seq_alu_valid[3] && alu_ready[3]) begin
        accept_launch(3, tag_to_op[seq_alu_tag], seq_alu_uop, next_alu_launch);
        next_alu_launch++;
      end
    end
    if (next_report < knob_ops) fail("stream did not drain after the unit resumed");
    finish_test("queue_full");
  endtask

  // Independent micro-ops at full rate: one issue a cycle
  task automatic test_throughput();
    real rate;
    start_test(15);
    knob_ops = 600;
    knob_mem_pct = 25;
    knob_mask_pct = 0;
    knob_empty_pct = 100;
    knob_issue_pct = 100;
    knob_ready_pct = 100;
    knob_bc_pct = 100;
    knob_cmp_pct = 100;
    knob_lat_max = 0;
    for (int u = 0; u < NUNITS; u++) unit_cap[u] = u >= 6 ? 8 : 3;
    run_stream();
    rate = real'(knob_ops) / real'(last_issue_cycle - first_issue_cycle + 1);
    $display("figure: seq issue rate %.3f micro-ops a cycle (independent stream)", rate);
    if (rate < 0.9) fail($sformatf("issue rate %.3f below 0.9", rate));
    finish_test("throughput");
  endtask

  // Reset in mid-traffic, then a micro-op presented in the first cycle after reset
  task automatic test_reset_mid_traffic();
    start_test(16);
    randomize_units();
    last_progress = cycle;
    repeat (150) step_cycle(1'b1);
    if (next_issue < 20) fail("too little traffic before the reset");
    do_reset();
    // Both the model and the units start empty, like the design
    knob_ops = 200;
    make_op(0);
    issue_presenting = 1'b1;
    run_stream();
    finish_test("reset_mid_traffic");
  endtask

  // Reset is asserted with an edge at time 1 so the asynchronous reset takes effect
  initial begin
    passed = 0;
    failed = 0;
    cycle  = 0;
    clear_inputs();
    #1 rst_n = 1'b0;
    test_chain();
    test_v0_mask();
    test_tag_pool();
    test_queue_full();
    test_throughput();
    test_reset_mid_traffic();
    for (int n = 0; n < 12; n++) test_random($sformatf("random_%0d", n), 100 + n, n % 6);
    $display("seq: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "seq testbench failed");
    $finish;
  end

  // Cycle limit for the whole run
  initial begin
    #20_000_000;
    $display("FAIL seq/timeout");
    $display("seq: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "seq testbench timed out");
  end

endmodule
