// Random legal stimulus for the reorder buffer harness, so its properties run in Verilator

module tb_bv_lsu_lrb_formal;

  parameter int ENTRIES = 4;
  parameter int BEATS = 2;
  parameter int CYCLES = 500000;

  localparam int LANES = 2;
  localparam int ADDR_W = 56;
  localparam int DATA_W = LANES * 64;
  localparam int ID_W = $clog2(ENTRIES);
  localparam int BEAT_W = $clog2(BEATS);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic               alloc_valid;
  logic               alloc_null;
  logic [ BEAT_W-1:0] alloc_beats_m1;
  logic [ ADDR_W-1:0] alloc_addr;
  logic               fill_valid;
  logic [   ID_W-1:0] fill_id;
  logic [ DATA_W-1:0] fill_data;
  logic [        1:0] fill_resp;
  logic               abort;
  logic               beat_pop;
  logic               track_start;
  logic [ BEAT_W-1:0] track_beat;
  logic               env_alloc_ready;
  logic [ENTRIES-1:0] env_wait;
  logic               env_beat_valid;

  bv_lsu_lrb_formal #(
      .LANES  (LANES),
      .ENTRIES(ENTRIES),
      .BEATS  (BEATS),
      .ADDR_W (ADDR_W)
  ) u_harness (
      .*
  );

  // Fixed-seed xorshift
  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic int unsigned rnd(int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'(rng_state[47:16] % range);
  endfunction

  function automatic logic [63:0] rnd64();
    return {rnd(32'h1000_0000), rnd(16), rnd(32'h1000_0000), rnd(16)};
  endfunction

  // Pick a waiting entry, or report none
  function automatic int pick_wait(logic [ENTRIES-1:0] waiting);
    int start;
    start = rnd(ENTRIES);
    for (int i = 0; i < ENTRIES; i++) begin
      if (waiting[(start+i)%ENTRIES]) return (start + i) % ENTRIES;
    end
    return -1;
  endfunction

  // Traffic runs in phases of a few hundred cycles, so that the buffer fills up behind
  // a slow consumer or a late read, and drains again
  int alloc_pct;
  int fill_pct;
  int pop_pct;
  int phase_left;

  task automatic new_phase();
    int pick;
    pick = rnd(4);
    alloc_pct = pick == 0 ? 20 : 60 + rnd(40);
    fill_pct = pick == 1 ? 15 : 40 + rnd(60);
    pop_pct = pick == 2 ? 10 : 50 + rnd(51);
    phase_left = 50 + rnd(400);
  endtask

  task automatic drive();
    int entry;
    if (phase_left == 0) new_phase();
    phase_left--;

    alloc_valid = env_alloc_ready && rnd(100) < alloc_pct;
    alloc_null = rnd(10) == 0;
    alloc_beats_m1 = BEAT_W'(rnd(BEATS));
    alloc_addr = ADDR_W'(rnd64());

    entry = pick_wait(env_wait);
    fill_valid = entry >= 0 && rnd(100) < fill_pct;
    fill_id = ID_W'(entry < 0 ? 0 : entry);
    for (int w = 0; w < DATA_W / 64; w++) fill_data[w*64+:64] = rnd64();
    case (rnd(
        20
    ))
      0: fill_resp = 2'd2;
      1: fill_resp = 2'd3;
      2: fill_resp = 2'd1;
      default: fill_resp = 2'd0;
    endcase

    // A bus reset takes no read beat or read allocation in its cycle
    abort = rnd(2000) == 0;
    if (abort) begin
      fill_valid  = 1'b0;
      alloc_valid = alloc_valid && alloc_null;
    end

    beat_pop = env_beat_valid && rnd(100) < pop_pct;
    track_start = rnd(3) == 0;
    track_beat = BEAT_W'(rnd(BEATS));
  endtask

  int full_cycles;
  int tail_wraps;
  int head_wraps;
  int checked_beats;
  int error_fills;
  int resets;
  int aborts;
  logic [ID_W-1:0] last_tail;
  logic [ID_W-1:0] last_head;

  initial begin
    alloc_valid = 1'b0;
    fill_valid = 1'b0;
    abort = 1'b0;
    beat_pop = 1'b0;
    track_start = 1'b0;
    phase_left = 0;
    full_cycles = 0;
    tail_wraps = 0;
    head_wraps = 0;
    checked_beats = 0;
    error_fills = 0;
    resets = 0;
    aborts = 0;
    last_tail = '0;
    last_head = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // pointer wraps seen at the last edge
      if (rst_n && u_harness.dut.lrb_tail_q < last_tail) tail_wraps++;
      if (rst_n && u_harness.dut.lrb_head_q < last_head) head_wraps++;
      last_tail = u_harness.dut.lrb_tail_q;
      last_head = u_harness.dut.lrb_head_q;

      if (rnd(20000) == 0) begin
        rst_n = 1'b0;
        resets++;
      end else begin
        rst_n = 1'b1;
      end
      drive();
      if (rst_n && u_harness.dut.lrb_valid_q == '1) full_cycles++;
      if (rst_n && u_harness.track_out) checked_beats++;
      if (rst_n && fill_valid && fill_resp[1]) error_fills++;
      if (rst_n && abort && env_wait != '0) aborts++;
    end
    $display("entries %0d, beats %0d, cycles %0d, full %0d, tail wraps %0d, head wraps %0d",
             ENTRIES, BEATS, CYCLES, full_cycles, tail_wraps, head_wraps);
    $display("tracked beats checked %0d, error beats %0d, resets %0d, aborts of owed reads %0d",
             checked_beats, error_fills, resets, aborts);
    if (full_cycles < 1000 || tail_wraps < 1000 || head_wraps < 1000 || checked_beats < 1000 ||
        error_fills == 0 || resets == 0 || aborts < 10) begin
      $display("FAIL formal/sim_lrb_%0dx%0d (stimulus did not reach every case)", ENTRIES, BEATS);
      $fatal(1);
    end
    $display("PASS formal/sim_lrb_%0dx%0d", ENTRIES, BEATS);
    $finish;
  end

endmodule
