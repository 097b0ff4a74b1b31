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
        u_core.add(item_vec(enc_opv(PERM_F6_FREDUSUM, PERM_FVV, vd, 8, 16 + $urandom_range(0, 7
                                    ), vm), 0, 0, 0, frm));
        u_core.add(item_vec(enc_opv(PERM_F6_FREDOSUM, PERM_FVV, 24 + $urandom_range(0, 7), 8, vd
                                    , vm), 0, 0, 0, frm));
        if (sews[s] != 64)
          u_core.add(item_vec(enc_opv(PERM_F6_FWREDUSUM, PERM_FVV, 24 + $urandom_range(0, 7), 8,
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
    u_core.add(item_vec(enc_opv(6'h00, PERM_MVV, 2, 8, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(6'h07, PERM_MVV, 2, 8, 16, 0), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_WREDSUM, PERM_IVV, 2, 8, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_FREDOSUM, PERM_FVV, 2, 24, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_FREDUSUM, PERM_FVV, 2, 24, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_FREDMAX, PERM_FVV, 2, 24, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_COMPRESS, PERM_MVV, 4, 8, 1), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_MUNARY, PERM_MVV, 4, 1, 5'h10), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVV, XT, 1, 5'h10), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVV, XT, 1, 5'h11), 0, 0, 9'(start)));
    for (int op = 1; op <= 3; op++)
    u_core.add(item_vec(enc_opv(PERM_F6_MUNARY, PERM_MVV, 2, 1, op), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_IVX, 4, 8, XA), 3, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_SLIDEDOWN, PERM_IVI, 4, 8, 2, 0), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVV, 4, 8, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVX, 4, 0, XA), 64'h1234, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_MUNARY, PERM_MVV, 4, 0, 5'h11), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(6'h19, PERM_MVV, 2, 8, 16), 0, 0, 9'(start)));
  end

  // Overlaps, masks and groups that the ISA forbids
  u_core.add(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_IVX, 8, 8, XA), 1));
  u_core.add(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_IVI, 9, 8, 1)));
  u_core.add(item_vec(enc_opv(6'h0e, PERM_MVX, 8, 8, XA), 7));
  u_core.add(item_vec(enc_opv(PERM_F6_SLIDEDOWN, PERM_IVX, 0, 8, XA, 0), 1));
  u_core.add(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVV, 4, 8, 4)));
  u_core.add(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVX, 8, 8, XA), 2));
  u_core.add(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_IVV, 16, 8, 16)));
  u_core.add(item_vec(enc_opv(PERM_F6_COMPRESS, PERM_MVV, 4, 8, 5)));
  u_core.add(item_vec(enc_opv(PERM_F6_COMPRESS, PERM_MVV, 4, 8, 1, 0)));
  u_core.add(item_vec(enc_opv(PERM_F6_MUNARY, PERM_MVV, 8, 8, 5'h10)));
  u_core.add(item_vec(enc_opv(PERM_F6_MUNARY, PERM_MVV, 1, 1, 5'h01)));
  u_core.add(item_vec(enc_opv(PERM_F6_MUNARY, PERM_MVV, 0, 1, 5'h03, 0)));
  u_core.add(item_vec(enc_opv(6'h00, PERM_MVV, 2, 9, 16)));
  u_core.add(item_vec(enc_opv(PERM_F6_FREDOSUM, PERM_FVV, 2, 24, 16), 0, 0, 0, 3'd5));
  u_core.add(item_vec(enc_opv(6'h18, PERM_MVV, 2, 8, 16, 0)));
  u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVX, 4, 1, XA), 5));
  add_vsetvli(64, 1, 4);
  u_core.add(item_vec(enc_opv(PERM_F6_WREDSUM, PERM_IVV, 2, 8, 16)));
  u_core.add(item_vec(enc_opv(PERM_F6_FWREDOSUM, PERM_FVV, 2, 24, 16)));
  add_vsetvli(8, 1, 4);
  u_core.add(item_vec(enc_opv(PERM_F6_FREDUSUM, PERM_FVV, 2, 8, 16)));
  u_core.add(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_FVF, 4, 8, 1), 64'hffff_ffff_ffff_ff3c));
  add_vsetvli(8, 4, 100);
  u_core.add(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_IVV, 4, 8, 16)));

  // vl = 0 writes no destination, reductions and scalar writes included
  add_vsetvli(32, 2, 0);
  u_core.add(item_vec(enc_opv(6'h00, PERM_MVV, 2, 8, 16)));
  u_core.add(item_vec(enc_opv(PERM_F6_WREDSUMU, PERM_IVV, 2, 8, 16)));
  u_core.add(item_vec(enc_opv(PERM_F6_FREDOSUM, PERM_FVV, 2, 24, 16)));
  u_core.add(item_vec(enc_opv(PERM_F6_FREDUSUM, PERM_FVV, 3, 24, 16)));
  u_core.add(item_vec(enc_opv(PERM_F6_FWREDUSUM, PERM_FVV, 3, 24, 16)));
  u_core.add(item_vec(enc_opv(PERM_F6_SLIDEDOWN, PERM_IVX, 4, 8, XA), 1));
  u_core.add(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVI, 4, 8, 0)));
  u_core.add(item_vec(enc_opv(PERM_F6_COMPRESS, PERM_MVV, 4, 8, 1)));
  u_core.add(item_vec(enc_opv(PERM_F6_MUNARY, PERM_MVV, 4, 0, 5'h10)));
  u_core.add(item_vec(enc_opv(PERM_F6_MUNARY, PERM_MVV, 4, 8, 5'h10)));
  u_core.add(item_vec(enc_opv(PERM_F6_MUNARY, PERM_MVV, 2, 8, 5'h02)));
  u_core.add(item_vec(enc_opv(6'h1b, PERM_MVV, 2, 8, 16)));
  u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVX, 4, 0, XA), 64'h55));
  u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_FVF, 4, 0, 1), 64'hffff_ffff_4000_0000));
  u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVV, XT, 8, 5'h10)));
  u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVV, XT, 8, 5'h11)));
  u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVV, XT, 8, 5'h00)));
  u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_FVV, 1, 24, 5'h00)));

  // vstart at or past vl writes nothing
  add_vsetvli(16, 1, 9, 0, 0);
  for (int start = 9; start < 12; start += 2) begin
    u_core.add(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_IVI, 4, 8, 1), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_SLIDEDOWN, PERM_IVX, 4, 8, XA), 2, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(6'h0f, PERM_MVX, 4, 8, XA), 2, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVV, 4, 8, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_MUNARY, PERM_MVV, 4, 0, 5'h11), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVX, 4, 0, XA), 64'h77, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(6'h1c, PERM_MVV, 2, 8, 16), 0, 0, 9'(start)));
    u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVV, XT, 8, 5'h00), 0, 0, 9'(start)));
  end

  // The unit carries on
  add_vsetvli(32, 2, 19);
  u_core.add(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_IVI, 4, 8, 3)));
  u_core.add(item_vec(enc_opv(PERM_F6_FREDOSUM, PERM_FVV, 2, 24, 16)));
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
        0: u_core.add(item_vec(enc_opv(f6, PERM_IVX, vd, vs2, XA, vm), perm_x_value(vlmax), 0,
                               vstart));
        1: u_core.add(item_vec(enc_opv(f6, PERM_IVI, vd, vs2, $urandom_range(0, 31), vm), 0, 0,
                               vstart));
        2: u_core.add(item_vec(enc_opv(f6, PERM_MVX, vd, vs2, XA, vm), {$urandom, $urandom}, 0,
                               vstart));
        default: u_core.add(item_vec(enc_opv(f6, PERM_FVF, vd, vs2, 1, vm), perm_fp_scalar(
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
        0: u_core.add(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVV, vd, vs2, vs1, vm), 0, 0, vstart));
        1: u_core.add(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVX, vd, vs2, XA, vm), perm_x_value(
                              vlmax), 0, vstart));
        2: u_core.add(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVI, vd, vs2, $urandom_range(0, 31),
                                       vm), 0, 0, vstart));
        3: u_core.add(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_IVV, vd, vs2, vs1, vm), 0, 0, vstart));
        default: u_core.add(item_vec(enc_opv(PERM_F6_COMPRESS, PERM_MVV, vd, vs2, vs1), 0, 0,
                                     vstart != 0 && perm_coin() ? vstart : 9'd0));
      endcase
      last_vd = vd;
    end else if (choice < 64) begin
      // Integer reductions, widening sums now and then
      int rd = $urandom_range(0, 31);
      if ($urandom_range(0, 3) == 0)
        u_core.add(item_vec(enc_opv(perm_coin() ? PERM_F6_WREDSUM : PERM_F6_WREDSUMU, PERM_IVV, rd, vs2,
                                    $urandom_range(0, 31), vm)));
      else
        u_core.add(item_vec(enc_opv(6'($urandom_range(0, 7)), PERM_MVV, rd, vs2, $urandom_range(0,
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
      u_core.add(item_vec(enc_opv(ops[$urandom_range(0, 5)], PERM_FVV, rd, vs2, $urandom_range(0,
                                  31), vm), 0, 0, vstart == 0 || perm_coin() ? 9'd0 : vstart, frm));
      last_vd = rd;
    end else if (choice < 92) begin
      // Mask logic, the set-before-first family, viota and vid
      int kind = $urandom_range(0, 5);
      int md = $urandom_range(0, 31);
      int ms2 = $urandom_range(0, 31);
      case (kind)
        0, 1: u_core.add(item_vec(enc_opv(6'h18 + 6'($urandom_range(0, 7)), PERM_MVV, md, ms2,
                                          $urandom_range(0, 31)), 0, 0, vstart));
        2: begin
          if (md == ms2 || (!vm && md == 0)) md = (ms2 + 1) % 32;
          if (!vm && md == 0) md = 2;
          u_core.add(item_vec(enc_opv(PERM_F6_MUNARY, PERM_MVV, md, ms2, $urandom_range(1, 3), vm
                             ), 0, 0, perm_coin() ? 9'd0 : vstart));
        end
        3: begin
          if (perm_overlap(vd, regs, ms2, 1)) ms2 = (vd + regs) % 32;
          u_core.add(item_vec(enc_opv(PERM_F6_MUNARY, PERM_MVV, vd, ms2, 5'h10, vm), 0, 0,
                              perm_coin() ? 9'd0 : vstart));
          md = vd;
        end
        default: begin
          u_core.add(item_vec(enc_opv(PERM_F6_MUNARY, PERM_MVV, vd, 0, 5'h11, vm), 0, 0, vstart));
          md = vd;
        end
      endcase
      last_vd = md;
    end else begin
      // Scalar moves, vcpop and vfirst
      int kind = $urandom_range(0, 5);
      case (kind)
        0: u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVX, vd, 0, XA), {$urandom, $urandom
                               }, 0, vstart));
        1: u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_FVF, vd, 0, 1), perm_fp_scalar(
                              sew < 16 ? 16 : sew), 0, vstart, frm));
        2: u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVV, XT, vs2, 5'h00)));
        3: u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_FVV, 1, vs2, 5'h00), 0, 0, 0, frm));
        default: u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVV, XT, $urandom_range(0, 31),
                                    5'h10 + 5'(kind - 4), vm)));
      endcase
      if (kind < 2) last_vd = vd;
    end
  end
  finish_with_dump();
endtask

// ---------------------------------------------------------------------------------------
// FP reductions one at a time, each with its own flags

localparam longint unsigned FRED_DATA = 64'h00c0_0000;
localparam longint unsigned FRED_SCALAR = FRED_DATA + 1024;
localparam longint unsigned FRED_MASK = FRED_DATA + 2048;

localparam logic [5:0] PERM_F6_REDSUM = 6'h00;
localparam logic [4:0] FFLAG_NV = 5'b10000;
localparam logic [4:0] FFLAG_OF = 5'b00100;
localparam logic [4:0] FFLAG_NX = 5'b00001;

// Data kinds of the directed FP reductions
localparam int FRED_SPREAD = 0;
localparam int FRED_CANCEL = 1;
localparam int FRED_OVERFLOW = 2;
localparam int FRED_TINY = 3;
localparam int FRED_SPECIAL = 4;
localparam int FRED_NEG_ZERO = 5;
localparam int FRED_ZEROS = 6;
localparam int FRED_HIDDEN = 7;
localparam int FRED_KINDS = 8;

function automatic int perm_exp_bits(int sew);
  return sew == 16 ? 5 : sew == 32 ? 8 : 11;
endfunction

function automatic logic [63:0] perm_fp_make(int sew, bit sign, int exponent,
                                             logic [63:0] mantissa);
  /*verilator no_inline_task*/
  int man_bits = sew - 1 - perm_exp_bits(sew);
  return (64'(sign) << (sew - 1)) | (64'(exponent) << man_bits) |
      (mantissa & ((64'd1 << man_bits) - 1));
endfunction

function automatic logic [63:0] perm_fp_qnan(int sew);
  int man_bits = sew - 1 - perm_exp_bits(sew);
  return perm_fp_make(sew, 0, (1 << perm_exp_bits(sew)) - 1, 64'd1 << (man_bits - 1));
endfunction

// A signaling NaN has the top mantissa bit clear and some other bit set
function automatic logic [63:0] perm_fp_snan(int sew, bit sign);
  int man_bits = sew - 1 - perm_exp_bits(sew);
  logic [63:0] payload = ({$urandom, $urandom} & ((64'd1 << (man_bits - 1)) - 1)) | 64'd1;
  return perm_fp_make(sew, sign, (1 << perm_exp_bits(sew)) - 1, payload);
endfunction

function automatic logic [63:0] fred_value(int kind, int sew, logic [63:0] previous, bit active);
  /*verilator no_inline_task*/
  int exp_bits = perm_exp_bits(sew);
  int man_bits = sew - 1 - exp_bits;
  int bias = (1 << (exp_bits - 1)) - 1;
  int top = (1 << exp_bits) - 2;
  int spread = sew == 16 ? 6 : sew == 32 ? 30 : 80;
  logic [63:0] mantissa = {$urandom, $urandom};
  bit sign = 1'($urandom_range(0, 1));
  int roll = $urandom_range(0, 99);
  case (kind)
    FRED_CANCEL: begin
      // Exact negations of the element before, large values and small ones
      if (roll < 35) return previous ^ (64'd1 << (sew - 1));
      if (roll < 60) return perm_fp_make(sew, sign, bias + man_bits + $urandom_range(0, 3), mantissa);
      return perm_fp_make(sew, sign, bias - $urandom_range(0, 4), mantissa);
    end
    FRED_OVERFLOW: return perm_fp_make(sew, roll < 20, top - $urandom_range(0, 2), mantissa);
    FRED_TINY: return perm_fp_make(sew, sign, $urandom_range(0, 2), mantissa);
    FRED_SPECIAL: begin
      if (roll < 4) return perm_fp_qnan(sew);
      if (roll < 6) return perm_fp_qnan(sew) | (64'(sign) << (sew - 1)) | 64'd5;
      if (roll < 9) return perm_fp_snan(sew, sign);
      if (roll < 20) return perm_fp_make(sew, 0, top + 1, 0);
      if (roll < 31) return perm_fp_make(sew, 1, top + 1, 0);
      if (roll < 50) return perm_fp_make(sew, sign, 0, 0);
      if (roll < 70) return perm_fp_make(sew, sign, bias, 0);
      if (roll < 80) return perm_fp_make(sew, sign, top, '1);
      if (roll < 90) return perm_fp_make(sew, sign, 0, 1);
      return perm_fp_make(sew, sign, bias - spread + $urandom_range(0, 2 * spread), mantissa);
    end
    FRED_NEG_ZERO: return perm_fp_make(sew, 1, 0, 0);
    FRED_ZEROS: begin
      if (roll < 70) return perm_fp_make(sew, sign, 0, 0);
      return perm_fp_make(sew, sign, bias + $urandom_range(0, 1), 64'd0);
    end
    FRED_HIDDEN: begin
      if (!active) begin
        if (roll < 50) return perm_fp_snan(sew, sign);
        if (roll < 75) return perm_fp_make(sew, sign, top + 1, 0);
        return perm_fp_qnan(sew);
      end
      return perm_fp_make(sew, sign, bias - spread + $urandom_range(0, 2 * spread), mantissa);
    end
    default: return perm_fp_make(sew, sign, bias - spread + $urandom_range(0, 2 * spread), mantissa);
  endcase
endfunction

// Accumulator start value: mostly one of the kind, now and then a zero or a signaling NaN
function automatic logic [63:0] fred_scalar(int kind, int sew);
  int roll = $urandom_range(0, 99);
  if (kind == FRED_NEG_ZERO || (kind == FRED_ZEROS && roll < 60)) return perm_fp_make(sew, roll < 80, 0, 0);
  if (roll < 8) return perm_fp_make(sew, 1'($urandom_range(0, 1)), 0, 0);
  if (roll < 11) return perm_fp_snan(sew, 0);
  return fred_value(kind == FRED_HIDDEN ? FRED_SPREAD : kind, sew, perm_fp_make(sew, 0, 1, 0), 1);
endfunction

// Element counts that are rarely a multiple of the elements in a slice
function automatic int fred_avl(int vlmax, int sew, int pick);
  int slice = 256 / sew;
  case (pick % 5)
    0: return vlmax;
    1: return slice + 1 < vlmax ? slice + 1 : vlmax;
    2: return 1;
    3: return vlmax > 1 ? vlmax - 1 : 1;
    default: begin
      int avl = $urandom_range(1, vlmax);
      if (avl % slice == 0 && avl > 1) avl--;
      return avl;
    end
  endcase
endfunction

// Run what is queued, then compare and clear the flags of that part alone
task automatic fred_flags_part(string what);
  add_fence();
  run_part();
  if (u_core.dut_fflags != u_core.model_fflags)
    tb_note($sformatf("%s: fflags %b, model %b", what, u_core.dut_fflags, u_core.model_fflags));
  u_core.dut_fflags = 0;
  u_core.model_fflags = 0;
endtask

// One reduction at vs2 = v8, vs1 = v16 (v17 for the widening forms), v0 as the mask
task automatic fred_one(int sew, int lmul, logic [5:0] f6, int avl, bit vm, logic [2:0] frm,
                        int vd);
  bit wide = f6 == PERM_F6_FWREDUSUM || f6 == PERM_F6_FWREDOSUM;
  add_vsetvli(sew, lmul, avl, perm_coin(), perm_coin());
  u_core.add(item_vec(enc_opv(f6, PERM_FVV, vd, 8, wide ? 17 : 16, vm), 0, 0, 0, frm));
  fred_flags_part($sformatf("funct6 %h e%0d lmul %0d vl %0d vm %0d frm %0d", f6, sew, lmul, avl,
                            vm, frm));
endtask

// Order-sensitive data of every kind, each reduction checked against the model's tree
task automatic test_fred_directed(int sew);
  int lmuls[5] = '{-2, 1, 2, 4, 8};
  bit wide = (sew == 16 && TRIM_FP16) || (sew == 32 && TRIM_FP64);
  int count = 0;
  u_core.add_zero_prologue();
  for (int kind = 0; kind < FRED_KINDS; kind++) begin
    logic [63:0] mask[8];
    logic [63:0] previous = perm_fp_make(sew, 0, 1, 0);
    int density = $urandom_range(0, 3);

    // Mask first, since the hidden kind puts its specials on inactive elements
    for (int w = 0; w < 8; w++) begin
      mask[w] = {$urandom, $urandom};
      if (density == 0) mask[w] |= {$urandom, $urandom};
      if (density == 1) mask[w] &= {$urandom, $urandom};
      u_core.preload(FRED_MASK + 8 * w, mask[w]);
    end
    for (int b = 0; b < 512; b += 8) begin
      logic [63:0] data = '0;
      for (int k = 0; k < 64 / sew; k++) begin
        int element = (b * 8) / sew + k;
        previous = fred_value(kind, sew, previous, mask[element/64][element%64]);
        data |= (previous & ((64'd1 << sew) - 1)) << (sew * k);
      end
      u_core.preload(FRED_DATA + b, data);
    end
    u_core.preload(FRED_SCALAR, fred_scalar(kind, sew));
    for (int b = 8; b < 64; b += 8) u_core.preload(FRED_SCALAR + b, {$urandom, $urandom});
    if (sew < 64) u_core.preload(FRED_SCALAR + 64, fred_scalar(kind, 2 * sew));
    else u_core.preload(FRED_SCALAR + 64, {$urandom, $urandom});
    for (int b = 72; b < 128; b += 8) u_core.preload(FRED_SCALAR + b, {$urandom, $urandom});
    u_core.add(item_vec(enc_vlre(8, 8, 8, XA), FRED_DATA));
    u_core.add(item_vec(enc_vlre(2, 8, 16, XA), FRED_SCALAR));
    u_core.add(item_vec(enc_vlre(1, 8, 0, XA), FRED_MASK));
    run_part();

    // Unordered sums in every rounding mode, LMUL turning with the mode
    for (int rm = 0; rm < 5; rm++) begin
      int lmul = lmuls[(rm + kind) % 5];
      int vlmax;
      if (sew == 64 && lmul < 0) lmul = 8;
      vlmax = lmul > 0 ? 512 / sew * lmul : 512 / sew / -lmul;
      fred_one(sew, lmul, PERM_F6_FREDUSUM, fred_avl(vlmax, sew, rm + kind), kind == FRED_HIDDEN ||
               perm_coin() ? 1'b0 : 1'b1, 3'(rm), 24 + count++ % 8);
      if (wide) begin
        lmul = lmuls[(rm + kind + 2) % 5];
        vlmax = lmul > 0 ? 512 / sew * lmul : 512 / sew / -lmul;
        fred_one(sew, lmul, PERM_F6_FWREDUSUM, fred_avl(vlmax, sew, rm + kind + 1),
                 kind == FRED_HIDDEN || perm_coin() ? 1'b0 : 1'b1, 3'(rm), 24 + count++ % 8);
      end
    end

    // Ordered sums, minimum and maximum once each on the same data
    for (int op = 0; op < 4; op++) begin
      logic [5:0] ops[4] = '{PERM_F6_FREDOSUM, PERM_F6_FWREDOSUM, PERM_F6_FREDMIN, PERM_F6_FREDMAX};
      int lmul = lmuls[(op + 2 * kind) % 5];
      int vlmax;
      if (ops[op] == PERM_F6_FWREDOSUM && !wide) continue;
      if (sew == 64 && lmul < 0) lmul = 2;
      // Ordered sums run one element per addition, so they stay short at LMUL 8
      if (op < 2 && lmul == 8) lmul = 4;
      vlmax = lmul > 0 ? 512 / sew * lmul : 512 / sew / -lmul;
      fred_one(sew, lmul, ops[op], fred_avl(vlmax, sew, op + kind + 3), kind == FRED_HIDDEN ||
               perm_coin() ? 1'b0 : 1'b1, 3'((kind + op) % 5), 24 + count++ % 8);
    end
  end
  finish_with_dump();
  tb_note($sformatf("%0d FP reductions at SEW %0d", count, sew));
endtask

// Cases worked out by hand from IEEE 754 and the tree of the custom instructions document.
// The model must give them exactly, and the unit must match the model as everywhere else.
task automatic fred_hand(string name, int sew, logic [5:0] f6, logic [2:0] frm, int vl,
                         logic [63:0] mask, logic [63:0] start, logic [63:0] elements[$],
                         logic [63:0] expected, logic [4:0] expected_flags);
  bit wide = f6 == PERM_F6_FWREDUSUM || f6 == PERM_F6_FWREDOSUM;
  int acc_bits = wide ? 2 * sew : sew;
  logic [63:0] acc_mask = acc_bits == 64 ? '1 : (64'd1 << acc_bits) - 1;
  logic [63:0] seen;
  logic [4:0] flags;
  for (int b = 0; b < 64; b += 8) begin
    logic [63:0] data = '0;
    for (int k = 0; k < 64 / sew; k++) begin
      int element = (b * 8) / sew + k;
      if (element < elements.size()) data |= (elements[element] & ((64'd1 << sew) - 1)) << (sew * k);
    end
    u_core.preload(FRED_DATA + b, data);
  end
  u_core.preload(FRED_SCALAR, start);
  u_core.preload(FRED_MASK, mask);
  u_core.add(item_vec(enc_vlre(1, 8, 8, XA), FRED_DATA));
  u_core.add(item_vec(enc_vlre(1, 8, 16, XA), FRED_SCALAR));
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), FRED_MASK));
  add_vsetvli(sew, 1, vl);
  u_core.add(item_vec(enc_opv(f6, PERM_FVV, 24, 8, 16, mask == '1), 0, 0, 0, frm));
  add_fence();
  run_part();
  seen = u_core.model.get_vreg(24)[63:0] & acc_mask;
  flags = u_core.model_fflags;
  tb_note($sformatf("%s: %h flags %b", name, seen, flags));
  if (seen != expected || flags != expected_flags)
    tb_error($sformatf("%s: model gives %h flags %b, expected %h flags %b", name, seen, flags,
                       expected, expected_flags));
  if (u_core.dut_fflags != expected_flags)
    tb_error($sformatf("%s: unit flags %b, expected %b", name, u_core.dut_fflags, expected_flags));
  u_core.dut_fflags = 0;
  u_core.model_fflags = 0;
endtask

task automatic test_fred_hand();
  localparam logic [63:0] S_ONE = 64'h3f80_0000;
  localparam logic [63:0] S_TWO = 64'h4000_0000;
  localparam logic [63:0] S_NEG_ZERO = 64'h8000_0000;
  localparam logic [63:0] S_INF = 64'h7f80_0000;
  localparam logic [63:0] S_QNAN = 64'h7fc0_0000;
  localparam logic [63:0] S_SNAN = 64'h7f80_0001;
  localparam logic [63:0] S_MAX = 64'h7f7f_ffff;
  localparam logic [63:0] ALL = '1;
  u_core.add_zero_prologue();

  // The example of the custom instructions document with vl = 6: 2^24 + 1 rounds to 2^24,
  // then 2^24 + 2 and 2^24 + 4 are exact. Element order would stay at 2^24.
  fred_hand("tree vl 6", 32, PERM_F6_FREDUSUM, 0, 6, ALL, 0, '{64'h4b80_0000, S_ONE, S_ONE, S_ONE,
            S_ONE, S_ONE}, 64'h4b80_0002, FFLAG_NX);
  fred_hand("ordered vl 6", 32, PERM_F6_FREDOSUM, 0, 6, ALL, 0, '{64'h4b80_0000, S_ONE, S_ONE, S_ONE,
            S_ONE, S_ONE}, 64'h4b80_0000, FFLAG_NX);
  fred_hand("tree vl 6, element 3 off", 32, PERM_F6_FREDUSUM, 0, 6, 64'h37, 0, '{64'h4b80_0000,
            S_ONE, S_ONE, S_ONE, S_ONE, S_ONE}, 64'h4b80_0001, FFLAG_NX);
  fred_hand("tree vl 6 RUP", 32, PERM_F6_FREDUSUM, 3, 6, ALL, 0, '{64'h4b80_0000, S_ONE, S_ONE, S_ONE,
            S_ONE, S_ONE}, 64'h4b80_0003, FFLAG_NX);

  // Signed zeros
  fred_hand("single -0", 32, PERM_F6_FREDUSUM, 0, 1, ALL, S_NEG_ZERO, '{S_NEG_ZERO}, S_NEG_ZERO, 0);
  fred_hand("all -0", 32, PERM_F6_FREDUSUM, 1, 4, ALL, S_NEG_ZERO, '{S_NEG_ZERO, S_NEG_ZERO,
            S_NEG_ZERO, S_NEG_ZERO}, S_NEG_ZERO, 0);
  fred_hand("-0 terms, +0 start", 32, PERM_F6_FREDUSUM, 0, 4, ALL, 0, '{S_NEG_ZERO, S_NEG_ZERO,
            S_NEG_ZERO, S_NEG_ZERO}, 0, 0);
  fred_hand("1 - 1 RNE", 32, PERM_F6_FREDUSUM, 0, 2, ALL, 0, '{S_ONE, S_ONE | S_NEG_ZERO}, 0, 0);
  fred_hand("1 - 1 RDN", 32, PERM_F6_FREDUSUM, 2, 2, ALL, 0, '{S_ONE, S_ONE | S_NEG_ZERO},
            S_NEG_ZERO, 0);
  fred_hand("1 - 1 RDN ordered", 32, PERM_F6_FREDOSUM, 2, 2, ALL, 0, '{S_ONE, S_ONE | S_NEG_ZERO},
            S_NEG_ZERO, 0);

  // NaNs and infinities
  fred_hand("inf - inf", 32, PERM_F6_FREDUSUM, 0, 2, ALL, S_ONE, '{S_INF, S_INF | S_NEG_ZERO}, S_QNAN,
            FFLAG_NV);
  fred_hand("inf + inf", 32, PERM_F6_FREDUSUM, 0, 3, ALL, S_ONE, '{S_INF, S_INF, S_TWO}, S_INF, 0);
  fred_hand("active sNaN", 32, PERM_F6_FREDUSUM, 0, 2, ALL, S_ONE, '{S_ONE, S_SNAN}, S_QNAN, FFLAG_NV);
  fred_hand("inactive sNaN", 32, PERM_F6_FREDUSUM, 0, 2, 64'h1, S_ONE, '{S_ONE, S_SNAN}, S_TWO, 0);
  fred_hand("quiet NaN with payload", 32, PERM_F6_FREDUSUM, 0, 2, ALL, S_ONE, '{S_ONE,
            64'hffc1_2345}, S_QNAN, 0);
  fred_hand("no active element, sNaN start", 32, PERM_F6_FREDUSUM, 0, 2, 64'h0, S_SNAN, '{S_ONE,
            S_SNAN}, S_SNAN, 0);
  fred_hand("no active element, ordered", 32, PERM_F6_FREDOSUM, 0, 2, 64'h0, S_SNAN, '{S_ONE,
            S_SNAN}, S_SNAN, 0);
  fred_hand("no active element, min", 32, PERM_F6_FREDMIN, 0, 2, 64'h0, S_SNAN, '{S_ONE, S_ONE},
            S_SNAN, 0);

  // Overflow in each rounding mode; sums of subnormals are exact and raise nothing
  fred_hand("overflow RNE", 32, PERM_F6_FREDUSUM, 0, 2, ALL, 0, '{S_MAX, S_MAX}, S_INF,
            FFLAG_OF | FFLAG_NX);
  fred_hand("overflow RTZ", 32, PERM_F6_FREDUSUM, 1, 2, ALL, 0, '{S_MAX, S_MAX}, S_MAX,
            FFLAG_OF | FFLAG_NX);
  fred_hand("overflow RDN", 32, PERM_F6_FREDUSUM, 2, 2, ALL, 0, '{S_MAX, S_MAX}, S_MAX,
            FFLAG_OF | FFLAG_NX);
  fred_hand("negative overflow RDN", 32, PERM_F6_FREDUSUM, 2, 2, ALL, 0, '{S_MAX | S_NEG_ZERO,
            S_MAX | S_NEG_ZERO}, S_INF | S_NEG_ZERO, FFLAG_OF | FFLAG_NX);
  fred_hand("overflow RUP", 32, PERM_F6_FREDUSUM, 3, 2, ALL, 0, '{S_MAX, S_MAX}, S_INF,
            FFLAG_OF | FFLAG_NX);
  fred_hand("overflow RMM", 32, PERM_F6_FREDUSUM, 4, 2, ALL, 0, '{S_MAX, S_MAX}, S_INF,
            FFLAG_OF | FFLAG_NX);
  fred_hand("subnormal sum", 32, PERM_F6_FREDUSUM, 0, 3, ALL, 0, '{64'h1, 64'h1, 64'h1}, 64'h3, 0);
  fred_hand("subnormal cancel RDN", 32, PERM_F6_FREDUSUM, 2, 2, ALL, 64'h5, '{64'h8000_0003,
            64'h8000_0002}, S_NEG_ZERO, 0);

  // Minimum and maximum: -0 is below +0, NaNs are ignored beside numbers
  fred_hand("min of zeros", 32, PERM_F6_FREDMIN, 0, 2, ALL, 0, '{0, S_NEG_ZERO}, S_NEG_ZERO, 0);
  fred_hand("max of zeros", 32, PERM_F6_FREDMAX, 0, 2, ALL, S_NEG_ZERO, '{S_NEG_ZERO, 0}, 0, 0);
  fred_hand("min beside a quiet NaN", 32, PERM_F6_FREDMIN, 0, 2, ALL, S_QNAN, '{S_QNAN, S_ONE},
            S_ONE, 0);
  fred_hand("min beside a signaling NaN", 32, PERM_F6_FREDMIN, 0, 2, ALL, 64'h4040_0000, '{S_SNAN,
            S_TWO}, S_TWO, FFLAG_NV);
  fred_hand("max of NaNs", 32, PERM_F6_FREDMAX, 0, 2, ALL, 64'h7fc0_0123, '{S_QNAN, 64'hffc0_0001},
            S_QNAN, 0);
  fred_hand("max of NaNs with a signaling one", 32, PERM_F6_FREDMAX, 0, 2, ALL, S_QNAN, '{S_SNAN,
            S_QNAN}, S_QNAN, FFLAG_NV);
  fred_hand("max with -inf", 32, PERM_F6_FREDMAX, 0, 2, ALL, S_INF | S_NEG_ZERO, '{S_INF |
            S_NEG_ZERO, S_NEG_ZERO | S_ONE}, S_NEG_ZERO | S_ONE, 0);

  // FP16: 2048 + 1 rounds to 2048, then 2050 and 2052 are exact
  if (TRIM_FP16) begin
    fred_hand("tree vl 6 FP16", 16, PERM_F6_FREDUSUM, 0, 6, ALL, 0, '{64'h6800, 64'h3c00, 64'h3c00,
              64'h3c00, 64'h3c00, 64'h3c00}, 64'h6802, FFLAG_NX);
    fred_hand("overflow FP16", 16, PERM_F6_FREDUSUM, 0, 2, ALL, 0, '{64'h7bff, 64'h7bff}, 64'h7c00,
              FFLAG_OF | FFLAG_NX);
    fred_hand("widened first FP16", 16, PERM_F6_FWREDUSUM, 0, 2, ALL, 0, '{64'h7bff, 64'h7bff},
              64'h47ff_e000, 0);
    fred_hand("widened sNaN FP16", 16, PERM_F6_FWREDUSUM, 0, 2, ALL, S_ONE, '{64'h3c00, 64'h7c01},
              S_QNAN, FFLAG_NV);
    fred_hand("widened ordered FP16", 16, PERM_F6_FWREDOSUM, 2, 3, ALL, S_NEG_ZERO, '{64'h8000,
              64'h8000, 64'h8000}, S_NEG_ZERO, 0);
  end

  // FP64: the same tree one format up, and FP32 widened to FP64
  if (TRIM_FP64) begin
    fred_hand("tree vl 6 FP64", 64, PERM_F6_FREDUSUM, 0, 6, ALL, 0, '{64'h4340_0000_0000_0000,
              64'h3ff0_0000_0000_0000, 64'h3ff0_0000_0000_0000, 64'h3ff0_0000_0000_0000,
              64'h3ff0_0000_0000_0000, 64'h3ff0_0000_0000_0000}, 64'h4340_0000_0000_0002,
              FFLAG_NX);
    fred_hand("widened first FP32", 32, PERM_F6_FWREDUSUM, 0, 2, ALL, 0, '{S_MAX, S_MAX},
              64'h47ff_ffff_e000_0000, 0);
    fred_hand("widened inf - inf FP32", 32, PERM_F6_FWREDOSUM, 0, 2, ALL, 0, '{S_INF, S_INF |
              S_NEG_ZERO}, 64'h7ff8_0000_0000_0000, FFLAG_NV);
  end
  finish_with_dump();
endtask

// ---------------------------------------------------------------------------------------
// Rates of the permutation unit

// Cycles per instruction of a stream of independent ones at VLMAX, from the first request
// to the last completion
task automatic perm_stream(int sew, int lmul, logic [31:0] insn, int count, output real cycles,
                           input logic [63:0] op1 = 0);
  add_vsetvli(sew, lmul, 64'd1 << 20);
  for (int i = 0; i < count; i++) u_core.add(item_vec(insn, op1));
  add_fence();
  run_part();
  cycles = real'(u_core.last_cmpl_cycle - u_core.first_req_cycle + 1) / real'(count);
endtask

// Cycles of one instruction in a back-to-back stream: a stream of 2 x count instructions
// less one of count, so the fill and the drain of the pipeline cancel. The average over
// the longer stream, fill and drain included, is given beside it.
task automatic perm_stream_steady(int sew, int lmul, logic [31:0] insn, int count,
                                  output real cycles, output real average,
                                  input logic [63:0] op1 = 0);
  real short_cycles;
  real long_cycles;
  perm_stream(sew, lmul, insn, count, short_cycles, op1);
  perm_stream(sew, lmul, insn, 2 * count, long_cycles, op1);
  average = long_cycles;
  cycles = (long_cycles * real'(2 * count) - short_cycles * real'(count)) / real'(count);
endtask

// Load v8-v31 with FP data of one width (normal values only) and v0 with random bits
task automatic perm_rate_data(int sew);
  for (int b = 0; b < 2048; b += 8) begin
    logic [63:0] data = '0;
    if (sew == 8) data = {$urandom, $urandom};
    else
      for (int k = 0; k < 64 / sew; k++)
      data |= (fred_value(FRED_SPREAD, sew, 0, 1) & ((64'd1 << sew) - 1)) << (sew * k);
    u_core.preload(FRED_DATA + b, data);
  end
  u_core.add(item_vec(enc_vlre(8, 8, 8, XA), FRED_DATA));
  u_core.add(item_vec(enc_vlre(8, 8, 16, XA), FRED_DATA + 512));
  u_core.add(item_vec(enc_vlre(8, 8, 24, XA), FRED_DATA + 1024));
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), FRED_DATA + 1536));
  add_fence();
  run_part();
endtask

// Source slices a cycle of a reduction at LMUL 8, and the cost of each slice beyond LMUL 1
task automatic perm_rate_reduction(string name, int sew, logic [5:0] f6, logic [2:0] funct3,
                                   ref int misses);
  real cycles_m8;
  real average_m8;
  real cycles_m1;
  real average_m1;
  real rate;
  perm_stream_steady(sew, 8, enc_opv(f6, funct3, 24, 8, 16), 8, cycles_m8, average_m8);
  perm_stream_steady(sew, 1, enc_opv(f6, funct3, 24, 8, 16), 8, cycles_m1, average_m1);
  rate = 16.0 / cycles_m8;
  tb_note($sformatf("%s e%0d: %0.1f cycles at LMUL 8 back to back (%0.1f with fill), %0.1f at LMUL 1",
                    name, sew, cycles_m8, average_m8, cycles_m1));
  print_figure($sformatf("%s_e%0d_m8_source_slices_per_cycle", name, sew), rate, 1.0);
  print_reported($sformatf("%s_e%0d_m8_cycles", name, sew), cycles_m8);
  print_reported($sformatf("%s_e%0d_m8_cycles_with_fill", name, sew), average_m8);
  print_reported($sformatf("%s_e%0d_m1_cycles", name, sew), cycles_m1);
  if (rate < 1.0) misses++;
endtask

task automatic test_perf_perm_ired();
  int misses = 0;
  int sews[4] = '{8, 16, 32, 64};
  set_performance_knobs();
  u_core.add_zero_prologue();
  perm_rate_data(8);
  foreach (sews[s]) perm_rate_reduction("vredsum", sews[s], PERM_F6_REDSUM, PERM_MVV, misses);
  if (misses != 0) tb_error($sformatf("%0d vredsum rates below one source slice a cycle", misses));
  finish_with_dump();
endtask

task automatic test_perf_perm_fred();
  int misses = 0;
  int sews[3] = '{16, 32, 64};
  set_performance_knobs();
  u_core.add_zero_prologue();
  foreach (sews[s]) begin
    if ((sews[s] == 16 && !TRIM_FP16) || (sews[s] == 64 && !TRIM_FP64)) continue;
    perm_rate_data(sews[s]);
    perm_rate_reduction("vfredusum", sews[s], PERM_F6_FREDUSUM, PERM_FVV, misses);
    perm_rate_reduction("vfredmax", sews[s], PERM_F6_FREDMAX, PERM_FVV, misses);
  end
  if (misses != 0) tb_error($sformatf("%0d FP reduction rates below one source slice a cycle", misses));
  finish_with_dump();
endtask

// The ordered sum is bounded by one element per adder latency: the operand register and the
// five stages of the FMA slot, six cycles
task automatic test_perf_perm_fredosum();
  int misses = 0;
  int sews[3] = '{16, 32, 64};
  set_performance_knobs();
  u_core.add_zero_prologue();
  foreach (sews[s]) begin
    real cycles;
    real cycles_m1;
    real per_element;
    if ((sews[s] == 16 && !TRIM_FP16) || (sews[s] == 64 && !TRIM_FP64)) continue;
    perm_rate_data(sews[s]);
    perm_stream(sews[s], 8, enc_opv(PERM_F6_FREDOSUM, PERM_FVV, 24, 8, 16), 4, cycles);
    perm_stream(sews[s], 1, enc_opv(PERM_F6_FREDOSUM, PERM_FVV, 24, 8, 16), 4, cycles_m1);
    per_element = cycles / real'(4096 / sews[s]);
    tb_note($sformatf("vfredosum e%0d: %0.1f cycles at LMUL 8, %0.1f at LMUL 1", sews[s], cycles,
                      cycles_m1));
    print_figure($sformatf("vfredosum_e%0d_m8_cycles_per_element", sews[s]), per_element, 6.0);
    print_reported($sformatf("vfredosum_e%0d_cycles_per_element_beyond_m1", sews[s]), (cycles -
                   cycles_m1) / real'(3584 / sews[s]));
    if (per_element > 6.0) misses++;
  end
  if (misses != 0) tb_error($sformatf("%0d vfredosum rates above six cycles an element", misses));
  finish_with_dump();
endtask

// One slide, gather or vcompress stream at LMUL 8, and at LMUL 1 for the fixed cost
task automatic perm_rate_move(string name, logic [31:0] insn, real slices, int count,
                              output real rate, input logic [63:0] op1 = 0);
  real cycles;
  real average;
  real cycles_m1;
  real average_m1;
  perm_stream_steady(32, 8, insn, count, cycles, average, op1);
  perm_stream_steady(32, 1, insn, count, cycles_m1, average_m1, op1);
  rate = slices / cycles;
  tb_note($sformatf("%s e32: %0.1f cycles at LMUL 8 back to back (%0.1f with fill), %0.1f at LMUL 1",
                    name, cycles, average, cycles_m1));
  print_figure($sformatf("%s_e32_m8_slices_per_cycle", name), rate, 1.0);
  print_reported($sformatf("%s_e32_m8_cycles", name), cycles);
  print_reported($sformatf("%s_e32_m8_cycles_with_fill", name), average);
  print_reported($sformatf("%s_e32_m1_cycles", name), cycles_m1);
endtask

// Back-to-back vcompress at LMUL 8 and VLMAX with one selection mask in v16. The rate is
// reported only, because a mask that leaves a partial last slice or spans two slices costs
// a cycle an instruction.
task automatic perm_compress_mask_rate(string name, int sew, logic [511:0] mask);
  real cycles;
  real average;
  add_fence();
  run_part();
  for (int b = 0; b < 64; b += 8) u_core.preload(FRED_MASK + b, mask[b*8+:64]);
  u_core.add(item_vec(enc_vlre(1, 8, 16, XA), FRED_MASK));
  add_fence();
  run_part();
  perm_stream_steady(sew, 8, enc_opv(PERM_F6_COMPRESS, PERM_MVV, 24, 8, 16), 12, cycles, average);
  tb_note($sformatf("vcompress e%0d %s (%0d of %0d selected): %0.2f cycles back to back (%0.2f with fill)",
                    sew, name, $countones(mask), 4096 / sew, cycles, average));
  print_reported($sformatf("vcompress_e%0d_m8_%s_cycles", sew, name), cycles);
  print_reported($sformatf("vcompress_e%0d_m8_%s_cycles_with_fill", sew, name), average);
endtask

// A random mask of the given number of set bits among the first count
function automatic logic [511:0] perm_random_mask(int count, int set);
  logic [511:0] mask = '0;
  for (int i = 0; i < count; i++) mask[i] = 1'b1;
  while ($countones(mask) > set) mask[$urandom_range(0, count - 1)] = 1'b0;
  return mask;
endfunction

task automatic perm_compress_masks();
  logic [511:0] ones128 = {384'd0, {128{1'b1}}};
  logic [511:0] random512;
  for (int w = 0; w < 16; w++) random512[w*32+:32] = $urandom;
  perm_compress_mask_rate("all_ones", 32, ones128);
  perm_compress_mask_rate("all_but_bit0", 32, ones128 & ~512'd1);
  perm_compress_mask_rate("elements_28_to_127", 32, ones128 & ~((512'd1 << 28) - 1));
  perm_compress_mask_rate("elements_0_to_99", 32, (512'd1 << 100) - 1);
  for (int k = 0; k < 4; k++)
  perm_compress_mask_rate($sformatf("random_%0d", k), 32, perm_random_mask(128, $urandom_range(
                          65, 127)));
  perm_compress_mask_rate("all_ones", 8, '1);
  perm_compress_mask_rate("all_but_bit0", 8, ~512'd1);
  perm_compress_mask_rate("random", 8, random512);
  perm_compress_mask_rate("random", 64, random512 & {448'd0, {64{1'b1}}});
endtask

task automatic test_perf_perm_move(string which);
  real rate;
  real rate_up;
  set_performance_knobs();
  u_core.add_zero_prologue();
  perm_rate_data(8);

  // Indices below VLMAX for the gather, a selection mask for vcompress
  for (int b = 0; b < 512; b += 8) u_core.preload(FRED_DATA + 2048 + b, {$urandom, $urandom} &
                                                  64'h0000_007f_0000_007f);
  u_core.add(item_vec(enc_vlre(8, 8, 16, XA), FRED_DATA + 2048));
  add_fence();
  run_part();
  case (which)
    "slide": begin
      perm_rate_move("vslidedown", enc_opv(PERM_F6_SLIDEDOWN, PERM_IVX, 24, 8, XA), 16.0, 8, rate, 3);
      perm_rate_move("vslideup", enc_opv(PERM_F6_SLIDEUP, PERM_IVX, 24, 8, XA), 16.0, 8, rate_up, 3);
      if (rate_up < rate) rate = rate_up;
    end
    "gather": begin
      // Every destination slice takes a pass over the whole source group
      perm_rate_move("vrgather_vv", enc_opv(PERM_F6_RGATHER, PERM_IVV, 24, 8, 16), 256.0, 4, rate);
    end
    default: begin
      perm_rate_move("vcompress", enc_opv(PERM_F6_COMPRESS, PERM_MVV, 24, 8, 16), 16.0, 8, rate);
      perm_compress_masks();
    end
  endcase
  if (rate < 1.0) tb_error($sformatf("%s at %0.2f slices a cycle, target 1", which, rate));
  finish_with_dump();
endtask

// ---------------------------------------------------------------------------------------
// Offsets and indices at and past VLMAX

// An index of the given width around VLMAX, or one whose low bits alone would be in range
function automatic logic [63:0] perm_edge_index(int width, int vlmax, int avl, int i);
  logic [63:0] top = width == 64 ? '1 : (64'd1 << width) - 1;
  case ($urandom_range(0, 8))
    0: return 64'(i % vlmax);
    1: return 64'(vlmax - 1);
    2: return 64'(vlmax) & top;
    3: return 64'(vlmax + 1) & top;
    4: return top;
    5: return ((64'd1 << (width - 1)) | 64'(i % vlmax)) & top;
    6: return avl < vlmax ? 64'($urandom_range(avl, vlmax - 1)) : 64'(vlmax - 1);
    7: return (64'(vlmax) << $urandom_range(0, 2)) & top;
    default: return 64'($urandom_range(0, vlmax - 1));
  endcase
endfunction

// Index registers v16-v23 at the given element width. Memory is written behind the unit's
// back, so a fence first lets every older read return.
task automatic perm_edge_indices(int width, int vlmax, int avl);
  add_fence();
  run_part();
  for (int b = 0; b < 512; b += 8) begin
    logic [63:0] data = '0;
    for (int k = 0; k < 64 / width; k++)
    data |= (perm_edge_index(width, vlmax, avl, b * 8 / width + k) &
             (width == 64 ? '1 : (64'd1 << width) - 1)) << (width * k);
    u_core.preload(FRED_DATA + 2048 + b, data);
  end
  u_core.add(item_vec(enc_vlre(8, 8, 16, XA), FRED_DATA + 2048));
  run_part();
endtask

task automatic test_perm_vlmax();
  int sews[10] = '{8, 8, 8, 16, 16, 32, 32, 32, 64, 64};
  int lmuls[10] = '{-8, 1, 8, -4, 2, -2, 1, 4, 1, 8};
  u_core.add_zero_prologue();
  fill_random(FRED_DATA, 2048);
  u_core.add(item_vec(enc_vlre(8, 8, 8, XA), FRED_DATA));
  u_core.add(item_vec(enc_vlre(8, 8, 24, XA), FRED_DATA + 512));
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), FRED_DATA + 1024));
  run_part();
  foreach (sews[c]) begin
    int sew = sews[c];
    int lmul = lmuls[c];
    int vlmax = lmul > 0 ? 512 / sew * lmul : 512 / sew / -lmul;
    int avl = perm_coin() ? vlmax : $urandom_range(1, vlmax);
    logic [63:0] offsets[$] = '{64'(vlmax - 1), 64'(vlmax), 64'(vlmax + 1), 64'(2 * vlmax),
                                64'h1_0000_0001, 64'h8000_0000_0000_0000, '1};
    logic [63:0] indices[$] = '{64'(vlmax - 1), 64'(vlmax), 64'(vlmax + 1),
                                64'h1_0000_0000 | 64'(vlmax - 1), 64'h8000_0000_0000_0001, '1,
                                (sew == 64 ? 64'd0 : 64'd1 << sew) | 64'd1};
    tb_note($sformatf("e%0d lmul %0d: VLMAX %0d, vl %0d", sew, lmul, vlmax, avl));
    perm_edge_indices(sew, vlmax, avl);
    add_vsetvli(sew, lmul, avl, perm_coin(), perm_coin());
    foreach (offsets[k]) begin
      u_core.add(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_IVX, 24, 8, XA, perm_coin()), offsets[k]));
      u_core.add(item_vec(enc_opv(PERM_F6_SLIDEDOWN, PERM_IVX, 24, 8, XA, perm_coin()), offsets[k]
                 ));
    end
    foreach (indices[k])
    u_core.add(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVX, 24, 8, XA, perm_coin()), indices[k]));
    u_core.add(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_IVI, 24, 8, 31, perm_coin())));
    u_core.add(item_vec(enc_opv(PERM_F6_SLIDEDOWN, PERM_IVI, 24, 8, 31, perm_coin())));
    u_core.add(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVI, 24, 8, 31, perm_coin())));
    if (vlmax <= 32) begin
      u_core.add(item_vec(enc_opv(PERM_F6_SLIDEDOWN, PERM_IVI, 24, 8, vlmax - 1, perm_coin())));
      u_core.add(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVI, 24, 8, vlmax - 1, perm_coin())));
      if (vlmax < 32) begin
        u_core.add(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_IVI, 24, 8, vlmax, perm_coin())));
        u_core.add(item_vec(enc_opv(PERM_F6_SLIDEDOWN, PERM_IVI, 24, 8, vlmax, perm_coin())));
        u_core.add(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVI, 24, 8, vlmax, perm_coin())));
      end
    end
    u_core.add(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVV, 24, 8, 16)));
    u_core.add(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVV, 24, 8, 16, 0)));
    run_part();

    // 16-bit indices, where the group of vs1 is legal
    if (!(sew == 8 && lmul == 8)) begin
      perm_edge_indices(16, vlmax, avl);
      add_vsetvli(sew, lmul, avl, perm_coin(), perm_coin());
      u_core.add(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_IVV, 24, 8, 16)));
      u_core.add(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_IVV, 24, 8, 16, 0)));
      run_part();
    end
  end
  finish_with_dump();
endtask

// vl = 0 and vstart >= vl on every operation of the unit; the model decides what is illegal
task automatic test_perm_vl0_all();
  item_t ops[$];
  u_core.add_zero_prologue();
  fill_random(FRED_DATA, 2048);
  u_core.add(item_vec(enc_vlre(8, 8, 8, XA), FRED_DATA));
  u_core.add(item_vec(enc_vlre(8, 8, 16, XA), FRED_DATA + 512));
  u_core.add(item_vec(enc_vlre(8, 8, 24, XA), FRED_DATA + 1024));
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), FRED_DATA + 1536));

  // Every operation once, with its scalar operand
  for (int f6 = 0; f6 < 8; f6++) ops.push_back(item_vec(enc_opv(6'(f6), PERM_MVV, 24, 8, 16, f6 % 2)));
  ops.push_back(item_vec(enc_opv(PERM_F6_WREDSUMU, PERM_IVV, 24, 8, 16)));
  ops.push_back(item_vec(enc_opv(PERM_F6_WREDSUM, PERM_IVV, 25, 8, 16, 0)));
  ops.push_back(item_vec(enc_opv(PERM_F6_FREDUSUM, PERM_FVV, 24, 8, 16)));
  ops.push_back(item_vec(enc_opv(PERM_F6_FREDOSUM, PERM_FVV, 25, 8, 16, 0)));
  ops.push_back(item_vec(enc_opv(PERM_F6_FREDMIN, PERM_FVV, 26, 8, 16)));
  ops.push_back(item_vec(enc_opv(PERM_F6_FREDMAX, PERM_FVV, 27, 8, 16, 0)));
  ops.push_back(item_vec(enc_opv(PERM_F6_FWREDUSUM, PERM_FVV, 28, 8, 16)));
  ops.push_back(item_vec(enc_opv(PERM_F6_FWREDOSUM, PERM_FVV, 29, 8, 16, 0)));
  ops.push_back(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_IVX, 24, 8, XA), 1));
  ops.push_back(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_IVI, 24, 8, 1, 0)));
  ops.push_back(item_vec(enc_opv(PERM_F6_SLIDEDOWN, PERM_IVX, 24, 8, XA, 0), 2));
  ops.push_back(item_vec(enc_opv(PERM_F6_SLIDEDOWN, PERM_IVI, 24, 8, 2)));
  ops.push_back(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_MVX, 24, 8, XA), 64'h1234_5678_9abc_def0));
  ops.push_back(item_vec(enc_opv(PERM_F6_SLIDEDOWN, PERM_MVX, 24, 8, XA, 0), 64'h0fed_cba9_8765_4321));
  ops.push_back(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_FVF, 24, 8, 1), 64'hffff_ffff_3fc0_0000));
  ops.push_back(item_vec(enc_opv(PERM_F6_SLIDEDOWN, PERM_FVF, 24, 8, 1, 0), 64'hffff_ffff_bfc0_0000));
  ops.push_back(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVV, 24, 8, 16)));
  ops.push_back(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVX, 24, 8, XA, 0), 1));
  ops.push_back(item_vec(enc_opv(PERM_F6_RGATHER, PERM_IVI, 24, 8, 3)));
  ops.push_back(item_vec(enc_opv(PERM_F6_SLIDEUP, PERM_IVV, 24, 8, 16, 0)));
  ops.push_back(item_vec(enc_opv(PERM_F6_COMPRESS, PERM_MVV, 24, 8, 16)));
  for (int f6 = 6'h18; f6 <= 6'h1f; f6++) ops.push_back(item_vec(enc_opv(6'(f6), PERM_MVV, 2, 3, 4)));
  for (int op = 1; op <= 3; op++)
  ops.push_back(item_vec(enc_opv(PERM_F6_MUNARY, PERM_MVV, 2, 3, op, op != 2)));
  ops.push_back(item_vec(enc_opv(PERM_F6_MUNARY, PERM_MVV, 24, 3, 5'h10, 0)));
  ops.push_back(item_vec(enc_opv(PERM_F6_MUNARY, PERM_MVV, 24, 0, 5'h11)));
  ops.push_back(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVV, XT, 3, 5'h10)));
  ops.push_back(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVV, XT, 3, 5'h11, 0)));
  ops.push_back(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVV, XT, 8, 5'h00)));
  ops.push_back(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_FVV, 1, 8, 5'h00)));
  ops.push_back(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVX, 24, 0, XA), 64'h7766_5544_3322_1100));
  ops.push_back(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_FVF, 25, 0, 1), 64'hffff_ffff_4049_0fdb));

  // vl = 0 at two element widths, then vstart at and past vl, then below vl
  for (int round = 0; round < 5; round++) begin
    logic [8:0] vstart = round < 2 ? 9'd0 : round == 2 ? 9'd5 : round == 3 ? 9'($urandom_range(6, 40)) : 9'd3;
    if (round == 0) add_vsetvli(32, 2, 0);
    else if (round == 1) add_vsetvli(16, 1, 0);
    else add_vsetvli(32, 2, 5);
    foreach (ops[k]) begin
      item_t item = ops[k];
      item.vstart = round == 4 && k % 2 == 1 ? 9'd0 : vstart;
      u_core.add(item);
    end
  end
  finish_with_dump();
endtask
