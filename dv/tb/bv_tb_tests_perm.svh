// Top-level tests of slides, gathers, vcompress, reductions and mask operations

localparam longint unsigned PERM_IN = 64'h00a0_0000;
localparam longint unsigned PERM_OUT = 64'h00b0_0000;

// OP-V funct3 forms
localparam logic [2:0] PERM_IVV = 3'b000;
localparam logic [2:0] PERM_FVV = 3'b001;
localparam logic [2:0] PERM_MVV = 3'b010;
localparam logic [2:0] PERM_IVI = 3'b011;
localparam logic [2:0] PERM_IVX = 3'b100;
localparam logic [2:0] PERM_FVF = 3'b101;
localparam logic [2:0] PERM_MVX = 3'b110;

// Operations of the permutation unit, as funct6 and form
localparam logic [5:0] PERM_F6_RGATHER = 6'h0c;
localparam logic [5:0] PERM_F6_SLIDEUP = 6'h0e;
localparam logic [5:0] PERM_F6_SLIDEDOWN = 6'h0f;
localparam logic [5:0] PERM_F6_WXUNARY = 6'h10;
localparam logic [5:0] PERM_F6_MUNARY = 6'h14;
localparam logic [5:0] PERM_F6_COMPRESS = 6'h17;
localparam logic [5:0] PERM_F6_FREDUSUM = 6'h01;
localparam logic [5:0] PERM_F6_FREDOSUM = 6'h03;
localparam logic [5:0] PERM_F6_FREDMIN = 6'h05;
localparam logic [5:0] PERM_F6_FREDMAX = 6'h07;
localparam logic [5:0] PERM_F6_FWREDUSUM = 6'h31;
localparam logic [5:0] PERM_F6_FWREDOSUM = 6'h33;
localparam logic [5:0] PERM_F6_WREDSUMU = 6'h30;
localparam logic [5:0] PERM_F6_WREDSUM = 6'h31;

function automatic logic [31:0] enc_perm(logic [5:0] funct6, logic [2:0] funct3, int vd, int vs2,
                                         int vs1, bit vm = 1);
  return {funct6, vm, 5'(vs2), 5'(vs1), funct3, 5'(vd), OPC_OP_V};
endfunction

// Random FP bits of one width: mostly normal values over a wide exponent range, some specials
function automatic logic [63:0] perm_fp_value(int sew);
  int exp_bits = sew == 16 ? 5 : sew == 32 ? 8 : 11;
  int man_bits = sew - 1 - exp_bits;
  int bias = (1 << (exp_bits - 1)) - 1;
  int spread = sew == 16 ? 8 : 30;
  logic [63:0] sign = 64'($urandom_range(0, 1)) << (sew - 1);
  logic [63:0] mantissa = {$urandom, $urandom} & ((64'd1 << man_bits) - 1);
  logic [63:0] exponent;
  int roll = $urandom_range(0, 99);
  if (roll < 3) return sign;
  if (roll < 5) return sign | (64'((1 << exp_bits) - 1) << man_bits);
  if (roll < 6) return (64'((1 << exp_bits) - 1) << man_bits) | (64'd1 << (man_bits - 1));
  if (roll < 7) return (64'((1 << exp_bits) - 1) << man_bits) | 64'd1;
  if (roll < 9) return sign | (mantissa >> $urandom_range(0, man_bits));
  exponent = 64'(bias - spread + $urandom_range(0, 2 * spread));
  return sign | (exponent << man_bits) | mantissa;
endfunction

function automatic void perm_fill_fp(longint unsigned va, int sew, int unsigned bytes);
  for (int unsigned b = 0; b < bytes; b += 8) begin
    logic [63:0] data = '0;
    for (int k = 0; k < 64 / sew; k++) data |= perm_fp_value(sew) << (sew * k);
    u_core.preload(va + b, data);
  end
endfunction

// A NaN-boxed scalar of one FP width, now and then not boxed
function automatic logic [63:0] perm_fp_scalar(int sew);
  logic [63:0] value = perm_fp_value(sew);
  if (sew == 64) return value;
  if ($urandom_range(0, 15) == 0) return {$urandom, $urandom} & ~((64'd1 << sew) - 1) | value;
  return ~((64'd1 << sew) - 1) | value;
endfunction

function automatic logic [63:0] perm_x_value(int vlmax);
  case ($urandom_range(0, 9))
    0: return 64'd0;
    1: return 64'd1;
    2: return 64'(vlmax - 1);
    3: return 64'(vlmax);
    4: return 64'(vlmax + $urandom_range(1, 40));
    5: return {$urandom, $urandom};
    6: return 64'h1_0000_0000 + 64'($urandom_range(0, 3));
    7: return ~64'd0;
    default: return 64'($urandom_range(0, vlmax + 2));
  endcase
endfunction

function automatic bit perm_coin();
  return 1'($urandom_range(0, 1));
endfunction

function automatic int perm_group(int regs, bit avoid_v0 = 0);
  int base;
  do base = regs * $urandom_range(0, 32 / regs - 1); while (avoid_v0 && base == 0);
  return base;
endfunction

function automatic bit perm_overlap(int a, int an, int b, int bn);
  return a < b + bn && b < a + an;
endfunction

// Unordered sums on data whose order matters, checked against the model's tree alone
task automatic test_perm_tree();
  int sews[3] = '{16, 32, 64};
  int lmuls[5] = '{-2, 1, 2, 4, 8};
  u_core.add_zero_prologue();
  perm_fill_fp(PERM_IN, 16, 2048);
  perm_fill_fp(PERM_IN + 2048, 32, 2048);
  perm_fill_fp(PERM_IN + 4096, 64, 2048);
  fill_random(PERM_IN + 8192, 512);
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), PERM_IN + 8192));
  foreach (sews[s]) begin
    u_core.add(item_vec(enc_vlre(8, 8, 8, XA), PERM_IN + 2048 * s));
    u_core.add(item_vec(enc_vlre(8, 8, 16, XA), PERM_IN + 2048 * s + 512));
    foreach (lmuls[l]) begin
      int vlmax = lmuls[l] > 0 ? 512 / sews[s] * lmuls[l] : 512 / sews[s] / -lmuls[l];
      if (sews[s] == 64 && lmuls[l] < 0) continue;
      for (int round = 0; round < 3; round++) begin
        int avl = round == 0 ? vlmax : $urandom_range(1, vlmax);
        int vd = 24 + $urandom_range(0, 7);
        logic [2:0] frm = 3'($urandom_range(0, 4));
        bit vm = round != 1;
        add_vsetvli(sews[s], lmuls[l], avl, perm_coin(), perm_coin());
        u_core.add(item_vec(enc_perm(PERM_F6_FREDUSUM, PERM_FVV, vd, 8, 16 + $urandom_range(0, 7
                                     ), vm), 0, 0, 0, frm));
        u_core.add(item_vec(enc_perm(PERM_F6_FREDOSUM, PERM_FVV, 24 + $urandom_range(0, 7), 8, vd
                                     , vm), 0, 0, 0, frm));
        if (sews[s] != 64)
          u_core.add(item_vec(enc_perm(PERM_F6_FWREDUSUM, PERM_FVV, 24 + $urandom_range(0, 7), 8,
                                       16 + $urandom_range(0, 7), vm), 0, 0, 0, frm));
        u_core.add(item_vec(enc_vsr(1, vd, XB), PERM_OUT + 64 * $urandom_range(0, 63)));
      end
    end
  end
  finish_with_dump();
endtask

// Illegal encodings, vl = 0 and vstart >= vl; the model gives every expected response
task automatic test_perm_edges();
  u_core.add_zero_prologue();
  fill_random(PERM_IN, 4096);
  perm_fill_fp(PERM_IN + 4096, 32, 2048);
  u_core.add(item_vec(enc_vlre(8, 8, 8, XA), PERM_IN));
  u_core.add(item_vec(enc_vlre(8, 8, 16, XA), PERM_IN + 512));
  u_core.add(item_vec(enc_vlre(8, 32, 24, XA), PERM_IN + 4096));
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), PERM_IN + 1024));
  add_vsetvli(32, 2, 20, 0, 0);

  // A nonzero vstart is illegal on these, and a nonzero vstart below vl is honoured by slides
  for (int start = 1; start < 25; start += 11) begin
    u_core.add(item_vec(enc_perm(6'h00, PERM_MVV, 2, 8, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(6'h07, PERM_MVV, 2, 8, 16, 0), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_WREDSUM, PERM_IVV, 2, 8, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_FREDOSUM, PERM_FVV, 2, 24, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_FREDUSUM, PERM_FVV, 2, 24, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_FREDMAX, PERM_FVV, 2, 24, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_COMPRESS, PERM_MVV, 4, 8, 1), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_MUNARY, PERM_MVV, 4, 1, 5'h10), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_MVV, XT, 1, 5'h10), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_MVV, XT, 1, 5'h11), 0, 0, 9'(start)));
    for (int op = 1; op <= 3; op++)
    u_core.add(item_vec(enc_perm(PERM_F6_MUNARY, PERM_MVV, 2, 1, op), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_SLIDEUP, PERM_IVX, 4, 8, XA), 3, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_SLIDEDOWN, PERM_IVI, 4, 8, 2, 0), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_RGATHER, PERM_IVV, 4, 8, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_MVX, 4, 0, XA), 64'h1234, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_MUNARY, PERM_MVV, 4, 0, 5'h11), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(6'h19, PERM_MVV, 2, 8, 16), 0, 0, 9'(start)));
  end

  // Overlaps, masks and groups that the ISA forbids
  u_core.add(item_vec(enc_perm(PERM_F6_SLIDEUP, PERM_IVX, 8, 8, XA), 1));
  u_core.add(item_vec(enc_perm(PERM_F6_SLIDEUP, PERM_IVI, 9, 8, 1)));
  u_core.add(item_vec(enc_perm(6'h0e, PERM_MVX, 8, 8, XA), 7));
  u_core.add(item_vec(enc_perm(PERM_F6_SLIDEDOWN, PERM_IVX, 0, 8, XA, 0), 1));
  u_core.add(item_vec(enc_perm(PERM_F6_RGATHER, PERM_IVV, 4, 8, 4)));
  u_core.add(item_vec(enc_perm(PERM_F6_RGATHER, PERM_IVX, 8, 8, XA), 2));
  u_core.add(item_vec(enc_perm(PERM_F6_SLIDEUP, PERM_IVV, 16, 8, 16)));
  u_core.add(item_vec(enc_perm(PERM_F6_COMPRESS, PERM_MVV, 4, 8, 5)));
  u_core.add(item_vec(enc_perm(PERM_F6_COMPRESS, PERM_MVV, 4, 8, 1, 0)));
  u_core.add(item_vec(enc_perm(PERM_F6_MUNARY, PERM_MVV, 8, 8, 5'h10)));
  u_core.add(item_vec(enc_perm(PERM_F6_MUNARY, PERM_MVV, 1, 1, 5'h01)));
  u_core.add(item_vec(enc_perm(PERM_F6_MUNARY, PERM_MVV, 0, 1, 5'h03, 0)));
  u_core.add(item_vec(enc_perm(6'h00, PERM_MVV, 2, 9, 16)));
  u_core.add(item_vec(enc_perm(PERM_F6_FREDOSUM, PERM_FVV, 2, 24, 16), 0, 0, 0, 3'd5));
  u_core.add(item_vec(enc_perm(6'h18, PERM_MVV, 2, 8, 16, 0)));
  u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_MVX, 4, 1, XA), 5));
  add_vsetvli(64, 1, 4);
  u_core.add(item_vec(enc_perm(PERM_F6_WREDSUM, PERM_IVV, 2, 8, 16)));
  u_core.add(item_vec(enc_perm(PERM_F6_FWREDOSUM, PERM_FVV, 2, 24, 16)));
  add_vsetvli(8, 1, 4);
  u_core.add(item_vec(enc_perm(PERM_F6_FREDUSUM, PERM_FVV, 2, 8, 16)));
  u_core.add(item_vec(enc_perm(PERM_F6_SLIDEUP, PERM_FVF, 4, 8, 1), 64'hffff_ffff_ffff_ff3c));
  add_vsetvli(8, 4, 100);
  u_core.add(item_vec(enc_perm(PERM_F6_SLIDEUP, PERM_IVV, 4, 8, 16)));

  // vl = 0 writes no destination, reductions and scalar writes included
  add_vsetvli(32, 2, 0);
  u_core.add(item_vec(enc_perm(6'h00, PERM_MVV, 2, 8, 16)));
  u_core.add(item_vec(enc_perm(PERM_F6_WREDSUMU, PERM_IVV, 2, 8, 16)));
  u_core.add(item_vec(enc_perm(PERM_F6_FREDOSUM, PERM_FVV, 2, 24, 16)));
  u_core.add(item_vec(enc_perm(PERM_F6_FREDUSUM, PERM_FVV, 3, 24, 16)));
  u_core.add(item_vec(enc_perm(PERM_F6_FWREDUSUM, PERM_FVV, 3, 24, 16)));
  u_core.add(item_vec(enc_perm(PERM_F6_SLIDEDOWN, PERM_IVX, 4, 8, XA), 1));
  u_core.add(item_vec(enc_perm(PERM_F6_RGATHER, PERM_IVI, 4, 8, 0)));
  u_core.add(item_vec(enc_perm(PERM_F6_COMPRESS, PERM_MVV, 4, 8, 1)));
  u_core.add(item_vec(enc_perm(PERM_F6_MUNARY, PERM_MVV, 4, 0, 5'h10)));
  u_core.add(item_vec(enc_perm(PERM_F6_MUNARY, PERM_MVV, 4, 8, 5'h10)));
  u_core.add(item_vec(enc_perm(PERM_F6_MUNARY, PERM_MVV, 2, 8, 5'h02)));
  u_core.add(item_vec(enc_perm(6'h1b, PERM_MVV, 2, 8, 16)));
  u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_MVX, 4, 0, XA), 64'h55));
  u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_FVF, 4, 0, 1), 64'hffff_ffff_4000_0000));
  u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_MVV, XT, 8, 5'h10)));
  u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_MVV, XT, 8, 5'h11)));
  u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_MVV, XT, 8, 5'h00)));
  u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_FVV, 1, 24, 5'h00)));

  // vstart at or past vl writes nothing
  add_vsetvli(16, 1, 9, 0, 0);
  for (int start = 9; start < 12; start += 2) begin
    u_core.add(item_vec(enc_perm(PERM_F6_SLIDEUP, PERM_IVI, 4, 8, 1), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_SLIDEDOWN, PERM_IVX, 4, 8, XA), 2, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(6'h0f, PERM_MVX, 4, 8, XA), 2, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_RGATHER, PERM_IVV, 4, 8, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_MUNARY, PERM_MVV, 4, 0, 5'h11), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_MVX, 4, 0, XA), 64'h77, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(6'h1c, PERM_MVV, 2, 8, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_MVV, XT, 8, 5'h00), 0, 0, 9'(start)));
  end

  // The unit carries on
  add_vsetvli(32, 2, 19);
  u_core.add(item_vec(enc_perm(PERM_F6_SLIDEUP, PERM_IVI, 4, 8, 3)));
  u_core.add(item_vec(enc_perm(PERM_F6_FREDOSUM, PERM_FVV, 2, 24, 16)));
  finish_with_dump();
  if (u_core.traps_illegal < 46)
    tb_error($sformatf("only %0d illegal responses, at least 46 expected", u_core.traps_illegal));
endtask

// Random permutation, reduction and mask instructions among loads, stores and FP adds
task automatic test_perm_random(int unsigned count);
  int sew = 32;
  int lmul = 1;
  int vlmax = 16;
  int last_vd = 8;
  u_core.add_zero_prologue();
  perm_fill_fp(PERM_IN, 16, 4096);
  perm_fill_fp(PERM_IN + 4096, 32, 4096);
  perm_fill_fp(PERM_IN + 8192, 64, 4096);
  fill_random(PERM_IN + 12288, 4096);
  fill_random(PERM_OUT, 8192);
  for (int r = 0; r < 32; r += 8)
  u_core.add(item_vec(enc_vlre(8, 8, r, XA), PERM_IN + 4096 * (r / 8) + 64 * $urandom_range(0, 56)));
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), PERM_IN + 12288));
  add_vsetvli(32, 1, 16);

  for (int i = 0; i < count; i++) begin
    int choice = $urandom_range(0, 99);
    int regs = lmul > 0 ? lmul : 1;
    bit vm = $urandom_range(0, 2) != 0;
    int vd = perm_group(regs, !vm);
    int vs2 = $urandom_range(0, 2) == 0 ? (last_vd / regs) * regs : perm_group(regs);
    int vs1 = perm_group(regs);
    logic [2:0] frm = $urandom_range(0, 30) == 0 ? 3'd5 : 3'($urandom_range(0, 4));
    logic [8:0] vstart = $urandom_range(0, 7) == 0 ? 9'($urandom_range(0, vlmax)) : 9'd0;
    bit fp_sew = sew != 8;
    if ($urandom_range(0, 19) == 0) vd = $urandom_range(0, 31);
    if (choice < 8) begin
      int sews[4] = '{8, 16, 32, 64};
      int lmuls[7] = '{-8, -4, -2, 1, 2, 4, 8};
      sew  = sews[$urandom_range(0, 3)];
      lmul = lmuls[$urandom_range(0, 6)];
      if (lmul < 0 && sew > 64 / -lmul) lmul = 1;
      vlmax = lmul > 0 ? 512 / sew * lmul : 512 / sew / -lmul;
      add_vsetvli(sew, lmul, $urandom_range(0, 9) == 0 ? 0 : $urandom_range(1, vlmax + 3), perm_coin(),
                  perm_coin());
    end else if (choice < 11) begin
      u_core.add(item_vec(enc_vlre(1, 8, 0, XA), PERM_IN + 12288 + $urandom_range(0, 4000)));
    end else if (choice < 17) begin
      u_core.add(item_vec(enc_vle(sew, vd, XA, vm), PERM_IN + 4096 * $urandom_range(0, 2) +
                          (sew / 8) * $urandom_range(0, 200)));
      last_vd = vd;
    end else if (choice < 21) begin
      u_core.add(item_vec(enc_vse(sew, (last_vd / regs) * regs, XB, 1), PERM_OUT + 8 * $urandom_range(
                          0, 512)));
    end else if (choice < 26 && fp_sew) begin
      u_core.add(item_vec(enc_opfvv(F6_VFADD, vd, vs2, vs1, vm), 0, 0, 0, frm));
      last_vd = vd;
    end else if (choice < 40) begin
      // Slides
      logic [5:0] f6 = perm_coin() ? PERM_F6_SLIDEUP : PERM_F6_SLIDEDOWN;
      int kind = $urandom_range(0, 3);
      if (f6 == PERM_F6_SLIDEUP && $urandom_range(0, 7) != 0 && perm_overlap(vd, regs, vs2, regs))
        vd = (vs2 + regs) % 32;
      if (!vm && vd == 0) vd = regs;
      case (kind)
        0: u_core.add(item_vec(enc_perm(f6, PERM_IVX, vd, vs2, XA, vm), perm_x_value(vlmax), 0,
                               vstart));
        1: u_core.add(item_vec(enc_perm(f6, PERM_IVI, vd, vs2, $urandom_range(0, 31), vm), 0, 0,
                               vstart));
        2: u_core.add(item_vec(enc_perm(f6, PERM_MVX, vd, vs2, XA, vm), {$urandom, $urandom}, 0,
                               vstart));
        default: u_core.add(item_vec(enc_perm(f6, PERM_FVF, vd, vs2, 1, vm), perm_fp_scalar(
                                     sew < 16 ? 16 : sew), 0, vstart, frm));
      endcase
      last_vd = vd;
    end else if (choice < 52) begin
      // Gathers and vcompress
      int kind = $urandom_range(0, 4);
      int index_regs = lmul < 0 ? 1 : (16 * lmul / sew < 1 ? 1 : 16 * lmul / sew);
      if (kind == 3 && index_regs > 8) kind = 0;
      if (kind == 3) vs1 = perm_group(index_regs);
      if (kind == 4) vs1 = $urandom_range(0, 31);
      if ($urandom_range(0, 7) != 0) begin
        while (perm_overlap(vd, regs, vs2, regs) || perm_overlap(
            vd, regs, vs1, kind == 3 ? index_regs : (kind == 4 ? 1 : regs)) || (!vm && vd == 0))
        vd = perm_group(regs);
      end
      case (kind)
        0: u_core.add(item_vec(enc_perm(PERM_F6_RGATHER, PERM_IVV, vd, vs2, vs1, vm), 0, 0, vstart));
        1: u_core.add(item_vec(enc_perm(PERM_F6_RGATHER, PERM_IVX, vd, vs2, XA, vm), perm_x_value(
                               vlmax), 0, vstart));
        2: u_core.add(item_vec(enc_perm(PERM_F6_RGATHER, PERM_IVI, vd, vs2, $urandom_range(0, 31),
                                        vm), 0, 0, vstart));
        3: u_core.add(item_vec(enc_perm(PERM_F6_SLIDEUP, PERM_IVV, vd, vs2, vs1, vm), 0, 0, vstart));
        default: u_core.add(item_vec(enc_perm(PERM_F6_COMPRESS, PERM_MVV, vd, vs2, vs1), 0, 0,
                                     vstart != 0 && perm_coin() ? vstart : 9'd0));
      endcase
      last_vd = vd;
    end else if (choice < 64) begin
      // Integer reductions, widening sums now and then
      int rd = $urandom_range(0, 31);
      if ($urandom_range(0, 3) == 0)
        u_core.add(item_vec(enc_perm(perm_coin() ? PERM_F6_WREDSUM : PERM_F6_WREDSUMU, PERM_IVV, rd, vs2,
                                     $urandom_range(0, 31), vm)));
      else
        u_core.add(item_vec(enc_perm(6'($urandom_range(0, 7)), PERM_MVV, rd, vs2, $urandom_range(0,
                                     31), vm)));
      last_vd = rd;
    end else if (choice < 80) begin
      // FP reductions on data whose order matters
      logic [5:0] ops[6] = '{
          PERM_F6_FREDUSUM,
          PERM_F6_FREDOSUM,
          PERM_F6_FREDMIN,
          PERM_F6_FREDMAX,
          PERM_F6_FWREDUSUM,
          PERM_F6_FWREDOSUM
      };
      int rd = $urandom_range(0, 31);
      u_core.add(item_vec(enc_perm(ops[$urandom_range(0, 5)], PERM_FVV, rd, vs2, $urandom_range(0,
                                   31), vm), 0, 0, vstart == 0 || perm_coin() ? 9'd0 : vstart, frm));
      last_vd = rd;
    end else if (choice < 92) begin
      // Mask logic, the set-before-first family, viota and vid
      int kind = $urandom_range(0, 5);
      int md = $urandom_range(0, 31);
      int ms2 = $urandom_range(0, 31);
      case (kind)
        0, 1: u_core.add(item_vec(enc_perm(6'h18 + 6'($urandom_range(0, 7)), PERM_MVV, md, ms2,
                                           $urandom_range(0, 31)), 0, 0, vstart));
        2: begin
          if (md == ms2 || (!vm && md == 0)) md = (ms2 + 1) % 32;
          if (!vm && md == 0) md = 2;
          u_core.add(item_vec(enc_perm(PERM_F6_MUNARY, PERM_MVV, md, ms2, $urandom_range(1, 3), vm
                              ), 0, 0, perm_coin() ? 9'd0 : vstart));
        end
        3: begin
          if (perm_overlap(vd, regs, ms2, 1)) ms2 = (vd + regs) % 32;
          u_core.add(item_vec(enc_perm(PERM_F6_MUNARY, PERM_MVV, vd, ms2, 5'h10, vm), 0, 0,
                              perm_coin() ? 9'd0 : vstart));
          md = vd;
        end
        default: begin
          u_core.add(item_vec(enc_perm(PERM_F6_MUNARY, PERM_MVV, vd, 0, 5'h11, vm), 0, 0, vstart));
          md = vd;
        end
      endcase
      last_vd = md;
    end else begin
      // Scalar moves, vcpop and vfirst
      int kind = $urandom_range(0, 5);
      case (kind)
        0: u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_MVX, vd, 0, XA), {$urandom, $urandom
                               }, 0, vstart));
        1: u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_FVF, vd, 0, 1), perm_fp_scalar(
                               sew < 16 ? 16 : sew), 0, vstart, frm));
        2: u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_MVV, XT, vs2, 5'h00)));
        3: u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_FVV, 1, vs2, 5'h00), 0, 0, 0, frm));
        default: u_core.add(item_vec(enc_perm(PERM_F6_WXUNARY, PERM_MVV, XT, $urandom_range(0, 31),
                                     5'h10 + 5'(kind - 4), vm)));
      endcase
      if (kind < 2) last_vd = vd;
    end
  end
  finish_with_dump();
endtask
