// Floating-point arithmetic of the reference model

`ifndef BV_REF_FP_SVH
`define BV_REF_FP_SVH

// Not every caller of the shared unpack step uses all of its outputs, and
// not every includer uses every constant.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM

// Formats and rounding modes
localparam logic [1:0] BV_FMT_H = 2'd1;
localparam logic [1:0] BV_FMT_S = 2'd2;
localparam logic [1:0] BV_FMT_D = 2'd3;

localparam logic [2:0] BV_RM_RNE = 3'd0;
localparam logic [2:0] BV_RM_RTZ = 3'd1;
localparam logic [2:0] BV_RM_RDN = 3'd2;
localparam logic [2:0] BV_RM_RUP = 3'd3;
localparam logic [2:0] BV_RM_RMM = 3'd4;
// Round to odd has no frm encoding. We use the reserved value 5 internally
// for vfncvt.rod.f.f.w only.
localparam logic [2:0] BV_RM_ROD = 3'd5;

localparam logic [1:0] BV_DOT_FP32 = 2'd0;
localparam logic [1:0] BV_DOT_FP16 = 2'd1;
localparam logic [1:0] BV_DOT_BF16 = 2'd2;

// Flag bits
localparam int BV_FLAG_NV = 4;
localparam int BV_FLAG_DZ = 3;
localparam int BV_FLAG_OF = 2;
localparam int BV_FLAG_UF = 1;
localparam int BV_FLAG_NX = 0;

// Every finite operand and exact intermediate fits this width
localparam int BV_FP_WIDTH = 320;
typedef logic [BV_FP_WIDTH-1:0] bv_fp_wide_t;

// Format parameters
function automatic int bv_fp_ebits(input logic [1:0] fmt);
  case (fmt)
    BV_FMT_H: return 5;
    BV_FMT_S: return 8;
    default:  return 11;
  endcase
endfunction

function automatic int bv_fp_mbits(input logic [1:0] fmt);
  case (fmt)
    BV_FMT_H: return 10;
    BV_FMT_S: return 23;
    default:  return 52;
  endcase
endfunction

function automatic logic [63:0] bv_fp_width_mask(input int width);
  return (width >= 64) ? {64{1'b1}} : ((64'd1 << width) - 64'd1);
endfunction

function automatic logic [63:0] bv_fp_canonical_nan(input logic [1:0] fmt);
  case (fmt)
    BV_FMT_H: return 64'h7e00;
    BV_FMT_S: return 64'h7fc0_0000;
    default:  return 64'h7ff8_0000_0000_0000;
  endcase
endfunction

function automatic logic [63:0] bv_fp_pack_inf(input int ebits, input int mbits, input logic sign);
  return ({63'd0, sign} << (ebits + mbits)) | (bv_fp_width_mask(ebits) << mbits);
endfunction

// Leading one position, -1 for zero
function automatic int bv_fp_msb(input bv_fp_wide_t value);
  /*verilator no_inline_task*/
  int pos;
  if (value == '0) return -1;
  pos = 0;
  for (int step = 256; step >= 1; step = step / 2) begin
    if ((value >> (pos + step)) != '0) pos = pos + step;
  end
  return pos;
endfunction

// Unpack into (-1)^sign * mant * 2^exp
function automatic void bv_fp_unpack(input int ebits, input int mbits, input logic [63:0] x,
                                     output logic sign, output int exp, output logic [63:0] mant,
                                     output logic is_zero, output logic is_inf, output logic is_nan,
                                     output logic is_snan);
  /*verilator no_inline_task*/
  logic [63:0] efield;
  logic [63:0] ffield;
  int bias;

  bias = (1 << (ebits - 1)) - 1;
  efield = (x >> mbits) & bv_fp_width_mask(ebits);
  ffield = x & bv_fp_width_mask(mbits);
  sign = x[ebits+mbits];
  is_zero = 1'b0;
  is_inf = 1'b0;
  is_nan = 1'b0;
  is_snan = 1'b0;
  mant = ffield;
  exp = 1 - bias - mbits;
  if (efield == bv_fp_width_mask(ebits)) begin
    is_inf  = (ffield == 0);
    is_nan  = (ffield != 0);
    is_snan = (ffield != 0) && !ffield[mbits-1];
  end else if (efield == 0) begin
    is_zero = (ffield == 0);
  end else begin
    mant = ffield | (64'd1 << mbits);
    exp  = int'(efield) - bias - mbits;
  end
endfunction

// Integer rounding of mant / 2^shift, shift >= 1
function automatic void bv_fp_round_bits(input bv_fp_wide_t mant, input int shift,
                                         input logic [2:0] rm, input logic sign,
                                         output bv_fp_wide_t rounded, output logic inexact);
  /*verilator no_inline_task*/
  bv_fp_wide_t kept;
  bv_fp_wide_t rest;
  bv_fp_wide_t half;
  logic above_half;
  logic at_half;
  logic increment;

  if (shift > bv_fp_msb(mant) + 1) begin
    kept = '0;
    inexact = (mant != '0);
    above_half = 1'b0;
    at_half = 1'b0;
  end else begin
    kept = mant >> shift;
    rest = mant & ~({BV_FP_WIDTH{1'b1}} << shift);
    half = bv_fp_wide_t'(1) << (shift - 1);
    inexact = (rest != '0);
    above_half = (rest > half);
    at_half = (rest == half);
  end

  case (rm)
    BV_RM_RTZ: increment = 1'b0;
    BV_RM_RDN: increment = inexact && sign;
    BV_RM_RUP: increment = inexact && !sign;
    BV_RM_RMM: increment = above_half || at_half;
    BV_RM_ROD: increment = 1'b0;
    default:   increment = above_half || (at_half && kept[0]);
  endcase

  rounded = kept + bv_fp_wide_t'(increment);
  if (rm == BV_RM_ROD && inexact) rounded[0] = 1'b1;
endfunction

// Round (-1)^sign * mant * 2^exp to the format. mant must be nonzero.
// extra_nx marks a value known to be inexact already (dot4 sticky).
function automatic logic [63:0] bv_fp_round_pack(
    input int ebits, input int mbits, input logic sign, input int exp, input bv_fp_wide_t mant,
    input logic [2:0] rm, input logic extra_nx, output logic [4:0] flags);
  /*verilator no_inline_task*/
  int prec;
  int bias;
  int emin;
  int lead;
  int top;
  int lsb;
  int shift;
  int biased;
  logic tiny;
  logic inexact;
  logic unused_nx;
  logic to_inf;
  bv_fp_wide_t rounded;
  logic [63:0] frac;

  prec  = mbits + 1;
  bias  = (1 << (ebits - 1)) - 1;
  emin  = 1 - bias;
  lead  = bv_fp_msb(mant);
  top   = lead + exp;
  flags = '0;

  // Tininess after rounding, unbounded exponent
  if (lead - (prec - 1) > 0) begin
    bv_fp_round_bits(mant, lead - (prec - 1), rm, sign, rounded, unused_nx);
    tiny = (top + ((rounded >> prec) != '0 ? 1 : 0)) < emin;
  end else begin
    tiny = (top < emin);
  end

  // Round at the normal or subnormal LSB
  lsb   = (top > emin) ? top - (prec - 1) : emin - (prec - 1);
  shift = lsb - exp;
  if (shift > 0) begin
    bv_fp_round_bits(mant, shift, rm, sign, rounded, inexact);
  end else begin
    rounded = mant << (-shift);
    inexact = 1'b0;
  end
  if ((rounded >> prec) != '0) begin
    rounded = rounded >> 1;
    lsb = lsb + 1;
  end
  inexact = inexact || extra_nx;

  biased  = rounded[prec-1] ? lsb + (prec - 1) + bias : 0;
  if (biased >= (1 << ebits) - 1) begin
    flags[BV_FLAG_OF] = 1'b1;
    flags[BV_FLAG_NX] = 1'b1;
    case (rm)
      BV_RM_RNE, BV_RM_RMM: to_inf = 1'b1;
      BV_RM_RUP:            to_inf = !sign;
      BV_RM_RDN:            to_inf = sign;
      BV_RM_RTZ, BV_RM_ROD: to_inf = 1'b0;
      default:              to_inf = 1'b1;
    endcase
    return to_inf ? bv_fp_pack_inf(ebits, mbits, sign) : bv_fp_pack_inf(ebits, mbits, sign) - 64'd1;
  end

  flags[BV_FLAG_NX] = inexact;
  flags[BV_FLAG_UF] = inexact && tiny;
  frac = rounded[63:0] & bv_fp_width_mask(mbits);
  return ({63'd0, sign} << (ebits + mbits)) | (64'(biased) << mbits) | frac;
endfunction

// Exact sum of two nonzero terms m * 2^e with signs
function automatic void bv_fp_sum_terms(
    input logic sign_x, input int exp_x, input bv_fp_wide_t mant_x, input logic sign_y,
    input int exp_y, input bv_fp_wide_t mant_y, output logic sign_z, output int exp_z,
    output bv_fp_wide_t mant_z);
  /*verilator no_inline_task*/
  logic sign_t;
  int exp_t;
  bv_fp_wide_t mant_t;
  int exp_0;
  int norm;

  // Normalize both to bit 127
  norm   = 127 - bv_fp_msb(mant_x);
  mant_x = mant_x << norm;
  exp_x  = exp_x - norm;
  norm   = 127 - bv_fp_msb(mant_y);
  mant_y = mant_y << norm;
  exp_y  = exp_y - norm;

  if (exp_y > exp_x) begin
    sign_t = sign_x;
    exp_t  = exp_x;
    mant_t = mant_x;
    sign_x = sign_y;
    exp_x  = exp_y;
    mant_x = mant_y;
    sign_y = sign_t;
    exp_y  = exp_t;
    mant_y = mant_t;
  end

  // A term wholly below the larger term's LSB only decides the direction
  // of rounding. We replace it by one bit of its sign five places below
  // that LSB, which keeps every rounding and flag decision the same.
  if (exp_y + 127 < exp_x - 4) begin
    mant_y = bv_fp_wide_t'(1);
    exp_y  = exp_x - 5;
  end

  exp_0  = (exp_x < exp_y) ? exp_x : exp_y;
  mant_x = mant_x << (exp_x - exp_0);
  mant_y = mant_y << (exp_y - exp_0);
  exp_z  = exp_0;
  if (sign_x == sign_y) begin
    sign_z = sign_x;
    mant_z = mant_x + mant_y;
  end else if (mant_x >= mant_y) begin
    sign_z = sign_x;
    mant_z = mant_x - mant_y;
  end else begin
    sign_z = sign_y;
    mant_z = mant_y - mant_x;
  end
endfunction

// Shared add and fused multiply-add
function automatic logic [63:0] bv_fp_fma_core(
    input logic [1:0] fmt, input logic has_product, input logic [63:0] a, input logic [63:0] b,
    input logic [63:0] c, input logic [2:0] rm, output logic [4:0] flags);
  /*verilator no_inline_task*/
  int ebits;
  int mbits;
  logic sa, sb, sc, sp;
  int ea, eb, ec, ep;
  logic [63:0] ma, mb, mc;
  logic za, zb, zc, zp;
  logic ia, ib, ic, ip;
  logic na, nb, nc;
  logic qa, qb, qc;
  logic inf_zero;
  logic sz;
  int ez;
  bv_fp_wide_t mp;
  bv_fp_wide_t mz;
  logic [63:0] mask;

  ebits = bv_fp_ebits(fmt);
  mbits = bv_fp_mbits(fmt);
  mask  = bv_fp_width_mask(ebits + mbits + 1);
  flags = '0;
  bv_fp_unpack(ebits, mbits, a, sa, ea, ma, za, ia, na, qa);
  bv_fp_unpack(ebits, mbits, b, sb, eb, mb, zb, ib, nb, qb);
  bv_fp_unpack(ebits, mbits, c, sc, ec, mc, zc, ic, nc, qc);

  // Product term, or a alone for add
  if (has_product) begin
    sp = sa ^ sb;
    ep = ea + eb;
    mp = bv_fp_wide_t'(ma) * bv_fp_wide_t'(mb);
    zp = za || zb;
    ip = ia || ib;
    inf_zero = (ia && zb) || (za && ib);
  end else begin
    sp = sa;
    ep = ea;
    mp = bv_fp_wide_t'(ma);
    zp = za;
    ip = ia;
    inf_zero = 1'b0;
    nb = 1'b0;
    qb = 1'b0;
  end

  // Invalid and special operands
  flags[BV_FLAG_NV] = qa || qb || qc || inf_zero;
  if (na || nb || nc || inf_zero) return bv_fp_canonical_nan(fmt);
  if (ip && ic && (sp != sc)) begin
    flags[BV_FLAG_NV] = 1'b1;
    return bv_fp_canonical_nan(fmt);
  end
  if (ip) return bv_fp_pack_inf(ebits, mbits, sp);
  if (ic) return bv_fp_pack_inf(ebits, mbits, sc);

  // Zero terms
  if (zp && zc) begin
    sz = (rm == BV_RM_RDN) ? (sp || sc) : (sp && sc);
    return {63'd0, sz} << (ebits + mbits);
  end
  if (zp) return c & mask;
  if (zc) return bv_fp_round_pack(ebits, mbits, sp, ep, mp, rm, 1'b0, flags);

  bv_fp_sum_terms(sp, ep, mp, sc, ec, bv_fp_wide_t'(mc), sz, ez, mz);
  if (mz == '0) return {63'd0, rm == BV_RM_RDN} << (ebits + mbits);
  return bv_fp_round_pack(ebits, mbits, sz, ez, mz, rm, 1'b0, flags);
endfunction

function automatic logic [63:0] bv_fp_fma(input logic [1:0] fmt, input logic [63:0] a,
                                          input logic [63:0] b, input logic [63:0] c,
                                          input logic [2:0] rm, output logic [4:0] flags);
  return bv_fp_fma_core(fmt, 1'b1, a, b, c, rm, flags);
endfunction

function automatic logic [63:0] bv_fp_add(input logic [1:0] fmt, input logic [63:0] a,
                                          input logic [63:0] b, input logic [2:0] rm,
                                          output logic [4:0] flags);
  return bv_fp_fma_core(fmt, 1'b0, a, 64'd0, b, rm, flags);
endfunction

function automatic logic [63:0] bv_fp_sub(input logic [1:0] fmt, input logic [63:0] a,
                                          input logic [63:0] b, input logic [2:0] rm,
                                          output logic [4:0] flags);
  logic [63:0] neg_b;
  neg_b = b ^ (64'd1 << (bv_fp_ebits(fmt) + bv_fp_mbits(fmt)));
  return bv_fp_fma_core(fmt, 1'b0, a, 64'd0, neg_b, rm, flags);
endfunction

function automatic logic [63:0] bv_fp_mul(input logic [1:0] fmt, input logic [63:0] a,
                                          input logic [63:0] b, input logic [2:0] rm,
                                          output logic [4:0] flags);
  /*verilator no_inline_task*/
  int ebits;
  int mbits;
  logic sa, sb, sp;
  int ea, eb;
  logic [63:0] ma, mb;
  logic za, zb, ia, ib, na, nb, qa, qb;

  ebits = bv_fp_ebits(fmt);
  mbits = bv_fp_mbits(fmt);
  flags = '0;
  bv_fp_unpack(ebits, mbits, a, sa, ea, ma, za, ia, na, qa);
  bv_fp_unpack(ebits, mbits, b, sb, eb, mb, zb, ib, nb, qb);
  sp = sa ^ sb;

  flags[BV_FLAG_NV] = qa || qb || (ia && zb) || (za && ib);
  if (na || nb || (ia && zb) || (za && ib)) return bv_fp_canonical_nan(fmt);
  if (ia || ib) return bv_fp_pack_inf(ebits, mbits, sp);
  if (za || zb) return {63'd0, sp} << (ebits + mbits);
  return bv_fp_round_pack(
      ebits, mbits, sp, ea + eb, bv_fp_wide_t'(ma) * bv_fp_wide_t'(mb), rm, 1'b0, flags
  );
endfunction

function automatic logic [63:0] bv_fp_div(input logic [1:0] fmt, input logic [63:0] a,
                                          input logic [63:0] b, input logic [2:0] rm,
                                          output logic [4:0] flags);
  /*verilator no_inline_task*/
  int ebits;
  int mbits;
  logic sa, sb, sq;
  int ea, eb;
  logic [63:0] ma, mb;
  logic za, zb, ia, ib, na, nb, qa, qb;
  bv_fp_wide_t numer;
  bv_fp_wide_t quot;
  bv_fp_wide_t remainder;

  ebits = bv_fp_ebits(fmt);
  mbits = bv_fp_mbits(fmt);
  flags = '0;
  bv_fp_unpack(ebits, mbits, a, sa, ea, ma, za, ia, na, qa);
  bv_fp_unpack(ebits, mbits, b, sb, eb, mb, zb, ib, nb, qb);
  sq = sa ^ sb;

  flags[BV_FLAG_NV] = qa || qb || (ia && ib) || (za && zb);
  if (na || nb || (ia && ib) || (za && zb)) return bv_fp_canonical_nan(fmt);
  if (ia) return bv_fp_pack_inf(ebits, mbits, sq);
  if (ib || za) return {63'd0, sq} << (ebits + mbits);
  if (zb) begin
    flags[BV_FLAG_DZ] = 1'b1;
    return bv_fp_pack_inf(ebits, mbits, sq);
  end

  // Quotient with at least 70 bits and a sticky LSB
  numer = bv_fp_wide_t'(ma) << 128;
  quot = numer / bv_fp_wide_t'(mb);
  remainder = numer % bv_fp_wide_t'(mb);
  quot = (quot << 1) | bv_fp_wide_t'(remainder != '0);
  return bv_fp_round_pack(ebits, mbits, sq, ea - eb - 129, quot, rm, 1'b0, flags);
endfunction

function automatic bv_fp_wide_t bv_fp_isqrt(input bv_fp_wide_t value, output logic exact);
  /*verilator no_inline_task*/
  bv_fp_wide_t root;
  bv_fp_wide_t rest;
  bv_fp_wide_t trial;
  bv_fp_wide_t bit_pos;

  root = '0;
  rest = value;
  bit_pos = bv_fp_wide_t'(1) << (BV_FP_WIDTH - 2);
  while (bit_pos > value) bit_pos = bit_pos >> 2;
  while (bit_pos != '0) begin
    trial = root + bit_pos;
    if (rest >= trial) begin
      rest = rest - trial;
      root = (root >> 1) + bit_pos;
    end else begin
      root = root >> 1;
    end
    bit_pos = bit_pos >> 2;
  end
  exact = (rest == '0);
  return root;
endfunction

function automatic logic [63:0] bv_fp_sqrt(input logic [1:0] fmt, input logic [63:0] a,
                                           input logic [2:0] rm, output logic [4:0] flags);
  /*verilator no_inline_task*/
  int ebits;
  int mbits;
  logic sa;
  int ea;
  logic [63:0] ma;
  logic za, ia, na, qa;
  bv_fp_wide_t radicand;
  bv_fp_wide_t root;
  logic exact;

  ebits = bv_fp_ebits(fmt);
  mbits = bv_fp_mbits(fmt);
  flags = '0;
  bv_fp_unpack(ebits, mbits, a, sa, ea, ma, za, ia, na, qa);

  flags[BV_FLAG_NV] = qa || (sa && !za && !na);
  if (na || (sa && !za)) return bv_fp_canonical_nan(fmt);
  if (za || ia) return a & bv_fp_width_mask(ebits + mbits + 1);

  // Even exponent, then 64 more root bits and a sticky LSB
  radicand = bv_fp_wide_t'(ma);
  if (ea % 2 != 0) begin
    radicand = radicand << 1;
    ea = ea - 1;
  end
  radicand = radicand << 128;
  root = bv_fp_isqrt(radicand, exact);
  root = (root << 1) | bv_fp_wide_t'(!exact);
  return bv_fp_round_pack(ebits, mbits, 1'b0, (ea - 128) / 2 - 1, root, rm, 1'b0, flags);
endfunction

// NaN boxing
function automatic logic [63:0] bv_fp_nanbox_unbox(input logic [1:0] fmt, input logic [63:0] v);
  case (fmt)
    BV_FMT_H: return (v[63:16] == '1) ? {48'd0, v[15:0]} : bv_fp_canonical_nan(fmt);
    BV_FMT_S: return (v[63:32] == '1) ? {32'd0, v[31:0]} : bv_fp_canonical_nan(fmt);
    default:  return v;
  endcase
endfunction

function automatic logic [63:0] bv_fp_nanbox(input logic [1:0] fmt, input logic [63:0] v);
  case (fmt)
    BV_FMT_H: return {48'hffff_ffff_ffff, v[15:0]};
    BV_FMT_S: return {32'hffff_ffff, v[31:0]};
    default:  return v;
  endcase
endfunction

function automatic logic bv_fp_is_nan(input logic [1:0] fmt, input logic [63:0] a);
  /*verilator no_inline_task*/
  int mbits;
  int ebits;
  mbits = bv_fp_mbits(fmt);
  ebits = bv_fp_ebits(fmt);
  return ((a >> mbits) & bv_fp_width_mask(
      ebits
  )) == bv_fp_width_mask(
      ebits
  ) && (a & bv_fp_width_mask(
      mbits
  )) != 0;
endfunction

function automatic logic bv_fp_is_snan(input logic [1:0] fmt, input logic [63:0] a);
  return bv_fp_is_nan(fmt, a) && !a[bv_fp_mbits(fmt)-1];
endfunction

// Sign injection
function automatic logic [63:0] bv_fp_sgnj_any(input logic [1:0] fmt, input logic [63:0] a,
                                               input logic [63:0] b, input logic [1:0] kind);
  /*verilator no_inline_task*/
  int   sign_pos;
  logic sign;
  sign_pos = bv_fp_ebits(fmt) + bv_fp_mbits(fmt);
  case (kind)
    2'd0:    sign = b[sign_pos];
    2'd1:    sign = !b[sign_pos];
    default: sign = a[sign_pos] ^ b[sign_pos];
  endcase
  return (a & bv_fp_width_mask(sign_pos)) | ({63'd0, sign} << sign_pos);
endfunction

function automatic logic [63:0] bv_fp_sgnj(input logic [1:0] fmt, input logic [63:0] a,
                                           input logic [63:0] b);
  return bv_fp_sgnj_any(fmt, a, b, 2'd0);
endfunction

function automatic logic [63:0] bv_fp_sgnjn(input logic [1:0] fmt, input logic [63:0] a,
                                            input logic [63:0] b);
  return bv_fp_sgnj_any(fmt, a, b, 2'd1);
endfunction

function automatic logic [63:0] bv_fp_sgnjx(input logic [1:0] fmt, input logic [63:0] a,
                                            input logic [63:0] b);
  return bv_fp_sgnj_any(fmt, a, b, 2'd2);
endfunction

// Classify
function automatic logic [9:0] bv_fp_class(input logic [1:0] fmt, input logic [63:0] a);
  /*verilator no_inline_task*/
  int ebits;
  int mbits;
  logic sign, zero, infinite, nan, snan;
  int exp;
  logic [63:0] mant;
  logic [9:0] cls;

  ebits = bv_fp_ebits(fmt);
  mbits = bv_fp_mbits(fmt);
  bv_fp_unpack(ebits, mbits, a, sign, exp, mant, zero, infinite, nan, snan);
  cls = '0;
  if (nan) cls[snan?8 : 9] = 1'b1;
  else if (infinite) cls[sign?0 : 7] = 1'b1;
  else if (zero) cls[sign?3 : 4] = 1'b1;
  else if (!mant[mbits]) cls[sign?2 : 5] = 1'b1;
  else cls[sign?1 : 6] = 1'b1;
  return cls;
endfunction

// Ordering of non-NaN values. Returns -1, 0 or 1. With zero_signed the
// value -0 orders below +0 as min and max require.
function automatic int bv_fp_order(input logic [1:0] fmt, input logic [63:0] a,
                                   input logic [63:0] b, input logic zero_signed);
  /*verilator no_inline_task*/
  int sign_pos;
  logic [63:0] mag_a;
  logic [63:0] mag_b;
  logic sa, sb;

  sign_pos = bv_fp_ebits(fmt) + bv_fp_mbits(fmt);
  mag_a = a & bv_fp_width_mask(sign_pos);
  mag_b = b & bv_fp_width_mask(sign_pos);
  sa = a[sign_pos];
  sb = b[sign_pos];
  if (!zero_signed && mag_a == 0 && mag_b == 0) return 0;
  if (sa != sb) return sa ? -1 : 1;
  if (mag_a == mag_b) return 0;
  if (sa) return (mag_a > mag_b) ? -1 : 1;
  return (mag_a < mag_b) ? -1 : 1;
endfunction

function automatic logic [63:0] bv_fp_minmax(input logic [1:0] fmt, input logic [63:0] a,
                                             input logic [63:0] b, input logic is_max,
                                             output logic [4:0] flags);
  /*verilator no_inline_task*/
  logic [63:0] mask;
  logic na, nb;

  mask = bv_fp_width_mask(bv_fp_ebits(fmt) + bv_fp_mbits(fmt) + 1);
  a = a & mask;
  b = b & mask;
  flags = '0;
  flags[BV_FLAG_NV] = bv_fp_is_snan(fmt, a) || bv_fp_is_snan(fmt, b);
  na = bv_fp_is_nan(fmt, a);
  nb = bv_fp_is_nan(fmt, b);
  if (na && nb) return bv_fp_canonical_nan(fmt);
  if (na) return b;
  if (nb) return a;
  if (is_max) return (bv_fp_order(fmt, a, b, 1'b1) >= 0) ? a : b;
  return (bv_fp_order(fmt, a, b, 1'b1) <= 0) ? a : b;
endfunction

function automatic logic [63:0] bv_fp_min(input logic [1:0] fmt, input logic [63:0] a,
                                          input logic [63:0] b, output logic [4:0] flags);
  return bv_fp_minmax(fmt, a, b, 1'b0, flags);
endfunction

function automatic logic [63:0] bv_fp_max(input logic [1:0] fmt, input logic [63:0] a,
                                          input logic [63:0] b, output logic [4:0] flags);
  return bv_fp_minmax(fmt, a, b, 1'b1, flags);
endfunction

// Compares
function automatic logic bv_fp_eq(input logic [1:0] fmt, input logic [63:0] a, input logic [63:0] b,
                                  output logic [4:0] flags);
  flags = '0;
  flags[BV_FLAG_NV] = bv_fp_is_snan(fmt, a) || bv_fp_is_snan(fmt, b);
  if (bv_fp_is_nan(fmt, a) || bv_fp_is_nan(fmt, b)) return 1'b0;
  return bv_fp_order(fmt, a, b, 1'b0) == 0;
endfunction

function automatic logic bv_fp_lt(input logic [1:0] fmt, input logic [63:0] a, input logic [63:0] b,
                                  output logic [4:0] flags);
  /*verilator no_inline_task*/
  flags = '0;
  if (bv_fp_is_nan(fmt, a) || bv_fp_is_nan(fmt, b)) begin
    flags[BV_FLAG_NV] = 1'b1;
    return 1'b0;
  end
  return bv_fp_order(fmt, a, b, 1'b0) < 0;
endfunction

function automatic logic bv_fp_le(input logic [1:0] fmt, input logic [63:0] a, input logic [63:0] b,
                                  output logic [4:0] flags);
  /*verilator no_inline_task*/
  flags = '0;
  if (bv_fp_is_nan(fmt, a) || bv_fp_is_nan(fmt, b)) begin
    flags[BV_FLAG_NV] = 1'b1;
    return 1'b0;
  end
  return bv_fp_order(fmt, a, b, 1'b0) <= 0;
endfunction

// Float to float
function automatic logic [63:0] bv_fp_cvt_f_f(input logic [1:0] src_fmt, input logic [1:0] dst_fmt,
                                              input logic [63:0] a, input logic [2:0] rm,
                                              output logic [4:0] flags);
  /*verilator no_inline_task*/
  int ebits;
  int mbits;
  logic sign, zero, infinite, nan, snan;
  int exp;
  logic [63:0] mant;

  ebits = bv_fp_ebits(dst_fmt);
  mbits = bv_fp_mbits(dst_fmt);
  flags = '0;
  bv_fp_unpack(bv_fp_ebits(src_fmt), bv_fp_mbits(src_fmt), a, sign, exp, mant, zero, infinite, nan,
               snan);
  flags[BV_FLAG_NV] = snan;
  if (nan) return bv_fp_canonical_nan(dst_fmt);
  if (infinite) return bv_fp_pack_inf(ebits, mbits, sign);
  if (zero) return {63'd0, sign} << (ebits + mbits);
  return bv_fp_round_pack(ebits, mbits, sign, exp, bv_fp_wide_t'(mant), rm, 1'b0, flags);
endfunction

function automatic logic [63:0] bv_fp_cvt_f_f_rod(input logic [1:0] src_fmt,
                                                  input logic [1:0] dst_fmt, input logic [63:0] a,
                                                  output logic [4:0] flags);
  return bv_fp_cvt_f_f(src_fmt, dst_fmt, a, BV_RM_ROD, flags);
endfunction

// Float to integer with saturation
function automatic logic [63:0] bv_fp_cvt_x_f(input logic [1:0] fmt, input logic [1:0] iw,
                                              input logic sgn, input logic [63:0] a,
                                              input logic [2:0] rm, output logic [4:0] flags);
  /*verilator no_inline_task*/
  int width;
  logic sign, zero, infinite, nan, snan;
  int exp;
  logic [63:0] mant;
  bv_fp_wide_t magnitude;
  bv_fp_wide_t limit;
  logic inexact;
  logic [63:0] int_max;
  logic [63:0] int_min;
  logic [63:0] result;

  width   = 8 << iw;
  flags   = '0;
  int_max = sgn ? bv_fp_width_mask(width - 1) : bv_fp_width_mask(width);
  int_min = sgn ? ~bv_fp_width_mask(width - 1) : 64'd0;
  bv_fp_unpack(bv_fp_ebits(fmt), bv_fp_mbits(fmt), a, sign, exp, mant, zero, infinite, nan, snan);

  // Round to an integer magnitude
  inexact   = 1'b0;
  magnitude = '0;
  if (nan || infinite || zero) begin
    magnitude = '0;
  end else if (exp >= 0) begin
    magnitude = (bv_fp_msb(bv_fp_wide_t'(mant)) + exp > 80) ? {BV_FP_WIDTH{1'b1}} :
        bv_fp_wide_t'(mant) << exp;
  end else begin
    bv_fp_round_bits(bv_fp_wide_t'(mant), -exp, rm, sign, magnitude, inexact);
  end

  // Range check
  if (!sign) limit = bv_fp_wide_t'(int_max);
  else if (sgn) limit = bv_fp_wide_t'(1) << (width - 1);
  else limit = '0;
  if (nan || (infinite && !sign)) begin
    flags[BV_FLAG_NV] = 1'b1;
    result = int_max;
  end else if (infinite || magnitude > limit) begin
    flags[BV_FLAG_NV] = 1'b1;
    result = sign ? int_min : int_max;
  end else begin
    flags[BV_FLAG_NX] = inexact;
    result = sign ? -magnitude[63:0] : magnitude[63:0];
  end

  // Sign-extend from the integer width
  if (width < 64)
    result = result[width-1] ? (result | ~bv_fp_width_mask(
        width
    )) : (result & bv_fp_width_mask(
        width
    ));
  return result;
endfunction

// Integer to float
function automatic logic [63:0] bv_fp_cvt_f_x(input logic [1:0] fmt, input logic [1:0] iw,
                                              input logic sgn, input logic [63:0] a,
                                              input logic [2:0] rm, output logic [4:0] flags);
  /*verilator no_inline_task*/
  int width;
  logic [63:0] value;
  logic [63:0] magnitude;
  logic sign;

  width = 8 << iw;
  flags = '0;
  value = a & bv_fp_width_mask(width);
  sign = sgn && value[width-1];
  magnitude = sign ? (-value) & bv_fp_width_mask(width) : value;
  if (magnitude == 0) return 64'd0;
  return bv_fp_round_pack(
      bv_fp_ebits(fmt), bv_fp_mbits(fmt), sign, 0, bv_fp_wide_t'(magnitude), rm, 1'b0, flags
  );
endfunction

// vfdot4 and vftrv4 arithmetic
//
// Each nonzero product is formed exactly from the normalized significands
// and left-justified to 48 bits (P). An FP32 product fills P, an FP16 product
// is shifted left 26 and a BF16 product 32, so P[47] always has weight
// 2^(ea+eb+1), with ea and eb the exponents of the normalized operands (a
// subnormal operand is normalized first). The anchor A is the largest ea+eb
// over the nonzero products. A product with ea+eb = A-d is placed as
// {P, 48'b0} >> d in a 96-bit window, so window bit 95 has weight 2^(A+1) and
// bit 0 has weight 2^(A-94). The bits shifted out below bit 0 are ORed into a
// sticky bit appended below bit 0. The four 97-bit terms are added or
// subtracted by product sign into an exact sum Z whose bit 0 has weight
// 2^(A-95), and Z is rounded once to FP32, always to nearest even.
//
// A zero Z gives +0. Products that are all zero give a zero that is negative
// only when all four are negative zeros. NX is raised when the rounding of Z
// is inexact or any sticky bit is set, and UF when NX is raised and the
// rounded result is tiny. A zero Z never raises UF.
function automatic logic [31:0] bv_fp_dot4_fp32(input logic [1:0] src_fmt, input logic [127:0] a,
                                                input logic [127:0] b, output logic [4:0] flags);
  /*verilator no_inline_task*/
  int ebits;
  int mbits;
  logic [63:0] xa, xb;
  logic sa, sb;
  int ea, eb;
  logic [63:0] ma, mb;
  logic za, zb, ia, ib, na, nb, qa, qb;
  logic [3:0] prod_sign;
  logic [3:0] prod_live;
  logic any_nan;
  logic any_invalid;
  logic pos_inf;
  logic neg_inf;
  int anchor[4];
  bv_fp_wide_t prod[4];
  int top;
  int distance;
  bv_fp_wide_t window;
  bv_fp_wide_t term;
  bv_fp_wide_t pos_sum;
  bv_fp_wide_t neg_sum;
  logic sticky_any;
  logic [4:0] round_flags;
  logic [63:0] result;

  case (src_fmt)
    BV_DOT_FP16: begin
      ebits = 5;
      mbits = 10;
    end
    BV_DOT_BF16: begin
      ebits = 8;
      mbits = 7;
    end
    default: begin
      ebits = 8;
      mbits = 23;
    end
  endcase
  flags = '0;
  any_nan = 1'b0;
  any_invalid = 1'b0;
  pos_inf = 1'b0;
  neg_inf = 1'b0;
  prod_live = '0;

  // Exact products
  for (int k = 0; k < 4; k++) begin
    xa = (src_fmt == BV_DOT_FP32) ? {32'd0, a[32*k+:32]} : {48'd0, a[16*k+:16]};
    xb = (src_fmt == BV_DOT_FP32) ? {32'd0, b[32*k+:32]} : {48'd0, b[16*k+:16]};
    bv_fp_unpack(ebits, mbits, xa, sa, ea, ma, za, ia, na, qa);
    bv_fp_unpack(ebits, mbits, xb, sb, eb, mb, zb, ib, nb, qb);
    prod_sign[k] = sa ^ sb;
    anchor[k] = 0;
    prod[k] = '0;
    if (qa || qb) flags[BV_FLAG_NV] = 1'b1;
    if (na || nb) begin
      any_nan = 1'b1;
    end else if ((ia && zb) || (za && ib)) begin
      any_invalid = 1'b1;
    end else if (ia || ib) begin
      if (prod_sign[k]) neg_inf = 1'b1;
      else pos_inf = 1'b1;
    end else if (!za && !zb) begin
      prod_live[k] = 1'b1;
      anchor[k] = ea + bv_fp_msb(bv_fp_wide_t'(ma)) + eb + bv_fp_msb(bv_fp_wide_t'(mb));
      ma = ma << (mbits - bv_fp_msb(bv_fp_wide_t'(ma)));
      mb = mb << (mbits - bv_fp_msb(bv_fp_wide_t'(mb)));
      prod[k] = (bv_fp_wide_t'(ma) * bv_fp_wide_t'(mb)) << (46 - 2 * mbits);
    end
  end

  // Special results
  if (any_invalid || (pos_inf && neg_inf)) flags[BV_FLAG_NV] = 1'b1;
  if (any_nan || any_invalid || (pos_inf && neg_inf)) return 32'h7fc0_0000;
  if (pos_inf) return 32'h7f80_0000;
  if (neg_inf) return 32'hff80_0000;
  if (prod_live == '0) return {&prod_sign, 31'd0};

  // Align to the anchor and sum
  top = -100000;
  for (int k = 0; k < 4; k++) begin
    if (prod_live[k] && anchor[k] > top) top = anchor[k];
  end
  pos_sum = '0;
  neg_sum = '0;
  sticky_any = 1'b0;
  for (int k = 0; k < 4; k++) begin
    if (prod_live[k]) begin
      distance = top - anchor[k];
      window   = prod[k] << 48;
      if (distance >= 96) begin
        term = bv_fp_wide_t'(1);
      end else begin
        term = ((window >> distance) << 1)
            | bv_fp_wide_t'((window & ~({BV_FP_WIDTH{1'b1}} << distance)) != '0);
      end
      sticky_any = sticky_any || term[0];
      if (prod_sign[k]) neg_sum = neg_sum + term;
      else pos_sum = pos_sum + term;
    end
  end

  // Round once
  if (pos_sum == neg_sum) begin
    flags[BV_FLAG_NX] = sticky_any;
    return 32'd0;
  end
  if (pos_sum > neg_sum) begin
    result = bv_fp_round_pack(8, 23, 1'b0, top - 95, pos_sum - neg_sum, BV_RM_RNE, sticky_any,
                              round_flags);
  end else begin
    result = bv_fp_round_pack(8, 23, 1'b1, top - 95, neg_sum - pos_sum, BV_RM_RNE, sticky_any,
                              round_flags);
  end
  flags = flags | round_flags;
  return result[31:0];
endfunction

// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL

`endif
