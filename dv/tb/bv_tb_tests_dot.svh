// Top-level tests of vftrv4 and vfdot4, included in tb_top through bv_tb_tests.svh

localparam longint unsigned DOT_IN = 64'h0050_0000;
localparam longint unsigned DOT_OUT = 64'h0060_0000;
localparam longint unsigned VERTEX_IN = 64'h0080_0000;
localparam longint unsigned VERTEX_OUT = 64'h0090_0000;

localparam logic [31:0] FP32_ONE = 32'h3f80_0000;

// Last write response, the end of a measured store stream
longint unsigned last_bresp_cycle;
always @(posedge clk) if (axi_bvalid && axi_bready) last_bresp_cycle = cycle;

// Memory images
function automatic void put_words32(longint unsigned va, logic [31:0] words[$]);
  for (int i = 0; i < words.size(); i += 2)
  u_core.preload(va + 4 * i, {i + 1 < words.size() ? words[i+1] : 32'd0, words[i]});
endfunction

function automatic void put_halves(longint unsigned va, logic [15:0] halves[$]);
  for (int i = 0; i < halves.size(); i += 4) begin
    logic [63:0] data = '0;
    for (int j = 0; j < 4; j++) if (i + j < halves.size()) data[16*j+:16] = halves[i+j];
    u_core.preload(va + 2 * i, data);
  end
endfunction

function automatic logic [31:0] read_word32(longint unsigned va);
  logic [31:0] word;
  for (int b = 0; b < 4; b++) word[8*b+:8] = vmem_read(va + b);
  return word;
endfunction

// FP32 operands
function automatic logic [31:0] fp32_bits(bit sign, int biased, logic [22:0] fraction);
  /*verilator no_inline_task*/
  return {sign, 8'(biased), fraction};
endfunction

function automatic bit coin();
  return 1'($urandom_range(0, 1));
endfunction

function automatic logic [31:0] fp32_special();
  logic [31:0] list[10] = '{
      32'h7f80_0000,
      32'hff80_0000,
      32'h7fc0_0000,
      32'h7f80_0001,
      32'hffa0_0000,
      32'h0000_0000,
      32'h8000_0000,
      32'h0000_0001,
      32'h7f7f_ffff,
      FP32_ONE
  };
  return list[$urandom_range(0, 9)];
endfunction

// Four exact FP32 products of one hard kind, in random order
function automatic void hard_products(int kind, output logic [31:0] p[4]);
  int e;
  bit s = coin();
  logic [22:0] m = 23'($urandom);
  for (int i = 0; i < 4; i++) p[i] = 32'd0;
  case (kind)
    // Tie at half an ulp, sometimes broken by a term below the window
    1: begin
      e = $urandom_range(130, 220);
      p[0] = fp32_bits(s, e, m);
      p[1] = fp32_bits(coin(), e - 24, 23'd0);
      if (coin()) p[2] = fp32_bits(coin(), e - 24 - $urandom_range(70, 100), 23'($urandom));
    end
    // One plus a term far below half an ulp (the directed-rounding case)
    2: begin
      e = $urandom_range(40, 250);
      p[0] = fp32_bits(s, e, 23'd0);
      p[1] = fp32_bits(s, e - 30, 23'd0);
    end
    // Exact cancellation of the two largest products
    3: begin
      e = $urandom_range(70, 200);
      p[0] = fp32_bits(s, e, m);
      p[1] = fp32_bits(!s, e, m);
      p[2] = fp32_bits(coin(), e - $urandom_range(0, 40), 23'($urandom));
      if (coin()) p[3] = fp32_bits(coin(), e - $urandom_range(20, 60), 23'($urandom));
    end
    // Near cancellation
    4: begin
      e = $urandom_range(70, 200);
      p[0] = fp32_bits(s, e, m);
      p[1] = fp32_bits(!s, e, coin() ? m + 23'd1 : m - 23'd1);
      if (coin()) p[2] = fp32_bits(coin(), e - $urandom_range(10, 50), 23'($urandom));
    end
    // After a cancellation only a term at the window edge is left
    5: begin
      int d = $urandom_range(92, 99);
      e = $urandom_range(110, 250);
      p[0] = fp32_bits(s, e, m);
      p[1] = fp32_bits(!s, e, m);
      p[2] = fp32_bits(coin(), e - d, 23'($urandom));
      if (coin()) p[3] = fp32_bits(coin(), e - d - $urandom_range(0, 3), 23'($urandom));
    end
    // Subnormal products
    6: for (int i = 0; i < 4; i++) p[i] = fp32_bits(coin(), $urandom_range(0, 2), 23'($urandom));
    // Overflow
    7: begin
      for (int i = 0; i < 4; i++) p[i] = fp32_bits(s, $urandom_range(250, 254), 23'($urandom));
      if (coin()) p[3][31] = !s;
    end
    // Tiny difference near the subnormal boundary
    8: begin
      e = $urandom_range(20, 40);
      p[0] = fp32_bits(s, e, m);
      p[1] = fp32_bits(!s, e, 23'($urandom));
      if (coin()) p[2] = fp32_bits(coin(), $urandom_range(0, 3), 23'($urandom));
    end
    default: for (int i = 0; i < 4; i++) p[i] = random_fp32(90, 165);
  endcase
  for (int i = 3; i > 0; i--) begin
    int j = $urandom_range(0, i);
    logic [31:0] swap = p[i];
    p[i] = p[j];
    p[j] = swap;
  end
endfunction

// Four FP32 pairs: hard products split as p x 1, special operands or random pairs
function automatic void hard_pairs(output logic [31:0] a[4], output logic [31:0] b[4]);
  int kind = $urandom_range(0, 10);
  logic [31:0] p[4];
  if (kind == 9) begin
    for (int i = 0; i < 4; i++) begin
      a[i] = coin() ? fp32_special() : random_fp32(100, 150);
      b[i] = coin() ? fp32_special() : random_fp32(100, 150);
    end
  end else if (kind == 10) begin
    for (int i = 0; i < 4; i++) begin
      a[i] = random_fp32(40, 210);
      b[i] = $urandom_range(0, 7) == 0 ? fp32_bits(coin(), 0, 23'($urandom)) : random_fp32(40, 210);
    end
  end else begin
    hard_products(kind, p);
    for (int i = 0; i < 4; i++) begin
      if (coin()) begin
        a[i] = p[i];
        b[i] = FP32_ONE;
      end else begin
        a[i] = FP32_ONE;
        b[i] = p[i];
      end
    end
  end
endfunction

// Half-width operands, read as FP16 or as BF16
function automatic logic [15:0] half_random();
  int pick = $urandom_range(0, 99);
  logic [15:0] specials[10] = '{
      16'h7c00,
      16'hfc00,
      16'h7e00,
      16'h7c01,
      16'h7f80,
      16'h7fc0,
      16'h7f81,
      16'h0000,
      16'h8000,
      16'h0001
  };
  if (pick < 5) return specials[$urandom_range(0, 9)];
  if (pick < 12) return {coin(), 5'd0, 10'($urandom)};
  return {coin(), 5'($urandom_range(6, 24)), 10'($urandom)};
endfunction

function automatic void half_pairs(output logic [15:0] a[4], output logic [15:0] b[4]);
  int kind = $urandom_range(0, 4);
  for (int i = 0; i < 4; i++) begin
    a[i] = half_random();
    b[i] = half_random();
  end
  case (kind)
    // Cancellation of one pair against another
    1: begin
      a[1] = a[0] ^ 16'h8000;
      b[1] = b[0];
    end
    // FP16 tie: a product in [1, 2) plus 2^-24
    2: begin
      a[0] = {6'b001111, 10'($urandom)};
      b[0] = 16'h3c00;
      a[1] = {coin(), 15'h0c00};
      b[1] = 16'h0c00;
      a[2] = 16'h0000;
      a[3] = 16'h0000;
    end
    default: ;
  endcase
endfunction

// Exact cancellation: products 2, -2, 1 and 0 give exactly 1
task automatic test_dot4_cancel();
  logic [31:0] fp32_a[$];
  logic [31:0] fp32_b[$];
  logic [15:0] fp16_a[$];
  logic [15:0] fp16_b[$];
  logic [15:0] bf16_a[$];
  logic [15:0] bf16_b[$];
  // Factorizations of each product (FP32, FP16, BF16 encodings)
  logic [31:0] f32[4][3][2] = '{
      '{'{32'h4000_0000, FP32_ONE}, '{FP32_ONE, 32'h4000_0000}, '{32'h4080_0000, 32'h3f00_0000}},
      '{'{32'hc000_0000, FP32_ONE}, '{FP32_ONE, 32'hc000_0000}, '{32'hc100_0000, 32'h3e80_0000}},
      '{'{FP32_ONE, FP32_ONE}, '{32'h3f00_0000, 32'h4000_0000}, '{32'h4080_0000, 32'h3e80_0000}},
      '{'{32'h0000_0000, 32'hc040_0000}, '{32'hc040_0000, 32'h0000_0000}, '{32'h0, FP32_ONE}}
  };
  logic [15:0] f16[4][3][2] = '{
      '{'{16'h4000, 16'h3c00}, '{16'h3c00, 16'h4000}, '{16'h4400, 16'h3800}},
      '{'{16'hc000, 16'h3c00}, '{16'h3c00, 16'hc000}, '{16'hc800, 16'h3400}},
      '{'{16'h3c00, 16'h3c00}, '{16'h3800, 16'h4000}, '{16'h4400, 16'h3400}},
      '{'{16'h0000, 16'hc200}, '{16'hc200, 16'h0000}, '{16'h0000, 16'h3c00}}
  };
  logic [15:0] fbf[4][3][2] = '{
      '{'{16'h4000, 16'h3f80}, '{16'h3f80, 16'h4000}, '{16'h4080, 16'h3f00}},
      '{'{16'hc000, 16'h3f80}, '{16'h3f80, 16'hc000}, '{16'hc100, 16'h3e80}},
      '{'{16'h3f80, 16'h3f80}, '{16'h3f00, 16'h4000}, '{16'h4080, 16'h3e80}},
      '{'{16'h0000, 16'hc040}, '{16'hc040, 16'h0000}, '{16'h0000, 16'h3f80}}
  };
  int order[4];
  int unsigned wrong = 0;

  // 24 orders of the four products, each with random factorizations
  for (int g = 0; g < 32; g++) begin
    order = '{0, 1, 2, 3};
    for (int i = 3; i > 0; i--) begin
      int j = $urandom_range(0, i);
      int swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    if (g < 24) begin
      int rest = g;
      int pool[$] = '{0, 1, 2, 3};
      for (int i = 0; i < 4; i++) begin
        int pick = rest % (4 - i);
        rest = rest / (4 - i);
        order[i] = pool[pick];
        pool.delete(pick);
      end
    end
    for (int i = 0; i < 4; i++) begin
      int f = $urandom_range(0, 2);
      fp32_a.push_back(f32[order[i]][f][0]);
      fp32_b.push_back(f32[order[i]][f][1]);
      fp16_a.push_back(f16[order[i]][f][0]);
      fp16_b.push_back(f16[order[i]][f][1]);
      bf16_a.push_back(fbf[order[i]][f][0]);
      bf16_b.push_back(fbf[order[i]][f][1]);
    end
    // The last FP32 groups scale the cancelling pair up to 2^41, still inside the window
    if (g >= 24) begin
      int at = fp32_a.size() - 4;
      int shift = g - 24;
      for (int i = 0; i < 4; i++) begin
        if (order[i] < 2) begin
          fp32_a[at+i] = fp32_bits(order[i] == 1, 127 + 20 + shift, 23'd0);
          fp32_b[at+i] = fp32_bits(0, 127 + 21 - shift, 23'd0);
        end
      end
    end
  end

  u_core.add_zero_prologue();
  put_words32(DOT_IN, fp32_a);
  put_words32(DOT_IN + 512, fp32_b);
  put_halves(DOT_IN + 1024, fp16_a);
  put_halves(DOT_IN + 1280, fp16_b);
  put_halves(DOT_IN + 1536, bf16_a);
  put_halves(DOT_IN + 1792, bf16_b);
  fill_random(DOT_OUT, 384);
  add_fence();
  run_part();
  u_core.dut_fflags   = 0;
  u_core.model_fflags = 0;

  // FP32 first, then the half-width sources reuse its source registers
  add_vsetvli(32, 8, 128);
  u_core.add(item_vec(enc_vle(32, 8, XA), DOT_IN));
  u_core.add(item_vec(enc_vle(32, 16, XA), DOT_IN + 512));
  add_vsetvli(32, 2, 32);
  u_core.add(item_vec(enc_vfdot4(2, 8, 16)));
  u_core.add(item_vec(enc_vse(32, 2, XB), DOT_OUT));
  add_vsetvli(16, 4, 128);
  u_core.add(item_vec(enc_vle(16, 8, XA), DOT_IN + 1024));
  u_core.add(item_vec(enc_vle(16, 12, XA), DOT_IN + 1280));
  u_core.add(item_vec(enc_vle(16, 16, XA), DOT_IN + 1536));
  u_core.add(item_vec(enc_vle(16, 20, XA), DOT_IN + 1792));
  add_vsetvli(16, 1, 32);
  u_core.add(item_vec(enc_vfdot4(4, 8, 12)));
  u_core.add(item_vec(enc_vfdot4bf(6, 16, 20)));
  add_vsetvli(32, 2, 32);
  u_core.add(item_vec(enc_vse(32, 4, XB), DOT_OUT + 128));
  u_core.add(item_vec(enc_vse(32, 6, XB), DOT_OUT + 256));
  add_fence();
  run_part();
  if (u_core.dut_fflags != 0)
    tb_error($sformatf("cancellation groups raised fflags %b", u_core.dut_fflags));
  if (u_core.custom_accepts != 3)
    tb_error($sformatf("%0d of 3 vfdot4 accepted", u_core.custom_accepts));
  finish_with_dump();

  // Every result is exactly 1.0 in memory, in the unit's copy and in the model's
  for (int k = 0; k < 96; k++) begin
    logic [31:0] seen = read_word32(DOT_OUT + 4 * k);
    logic [63:0] modeled_pair = u_core.model.read_dword(DOT_OUT + 4 * k);
    logic [31:0] modeled = modeled_pair[31:0];
    if (seen != FP32_ONE || modeled != FP32_ONE) begin
      wrong++;
      tb_error($sformatf(
               "%s cancellation group %0d: %h, model %h, expected %h",
               k < 32 ? "FP32" : k < 64 ? "FP16" : "BF16",
               k % 32,
               seen,
               modeled,
               FP32_ONE
               ));
    end
  end
  tb_note($sformatf("%0d of 96 cancellation groups differ from 1.0", wrong));
endtask

// Transform loop over 4096 vertices at memory latency 40 to 60 with 10% read-channel stalls
task automatic test_vertex_loop();
  int unsigned vertices = 4096;
  logic [31:0] matrix[$];
  longint unsigned cycles;
  real rate;
  set_performance_knobs();
  u_core.add_zero_prologue();
  for (int i = 0; i < 16; i++) matrix.push_back(random_fp32(118, 130));
  put_words32(VERTEX_IN - 64, matrix);
  fill_fp32(VERTEX_IN, 4 * vertices, 100, 150);
  fill_random(VERTEX_OUT, 16 * vertices);
  add_vsetvli(32, 1, 16);
  u_core.add(item_vec(enc_vle(32, 1, XA), VERTEX_IN - 64));
  add_fence();
  run_part();

  // 32 vertices an iteration at e32 m8
  clear_traffic_stats();
  for (int unsigned done = 0; done < vertices; done += 32) begin
    add_vsetvli(32, 8, 4 * (vertices - done));
    u_core.add(item_vec(enc_vle(32, 8, XA), VERTEX_IN + 16 * done));
    u_core.add(item_vec(enc_vftrv4(16, 8, 1)));
    u_core.add(item_vec(enc_vse(32, 16, XB), VERTEX_OUT + 16 * done));
  end
  add_fence();
  run_part();

  // From the first request taken to the last write response
  cycles = last_bresp_cycle - u_core.first_req_cycle + 1;
  rate   = real'(vertices) / real'(cycles);
  tb_note($sformatf(
          "vertex loop: %0d vertices in %0d cycles, %0d read beats, %0d write beats",
          vertices,
          cycles,
          r_beats,
          w_beats
          ));
  $display("figure: vertex_loop_vertices_per_cycle = %0.3f (target 0.85)", rate);
  if (rate < 0.85)
    tb_error($sformatf("vertex loop at %0.3f vertices per cycle, target 0.85", rate));
  if (u_core.custom_accepts != vertices / 32)
    tb_error($sformatf("%0d of %0d vftrv4 accepted", u_core.custom_accepts, vertices / 32));
  finish_with_dump();
endtask

// Every frm value, reserved ones included, gives the round-to-nearest-even results and flags
task automatic test_dot4_frm(int unsigned rounds);
  int unsigned FRM_BYTES = 1024;
  int unsigned ROUND_BYTES = 8 * FRM_BYTES;
  u_core.add_zero_prologue();
  add_fence();
  run_part();
  for (int round = 0; round < rounds; round++) begin
    logic [31:0] words_a[$];
    logic [31:0] words_b[$];
    logic [31:0] matrix[$];
    logic [31:0] vertex[$];
    logic [15:0] halves_a[$];
    logic [15:0] halves_b[$];
    logic [4:0] flags[8];
    longint unsigned out = DOT_OUT + round * ROUND_BYTES;

    // Vertices are hard product groups, which the rows of ones and of alternating signs sum
    for (int k = 0; k < 32; k++) begin
      logic [31:0] p[4];
      hard_products($urandom_range(0, 8), p);
      if ($urandom_range(0, 9) == 0) p[$urandom_range(0, 3)] = fp32_special();
      for (int i = 0; i < 4; i++) vertex.push_back(p[i]);
    end

    for (int g = 0; g < 32; g++) begin
      logic [31:0] a[4];
      logic [31:0] b[4];
      hard_pairs(a, b);
      for (int i = 0; i < 4; i++) begin
        words_a.push_back(a[i]);
        words_b.push_back(b[i]);
      end
    end

    // Rows that add, alternate, mix and pick the vertex terms
    for (int c = 0; c < 4; c++) matrix.push_back(FP32_ONE);
    for (int c = 0; c < 4; c++) matrix.push_back(c % 2 == 0 ? FP32_ONE : 32'hbf80_0000);
    for (int c = 0; c < 4; c++) matrix.push_back(random_fp32(100, 150));
    for (int c = 0; c < 4; c++) matrix.push_back(coin() ? fp32_special() : random_fp32(60, 190));

    for (int g = 0; g < 32; g++) begin
      logic [15:0] a[4];
      logic [15:0] b[4];
      half_pairs(a, b);
      for (int i = 0; i < 4; i++) begin
        halves_a.push_back(a[i]);
        halves_b.push_back(b[i]);
      end
    end
    put_words32(DOT_IN, words_a);
    put_words32(DOT_IN + 512, words_b);
    put_words32(DOT_IN + 1024, matrix);
    put_halves(DOT_IN + 1280, halves_a);
    put_halves(DOT_IN + 1536, halves_b);
    put_words32(DOT_IN + 2048, vertex);

    add_vsetvli(32, 1, 16);
    u_core.add(item_vec(enc_vle(32, 1, XA), DOT_IN + 1024));
    add_fence();
    run_part();

    // Sources are loaded again for every frm, vertices go to v8 once the FP32 pairs are read
    for (int frm = 0; frm < 8; frm++) begin
      longint unsigned at = out + frm * FRM_BYTES;
      u_core.dut_fflags   = 0;
      u_core.model_fflags = 0;
      add_vsetvli(32, 8, 128);
      u_core.add(item_vec(enc_vle(32, 8, XA), DOT_IN));
      u_core.add(item_vec(enc_vle(32, 16, XA), DOT_IN + 512));
      add_vsetvli(32, 2, 32);
      u_core.add(item_vec(enc_vfdot4(2, 8, 16), 0, 0, 0, 3'(frm)));
      add_vsetvli(16, 4, 128);
      u_core.add(item_vec(enc_vle(16, 24, XA), DOT_IN + 1280));
      u_core.add(item_vec(enc_vle(16, 28, XA), DOT_IN + 1536));
      add_vsetvli(16, 1, 32);
      u_core.add(item_vec(enc_vfdot4(4, 24, 28), 0, 0, 0, 3'(frm)));
      u_core.add(item_vec(enc_vfdot4bf(6, 24, 28), 0, 0, 0, 3'(frm)));
      add_vsetvli(32, 8, 128);
      u_core.add(item_vec(enc_vle(32, 8, XA), DOT_IN + 2048));
      u_core.add(item_vec(enc_vftrv4(8, 8, 1), 0, 0, 0, 3'(frm)));
      u_core.add(item_vec(enc_vse(32, 8, XB), at + 512));
      add_vsetvli(32, 2, 32);
      u_core.add(item_vec(enc_vse(32, 2, XB), at));
      u_core.add(item_vec(enc_vse(32, 4, XB), at + 128));
      u_core.add(item_vec(enc_vse(32, 6, XB), at + 256));
      add_fence();
      run_part();
      flags[frm] = u_core.dut_fflags;
    end

    // The unit's results and flags are the same under every frm
    for (int frm = 1; frm < 8; frm++) begin
      int unsigned differ = 0;
      for (int unsigned b = 0; b < FRM_BYTES; b += 4) begin
        logic [31:0] reference = read_word32(out + b);
        logic [31:0] seen = read_word32(out + frm * FRM_BYTES + b);
        if (seen != reference) begin
          differ++;
          if (differ <= 4)
            tb_error($sformatf(
                     "round %0d frm %0d: result word %0d is %h, under frm 0 %h",
                     round,
                     frm,
                     b / 4,
                     seen,
                     reference
                     ));
        end
      end
      if (flags[frm] != flags[0])
        tb_error($sformatf(
                 "round %0d frm %0d: fflags %b, under frm 0 %b", round, frm, flags[frm], flags[0]));
    end
  end
  finish_with_dump();
  if (u_core.custom_accepts != 32 * rounds)
    tb_error($sformatf("%0d of %0d dot instructions accepted", u_core.custom_accepts, 32 * rounds));
endtask

// Random FP32 pairs and half-width pairs in memory
function automatic void fill_dot_sources(longint unsigned va, int unsigned groups);
  logic [31:0] words[$];
  for (int g = 0; g < groups; g++) begin
    logic [31:0] a[4];
    logic [31:0] b[4];
    hard_pairs(a, b);
    for (int i = 0; i < 4; i++) words.push_back(coin() ? a[i] : b[i]);
  end
  put_words32(va, words);
endfunction

// Restart from a nonzero vstart, and a faulting load that feeds vfdot4
task automatic test_dot4_vstart(int unsigned rounds);
  u_core.add_zero_prologue();
  fill_dot_sources(DOT_IN, 256);
  fill_random(BUF_D, 4096);
  u_core.add(item_vec(enc_vlre(8, 32, 8, XA), DOT_IN));
  u_core.add(item_vec(enc_vlre(8, 32, 16, XA), DOT_IN + 512));
  u_core.add(item_vec(enc_vlre(8, 32, 24, XA), DOT_IN + 1024));
  add_fence();
  run_part();

  for (int round = 0; round < rounds; round++) begin
    int unsigned vl = $urandom_range(8, 32);
    int unsigned start = $urandom_range(1, vl - 1);
    int unsigned vertex_start = 4 * $urandom_range(1, 31);

    // Destinations hold old values, so a rewrite below vstart shows
    add_vsetvli(32, 8, 128);
    u_core.add(item_vec(enc_vle(32, 0, XA), BUF_D + 512 * (round % 8)));
    add_vsetvli(32, 2, vl);
    u_core.add(item_vec(enc_vfdot4(2, 8, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opfvv(F6_VFADD, 4, 2, 2)));
    add_vsetvli(16, 1, 32);
    u_core.add(item_vec(enc_vfdot4(6, 24, 16), 0, 0, 9'($urandom_range(1, 31))));
    u_core.add(item_vec(enc_vfdot4bf(2, 8, 24), 0, 0, 9'($urandom_range(1, 31))));
    add_vsetvli(16, 1, $urandom_range(1, 31));
    u_core.add(item_vec(enc_vfdot4bf(4, 8, 24), 0, 0, 9'($urandom_range(0, 40))));

    // vftrv4 from a vertex boundary, in place and not, then a vstart off the boundary
    add_vsetvli(32, 8, 128);
    u_core.add(item_vec(enc_vftrv4(0, 16, 15), 0, 0, 9'(vertex_start)));
    u_core.add(item_vec(enc_vle(32, 24, XA), DOT_IN + 1024));
    u_core.add(item_vec(enc_vftrv4(24, 24, 15), 0, 0, 9'(4 * $urandom_range(1, 31))));
    u_core.add(item_vec(
               enc_vftrv4(16, 16, 15), 0, 0, 9'(4 * $urandom_range(0, 31) + $urandom_range(1, 3))));
    add_vsetvli(32, 8, 4 * $urandom_range(1, 32));
    u_core.add(item_vec(enc_vftrv4(0, 16, 15), 0, 0, 9'(4 * $urandom_range(1, 33))));
    u_core.add(item_vec(enc_vse(32, 0, XB), DOT_OUT + 512 * round));
    add_fence();
    run_part();
  end

  // A load faults at a random element; the handler repairs the page and restarts it
  scramble_pages = 1;
  for (int round = 0; round < rounds; round++) begin
    int unsigned element = $urandom_range(1, 127);
    longint unsigned page = FAR_BASE + round * 64'h10_000;
    longint unsigned source = page + 4096 - 4 * element;
    fill_dot_sources(source, 32);
    fault_load[(source>>12)+1] = $urandom_range(1, 2);
    add_vsetvli(32, 8, 128);
    u_core.add(item_vec(enc_vle(32, 8, XA), source));
    add_vsetvli(32, 2, 32);
    u_core.add(item_vec(enc_vfdot4(2, 8, 16)));
    u_core.add(item_vec(enc_vse(32, 2, XB), page + 64'h8000));
  end
  finish_with_dump();
  if (u_core.traps_fault < rounds)
    tb_error($sformatf("%0d faults taken, %0d injected", u_core.traps_fault, rounds));
  if (u_core.traps_illegal < rounds)
    tb_error($sformatf("%0d illegal responses, %0d expected", u_core.traps_illegal, rounds));
endtask

// Register groups for the random mix
function automatic bit groups_overlap(int a, int a_regs, int b, int b_regs);
  return a < b + b_regs && b < a + a_regs;
endfunction

function automatic int pick_group(int regs, int avoid_a = -1, int avoid_a_regs = 0,
                                  int avoid_b = -1, int avoid_b_regs = 0, bit no_v0 = 0);
  for (int tries = 0; tries < 64; tries++) begin
    int group = regs * $urandom_range(0, 32 / regs - 1);
    if (no_v0 && group == 0) continue;
    if (avoid_a >= 0 && groups_overlap(group, regs, avoid_a, avoid_a_regs)) continue;
    if (avoid_b >= 0 && groups_overlap(group, regs, avoid_b, avoid_b_regs)) continue;
    return group;
  end
  return regs >= 16 ? 16 : 32 - regs;
endfunction

// Loads, stores, FMA arithmetic and dot instructions, each mostly reading what the last wrote
task automatic test_dot_random(int unsigned count);
  int sew = 32;
  int lmul = 2;
  int last_vd = 8;
  u_core.add_zero_prologue();
  fill_dot_sources(DOT_IN, 1024);
  for (int b = 0; b < 4096; b += 8) u_core.preload(DOT_IN + 16384 + b, {$urandom, $urandom});
  fill_random(DOT_OUT, 16384);
  for (int r = 0; r < 32; r += 8) u_core.add(item_vec(enc_vlre(8, 32, r, XA), DOT_IN + 64 * r));
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), DOT_IN + 16384));
  add_vsetvli(32, 2, 32);

  for (int i = 0; i < count; i++) begin
    int choice = $urandom_range(0, 99);
    int regs = lmul;
    int chained = (last_vd / regs) * regs;
    bit vm = $urandom_range(0, 5) != 0;
    logic [2:0] frm = 3'($urandom_range(0, 4));
    logic [8:0] vstart = 9'd0;
    logic [31:0] insn;
    if (choice < 8) begin
      int lmuls [4] = '{1, 2, 4, 8};
      int vlmax;
      int avl;
      sew   = $urandom_range(0, 3) == 0 ? 16 : 32;
      lmul  = lmuls[$urandom_range(0, 3)];
      vlmax = 512 / sew * lmul;
      avl   = 4 * $urandom_range(0, vlmax / 4);
      if ($urandom_range(0, 5) == 0) avl = $urandom_range(0, vlmax + 3);
      add_vsetvli(sew, lmul, avl, coin(), coin());
    end else if (choice < 26) begin
      int vd = pick_group(regs, -1, 0, -1, 0, !vm);
      u_core.add(item_vec(enc_vle(sew, vd, XA, vm), DOT_IN + (sew / 8) * $urandom_range(0, 2048)));
      last_vd = vd;
    end else if (choice < 38) begin
      u_core.add(item_vec(
                 enc_vse(sew, chained, XB, vm), DOT_OUT + (sew / 8) * $urandom_range(0, 2048)));
      if (coin()) add_fence();
    end else if (choice < 62) begin
      logic [5:0] ops[4] = '{F6_VFADD, F6_VFMUL, F6_VFMACC, F6_VFNMACC};
      int vs2 = $urandom_range(0, 4) != 0 ? chained : pick_group(regs);
      int vs1 = pick_group(regs);
      int vd = $urandom_range(0, 3) == 0 ? vs2 : pick_group(regs, -1, 0, -1, 0, !vm);
      if (!vm && vd == 0) vd = regs;
      u_core.add(item_vec(enc_opfvv(ops[$urandom_range(0, 3)], vd, vs2, vs1, vm), 0, 0, 0, frm));
      last_vd = vd;
    end else if (choice < 81) begin
      int vs2;
      int vs1;
      int vd;
      if (sew != 32) begin
        sew = 32;
        add_vsetvli(32, lmul, 4 * $urandom_range(1, 512 / 32 * lmul / 4));
      end
      vs2 = $urandom_range(0, 3) != 0 ? chained : pick_group(regs);
      vd  = $urandom_range(0, 2) == 0 ? vs2 : pick_group(regs);
      // The matrix is often the first register the last instruction wrote
      vs1 = coin() ? last_vd : $urandom_range(0, 31);
      if (groups_overlap(vs1, 1, vd, regs)) vs1 = (vd + regs) % 32;
      if ($urandom_range(0, 7) == 0) vstart = 9'(4 * $urandom_range(0, 8));
      u_core.add(item_vec(enc_vftrv4(vd, vs2, vs1), 0, 0, vstart, frm));
      last_vd = vd;
    end else begin
      int source_regs;
      int dest_regs;
      int vs2;
      int vs1;
      int vd;
      bit bfloat = sew == 16 && coin();
      if (lmul > 2) begin
        lmul = $urandom_range(1, 2);
        add_vsetvli(sew, lmul, 4 * $urandom_range(1, 512 / sew * lmul / 4));
      end
      source_regs = 4 * lmul;
      dest_regs = lmul * 32 / sew;
      vs2 = $urandom_range(0, 3) != 0 ? (last_vd / source_regs) * source_regs :
          pick_group(source_regs);
      vs1 = pick_group(source_regs);
      vd = pick_group(dest_regs, vs2, source_regs, vs1, source_regs);
      insn = bfloat ? enc_vfdot4bf(vd, vs2, vs1) : enc_vfdot4(vd, vs2, vs1);
      if ($urandom_range(0, 7) == 0) vstart = 9'($urandom_range(0, 8));
      u_core.add(item_vec(insn, 0, 0, vstart, frm));
      last_vd = vd;
    end
  end
  finish_with_dump();
  tb_note($sformatf(
          "%0d responses, %0d vftrv4/vfdot4 accepted, %0d illegal, %0d completions",
          u_core.responses,
          u_core.custom_accepts,
          u_core.traps_illegal,
          u_core.cmpl_count
          ));
  if (u_core.custom_accepts < count / 10)
    tb_error($sformatf("only %0d dot instructions accepted", u_core.custom_accepts));
endtask
