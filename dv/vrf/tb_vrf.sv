// bv_vrf unit test: data, byte enables, v0 mask bits and arbitration against a model

module tb_vrf;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int NRD = 6;
  localparam int NWR = 2;
  localparam int SLICES = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  logic [NRD-1:0] unit_rd_valid;
  logic [NRD*6-1:0] unit_rd_slice;
  logic [NRD*BV_TAG_W-1:0] unit_rd_tag;
  logic [NRD-1:0] unit_rd_mask_en;
  logic [NRD*9-1:0] unit_rd_mask_idx;
  logic [NRD-1:0] vrf_rd_grant;
  logic [NRD-1:0] vrf_rd_valid;
  logic [NRD*256-1:0] vrf_rd_data;
  logic [NRD*32-1:0] vrf_rd_mask;
  logic [NWR-1:0] unit_wr_valid;
  logic [NWR*6-1:0] unit_wr_slice;
  logic [NWR*BV_TAG_W-1:0] unit_wr_tag;
  logic [NWR*256-1:0] unit_wr_data;
  logic [NWR*32-1:0] unit_wr_be;
  logic [NWR-1:0] vrf_wr_grant;
  logic [BV_TAG_W-1:0] seq_head_tag;

  bv_vrf #(
      .NRD(NRD),
      .NWR(NWR)
  ) dut (
      .*
  );

  longint unsigned rng_state;

  function automatic int unsigned rnd(int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return range == 0 ? 0 : int'(rng_state[47:16] % range);
  endfunction

  function automatic logic [255:0] rnd_word();
    logic [255:0] word;
    for (int w = 0; w < 8; w++) word[w*32+:32] = rnd(32'hffff_ffff);
    return word;
  endfunction

  // Model: register contents and the reads in flight
  logic [255:0] model_mem[SLICES];
  bit model_known[SLICES];
  logic [255:0] expect_data[NRD][3];
  logic [31:0] expect_mask[NRD][3];
  bit expect_valid[NRD][3];
  bit expect_known[NRD][3];
  bit expect_mask_en[NRD][3];
  logic [NWR-1:0] wr_granted;
  bit model_run;
  int errors;
  int reads_checked;
  int masks_checked;
  longint cycle;

  task automatic fail(string msg);
    if (errors < 10) $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  function automatic logic [31:0] model_mask(int index);
    logic [511:0] v0;
    logic [ 31:0] bits;
    v0 = {model_mem[1], model_mem[0]};
    for (int b = 0; b < 32; b++) bits[b] = index + b < 512 ? v0[index+b] : 1'b0;
    return bits;
  endfunction

  function automatic bit mask_known(int index);
    for (int b = index; b < index + 32 && b < 512; b++) if (!model_known[b/256]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit beats(int tag_a, int tag_b, int index_a, int index_b);
    int age_a;
    int age_b;
    age_a = (tag_a - seq_head_tag) & (BV_NUM_TAGS - 1);
    age_b = (tag_b - seq_head_tag) & (BV_NUM_TAGS - 1);
    return age_a < age_b || (age_a == age_b && index_a < index_b);
  endfunction

  // Expected grants, computed from the requests alone
  task automatic check_grants();
    for (int i = 0; i < NRD; i++) begin
      bit win;
      win = unit_rd_valid[i] && model_run;
      for (int j = 0; j < NRD; j++) begin
        if (j != i && unit_rd_valid[j] && unit_rd_slice[j*6+:3] == unit_rd_slice[i*6+:3] && beats(
                unit_rd_tag[j*BV_TAG_W+:BV_TAG_W], unit_rd_tag[i*BV_TAG_W+:BV_TAG_W], j, i
            )) begin
          win = 1'b0;
        end
      end
      if (vrf_rd_grant[i] != win)
        fail($sformatf("read grant %0d is %0d, expected %0d", i, vrf_rd_grant[i], win));
    end
    for (int i = 0; i < NWR; i++) begin
      bit win;
      win = unit_wr_valid[i] && model_run;
      for (int j = 0; j < NWR; j++) begin
        if (j != i && unit_wr_valid[j] && unit_wr_slice[j*6+:3] == unit_wr_slice[i*6+:3] && beats(
                unit_wr_tag[j*BV_TAG_W+:BV_TAG_W], unit_wr_tag[i*BV_TAG_W+:BV_TAG_W], j, i
            )) begin
          win = 1'b0;
        end
      end
      if (vrf_wr_grant[i] != win)
        fail($sformatf("write grant %0d is %0d, expected %0d", i, vrf_wr_grant[i], win));
    end
  endtask

  // One cycle: check the data due now, apply this cycle's requests from the falling edge
  task automatic cycle_begin();
    @(negedge clk);
    cycle++;
    for (int i = 0; i < NRD; i++) begin
      if (vrf_rd_valid[i] != expect_valid[i][0]) begin
        fail($sformatf(
             "read port %0d valid %0d, expected %0d", i, vrf_rd_valid[i], expect_valid[i][0]));
      end else if (expect_valid[i][0]) begin
        if (expect_known[i][0] && vrf_rd_data[i*256+:256] !== expect_data[i][0]) begin
          fail($sformatf(
               "read port %0d data %h, expected %h", i, vrf_rd_data[i*256+:256], expect_data[i][0]
               ));
        end
        if (expect_mask[i][0] !== 'x && vrf_rd_mask[i*32+:32] !== expect_mask[i][0]) begin
          fail($sformatf(
               "read port %0d mask %h, expected %h", i, vrf_rd_mask[i*32+:32], expect_mask[i][0]));
        end
        if (expect_known[i][0]) reads_checked++;
        if (expect_mask[i][0] !== 'x && expect_mask_en[i][0]) masks_checked++;
      end
      expect_valid[i][0] = expect_valid[i][1];
      expect_data[i][0] = expect_data[i][1];
      expect_mask[i][0] = expect_mask[i][1];
      expect_known[i][0] = expect_known[i][1];
      expect_mask_en[i][0] = expect_mask_en[i][1];
      expect_valid[i][1] = 1'b0;
    end
  endtask

  // Called after the requests are driven
  task automatic cycle_end();
    #1;
    check_grants();
    for (int i = 0; i < NRD; i++) begin
      if (vrf_rd_grant[i]) begin
        int slice;
        int index;
        slice = unit_rd_slice[i*6+:6];
        index = unit_rd_mask_idx[i*9+:9];
        expect_valid[i][1] = 1'b1;
        expect_data[i][1] = model_mem[slice];
        expect_known[i][1] = model_known[slice];
        expect_mask_en[i][1] = unit_rd_mask_en[i];
        if (!unit_rd_mask_en[i]) expect_mask[i][1] = '0;
        else if (mask_known(index)) expect_mask[i][1] = model_mask(index);
        else expect_mask[i][1] = 'x;
      end
    end
    wr_granted = vrf_wr_grant;
    for (int i = 0; i < NWR; i++) begin
      if (vrf_wr_grant[i]) begin
        int slice;
        slice = unit_wr_slice[i*6+:6];
        for (int b = 0; b < 32; b++) begin
          if (unit_wr_be[i*32+b]) model_mem[slice][b*8+:8] = unit_wr_data[i*256+b*8+:8];
        end
        if (unit_wr_be[i*32+:32] == '1) model_known[slice] = 1'b1;
      end
    end
  endtask

  task automatic idle_inputs();
    unit_rd_valid   = '0;
    unit_rd_mask_en = '0;
    unit_wr_valid   = '0;
  endtask

  task automatic drain();
    repeat (3) begin
      cycle_begin();
      idle_inputs();
      cycle_end();
    end
  endtask

  task automatic set_read(int i, int slice, int tag, bit mask_en, int index);
    unit_rd_valid[i] = 1'b1;
    unit_rd_slice[i*6+:6] = 6'(slice);
    unit_rd_tag[i*BV_TAG_W+:BV_TAG_W] = BV_TAG_W'(tag);
    unit_rd_mask_en[i] = mask_en;
    unit_rd_mask_idx[i*9+:9] = 9'(index);
  endtask

  task automatic set_write(int i, int slice, int tag, logic [255:0] data, logic [31:0] be);
    unit_wr_valid[i] = 1'b1;
    unit_wr_slice[i*6+:6] = 6'(slice);
    unit_wr_tag[i*BV_TAG_W+:BV_TAG_W] = BV_TAG_W'(tag);
    unit_wr_data[i*256+:256] = data;
    unit_wr_be[i*32+:32] = be;
  endtask

  int passed;
  int failed;

  task automatic start_test(longint unsigned seed);
    errors = 0;
    reads_checked = 0;
    masks_checked = 0;
    rng_state = seed * 64'h9e37_79b9_7f4a_7c15 + 64'd1;
    idle_inputs();
    seq_head_tag = '0;
    for (int i = 0; i < NRD; i++) for (int s = 0; s < 3; s++) expect_valid[i][s] = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    model_run = 1'b1;
  endtask

  task automatic finish_test(string name, int min_reads, int min_masks);
    drain();
    if (reads_checked < min_reads) fail($sformatf("only %0d reads checked", reads_checked));
    if (masks_checked < min_masks) fail($sformatf("only %0d mask reads checked", masks_checked));
    if (errors == 0) begin
      passed++;
      $display("PASS vrf/%s (%0d reads, %0d masks checked)", name, reads_checked, masks_checked);
    end else begin
      failed++;
      $display("FAIL vrf/%s (%0d errors)", name, errors);
    end
  endtask

  // Every slice written whole, then read back on every port
  task automatic test_fill_readback();
    start_test(1);
    for (int s = 0; s < SLICES; s += 2) begin
      cycle_begin();
      idle_inputs();
      set_write(0, s, 0, rnd_word(), '1);
      set_write(1, s + 1, 0, rnd_word(), '1);
      cycle_end();
    end
    for (int s = 0; s < SLICES; s++) begin
      cycle_begin();
      idle_inputs();
      set_read(s % NRD, s, 0, 1'b0, 0);
      cycle_end();
    end
    finish_test("fill_readback", SLICES, 0);
  endtask

  // Partial writes keep the bytes that are not enabled
  task automatic test_byte_enables();
    start_test(2);
    for (int s = 0; s < SLICES; s++) begin
      cycle_begin();
      idle_inputs();
      set_write(0, s, 0, rnd_word(), '1);
      cycle_end();
    end
    for (int n = 0; n < 200; n++) begin
      int s;
      s = rnd(SLICES);
      cycle_begin();
      idle_inputs();
      set_write(n % NWR, s, 0, rnd_word(), rnd(32'hffff_ffff));
      cycle_end();
      cycle_begin();
      idle_inputs();
      set_read(rnd(NRD), s, 0, 1'b0, 0);
      cycle_end();
    end
    finish_test("byte_enables", 200, 0);
  endtask

  // Read in the cycle of a write sees the old value, the next cycle the new one
  task automatic test_write_read_timing();
    start_test(3);
    for (int s = 0; s < SLICES; s++) begin
      cycle_begin();
      idle_inputs();
      set_write(0, s, 0, rnd_word(), '1);
      cycle_end();
    end
    for (int n = 0; n < 100; n++) begin
      int s;
      s = rnd(SLICES);
      cycle_begin();
      idle_inputs();
      set_write(1, s, 0, rnd_word(), rnd(32'hffff_ffff));
      set_read(0, s, 0, 1'b0, 0);
      cycle_end();
      cycle_begin();
      idle_inputs();
      set_read(1, s, 0, 1'b0, 0);
      cycle_end();
    end
    finish_test("write_read_timing", 200, 0);
  endtask

  // Mask bits from the v0 shadow at every word offset, including past bit 511
  task automatic test_v0_mask();
    start_test(4);
    for (int s = 0; s < 4; s++) begin
      cycle_begin();
      idle_inputs();
      set_write(0, s, 0, rnd_word(), '1);
      cycle_end();
    end
    for (int index = 0; index < 512; index += 4) begin
      cycle_begin();
      idle_inputs();
      set_read(index / 4 % NRD, 2 + index % 62, 0, 1'b1, index);
      if (index % 32 == 0)
        set_write(index / 32 % NWR, index / 32 % 2, 0, rnd_word(), rnd(32'hffff_ffff));
      cycle_end();
    end
    for (int index = 0; index < 512; index += 4) begin
      cycle_begin();
      idle_inputs();
      set_read(0, 3, 0, 1'b1, index);
      set_read(5, 4, 0, 1'b0, index);
      cycle_end();
    end
    finish_test("v0_mask", 256, 256);
  endtask

  // Every requester on one bank with different ages: one grant a cycle, oldest first
  task automatic test_arbitration();
    int order[$];
    start_test(5);
    for (int s = 0; s < SLICES; s++) begin
      cycle_begin();
      idle_inputs();
      set_write(0, s, 0, rnd_word(), '1);
      cycle_end();
    end
    for (int head = 0; head < BV_NUM_TAGS; head += 5) begin
      bit pending[NRD];
      int tags[NRD];
      for (int i = 0; i < NRD; i++) begin
        pending[i] = 1'b1;
        tags[i] = (head + 2 * i + 3) % BV_NUM_TAGS;
      end
      tags[4] = tags[1];
      for (int n = 0; n < NRD; n++) begin
        cycle_begin();
        idle_inputs();
        seq_head_tag = BV_TAG_W'(head);
        for (int i = 0; i < NRD; i++) if (pending[i]) set_read(i, 8 * i + 5, tags[i], 1'b0, 0);
        for (int i = 0; i < NWR; i++)
        set_write(i, 8 * i + 5, (head + 7 * i) % BV_NUM_TAGS, rnd_word(), '1);
        cycle_end();
        for (int i = 0; i < NRD; i++) if (vrf_rd_grant[i]) pending[i] = 1'b0;
        if ($countones(vrf_rd_grant) != 1) fail("not exactly one read grant on a shared bank");
      end
    end
    finish_test("arbitration", 18, 0);
  endtask

  // Random traffic on every port, writers held until granted
  task automatic random_requests();
    if (rnd(8) == 0) seq_head_tag = BV_TAG_W'(rnd(BV_NUM_TAGS));
    for (int i = 0; i < NRD; i++) begin
      unit_rd_valid[i]   = 1'b0;
      unit_rd_mask_en[i] = 1'b0;
      if (rnd(100) < 60) set_read(i, rnd(SLICES), rnd(BV_NUM_TAGS), rnd(3) == 0, 4 * rnd(128));
    end
    for (int i = 0; i < NWR; i++) begin
      if (!unit_wr_valid[i] || wr_granted[i]) begin
        unit_wr_valid[i] = 1'b0;
        if (rnd(100) < 50) begin
          set_write(i, rnd(4) == 0 ? rnd(2) : rnd(SLICES), rnd(BV_NUM_TAGS), rnd_word(), rnd(4
                    ) == 0 ? '1 : rnd(32'hffff_ffff));
        end
      end
    end
  endtask

  task automatic fill_all();
    for (int s = 0; s < SLICES; s++) begin
      cycle_begin();
      idle_inputs();
      set_write(0, s, 0, rnd_word(), '1);
      cycle_end();
    end
  endtask

  task automatic test_random(string name, longint unsigned seed);
    start_test(seed);
    fill_all();
    wr_granted = '0;
    for (int n = 0; n < 3000; n++) begin
      cycle_begin();
      random_requests();
      cycle_end();
    end
    finish_test(name, 5000, 1000);
  endtask

  // Reset with reads in flight and requests held: nothing is granted in reset or in the
  // first cycle after it, reads in flight are dropped, and traffic then resumes
  task automatic test_reset_mid_traffic();
    start_test(20);
    fill_all();
    wr_granted = '0;
    for (int round = 0; round < 3; round++) begin
      for (int n = 0; n < 100; n++) begin
        cycle_begin();
        random_requests();
        cycle_end();
      end
      cycle_begin();
      rst_n = 1'b0;
      model_run = 1'b0;

      // A write granted in the last cycle before the reset may be lost with it
      for (int i = 0; i < NWR; i++) if (wr_granted[i]) model_known[unit_wr_slice[i*6+:6]] = 1'b0;
      for (int i = 0; i < NRD; i++) for (int s = 0; s < 3; s++) expect_valid[i][s] = 1'b0;
      random_requests();
      cycle_end();
      repeat (2) begin
        cycle_begin();
        random_requests();
        cycle_end();
      end
      cycle_begin();
      rst_n = 1'b1;
      random_requests();
      cycle_end();
      model_run = 1'b1;
      for (int n = 0; n < 100; n++) begin
        cycle_begin();
        random_requests();
        cycle_end();
      end
    end
    finish_test("reset_mid_traffic", 500, 100);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle  = 0;
    idle_inputs();
    seq_head_tag = '0;
    #1 rst_n = 1'b0;
    test_fill_readback();
    test_byte_enables();
    test_write_read_timing();
    test_v0_mask();
    test_arbitration();
    test_random("random_0", 10);
    test_random("random_1", 11);
    test_random("random_2", 12);
    test_reset_mid_traffic();
    $display("vrf: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "vrf test failed");
    $finish;
  end

  initial begin
    #5_000_000;
    $display("FAIL vrf/timeout");
    $display("vrf: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "vrf test timed out");
  end

endmodule
