// Random legal stimulus for the scoreboard harness, so its properties run in Verilator

module tb_bv_seq_sb_formal;

  localparam int TAGS = 32;
  localparam int LANES = 2;
  localparam int VLEN = 128;
  localparam int NRDB = 3;
  localparam int NWRB = 2;
  localparam int NCMP = 3;
  localparam int TAG_W = $clog2(TAGS);
  localparam int SLICES = 32 * VLEN / (LANES * 64);
  localparam int CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic alloc_valid;
  logic [SLICES-1:0] alloc_rdset;
  logic [SLICES-1:0] alloc_wrset;
  logic [NRDB-1:0] rdb_valid;
  logic [NRDB*TAG_W-1:0] rdb_tag;
  logic [NRDB*SLICES-1:0] rdb_slices;
  logic [NWRB-1:0] wrb_valid;
  logic [NWRB*TAG_W-1:0] wrb_tag;
  logic [NWRB*SLICES-1:0] wrb_slices;
  logic [NCMP-1:0] cmp_valid;
  logic [NCMP*TAG_W-1:0] cmp_tag;
  logic reclaim_req;
  logic [TAGS-1:0] env_busy;
  logic env_room;

  bv_seq_sb_formal #(
      .TAGS (TAGS),
      .LANES(LANES),
      .VLEN (VLEN),
      .NRDB (NRDB),
      .NWRB (NWRB),
      .NCMP (NCMP)
  ) u_harness (
      .*
  );

  // Fixed-seed xorshift
  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;

  function automatic int unsigned rnd(int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'(rng_state[47:16] % range);
  endfunction

  // A register group: a run of one to eight slices, as LMUL 1 to 8 would give
  function automatic logic [SLICES-1:0] group_set();
    int first;
    int len;
    logic [SLICES-1:0] set;
    first = rnd(SLICES);
    len   = 1 << rnd(4);
    set   = '0;
    for (int i = 0; i < len; i++) set[(first+i)%SLICES] = 1'b1;
    return set;
  endfunction

  function automatic logic [SLICES-1:0] some_slices();
    case (rnd(
        4
    ))
      0: return '1;
      1: return group_set();
      default: return SLICES'(1) << rnd(SLICES);
    endcase
  endfunction

  // Pick a busy tag, or report none
  function automatic int pick_busy(logic [TAGS-1:0] busy);
    int start;
    start = rnd(TAGS);
    for (int i = 0; i < TAGS; i++) begin
      if (busy[(start+i)%TAGS]) return (start + i) % TAGS;
    end
    return -1;
  endfunction

  int full_cycles;
  int blocked_cycles;
  int cmp_count;
  int resets;

  task automatic drive();
    logic [TAGS-1:0] left;
    int tag;
    alloc_valid = env_room && rnd(100) < 55;
    alloc_rdset = rnd(4) == 0 ? '0 : group_set() | group_set();
    alloc_wrset = rnd(6) == 0 ? '0 : group_set();
    for (int k = 0; k < NRDB; k++) begin
      tag = pick_busy(env_busy);
      rdb_valid[k] = tag >= 0 && rnd(100) < 40;
      rdb_tag[k*TAG_W+:TAG_W] = TAG_W'(tag < 0 ? 0 : tag);
      rdb_slices[k*SLICES+:SLICES] = some_slices();
    end
    for (int k = 0; k < NWRB; k++) begin
      tag = pick_busy(env_busy);
      wrb_valid[k] = tag >= 0 && rnd(100) < 40;
      wrb_tag[k*TAG_W+:TAG_W] = TAG_W'(tag < 0 ? 0 : tag);
      wrb_slices[k*SLICES+:SLICES] = some_slices();
    end
    left = env_busy;
    for (int k = 0; k < NCMP; k++) begin
      tag = pick_busy(left);
      cmp_valid[k] = tag >= 0 && rnd(100) < 8;
      cmp_tag[k*TAG_W+:TAG_W] = TAG_W'(tag < 0 ? 0 : tag);
      if (cmp_valid[k]) left[tag] = 1'b0;
    end
    reclaim_req = rnd(100) < 70;
  endtask

  initial begin
    alloc_valid = 1'b0;
    rdb_valid = '0;
    wrb_valid = '0;
    cmp_valid = '0;
    reclaim_req = 1'b0;
    full_cycles = 0;
    blocked_cycles = 0;
    cmp_count = 0;
    resets = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (rnd(20000) == 0) begin
        rst_n = 1'b0;
        resets++;
      end else begin
        rst_n = 1'b1;
      end
      drive();
      if (!env_room) full_cycles++;
      if (|(u_harness.g_slice[0].u_slice.older_rd & u_harness.live)) blocked_cycles++;
      cmp_count += $countones(cmp_valid);
    end
    $display("cycles %0d, full pool %0d, older hazards %0d, completions %0d, resets %0d", CYCLES,
             full_cycles, blocked_cycles, cmp_count, resets);
    if (full_cycles == 0 || blocked_cycles == 0 || cmp_count == 0 || resets == 0) begin
      $display("FAIL formal/sim_seq_sb (stimulus did not reach every case)");
      $fatal(1);
    end
    $display("PASS formal/sim_seq_sb");
    $finish;
  end

endmodule
