// Element-level model of the multiply and divide instructions, and the micro-op
// generator that drives it

typedef logic signed [129:0] wide_t;

logic [7:0] arch[32*64];
int cov_div_zero = 0;
int cov_div_overflow = 0;
int cov_sat = 0;

function automatic logic [63:0] get_el(int r, int ew, int i);
  logic [63:0] v;
  v = '0;
  for (int b = 0; b < (1 << ew); b++) v[8*b+:8] = arch[r*64+(i<<ew)+b];
  return v;
endfunction

function automatic void put_el(int r, int ew, int i, logic [63:0] v);
  for (int b = 0; b < (1 << ew); b++) arch[r*64+(i<<ew)+b] = v[8*b+:8];
endfunction

function automatic wide_t sval(logic [63:0] v, int bits);
  /*verilator no_inline_task*/
  wide_t x;
  x = wide_t'(v & ((bits == 64) ? '1 : ((64'd1 << bits) - 1)));
  if (v[bits-1]) x = x - (wide_t'(1) <<< bits);
  return x;
endfunction

function automatic wide_t uval(logic [63:0] v, int bits);
  /*verilator no_inline_task*/
  return wide_t'(v & ((bits == 64) ? '1 : ((64'd1 << bits) - 1)));
endfunction

function automatic logic [63:0] low_bits(wide_t v, int bits);
  /*verilator no_inline_task*/
  logic [63:0] t;
  t = v[63:0];
  if (bits < 64) t = t & ((64'd1 << bits) - 1);
  return t;
endfunction

function automatic bit is_wide(int op);
  /*verilator no_inline_task*/
  return op >= BV_IMUL_WMULU && op <= BV_IMUL_WMACCUS;
endfunction

function automatic bit reads_vd(int op);
  /*verilator no_inline_task*/
  return (op >= BV_IMUL_MACC && op <= BV_IMUL_NMSUB) ||
      (op >= BV_IMUL_WMACCU && op <= BV_IMUL_WMACCUS);
endfunction

function automatic string op_name(int op);
  /*verilator no_inline_task*/
  case (op)
    BV_IMUL_MUL: return "vmul";
    BV_IMUL_MULH: return "vmulh";
    BV_IMUL_MULHU: return "vmulhu";
    BV_IMUL_MULHSU: return "vmulhsu";
    BV_IMUL_MACC: return "vmacc";
    BV_IMUL_NMSAC: return "vnmsac";
    BV_IMUL_MADD: return "vmadd";
    BV_IMUL_NMSUB: return "vnmsub";
    BV_IMUL_WMULU: return "vwmulu";
    BV_IMUL_WMUL: return "vwmul";
    BV_IMUL_WMULSU: return "vwmulsu";
    BV_IMUL_WMACCU: return "vwmaccu";
    BV_IMUL_WMACC: return "vwmacc";
    BV_IMUL_WMACCSU: return "vwmaccsu";
    BV_IMUL_WMACCUS: return "vwmaccus";
    BV_IMUL_SMUL: return "vsmul";
    BV_IMUL_DIVU: return "vdivu";
    BV_IMUL_DIV: return "vdiv";
    BV_IMUL_REMU: return "vremu";
    default: return "vrem";
  endcase
endfunction

// One element: a = vs2, b = vs1 or rs1, d = old vd, all as read at their widths
function automatic logic [63:0] elem_result(int op, int sew, logic [63:0] a, logic [63:0] b,
                                            logic [63:0] d, int rm, output logic sat);
  /*verilator no_inline_task*/
  int w;
  wide_t r;
  wide_t p;
  wide_t lo;
  wide_t hi;
  logic g;
  logic s;
  logic l;
  w   = 8 << sew;
  sat = 1'b0;
  case (op)
    BV_IMUL_MUL: r = uval(a, w) * uval(b, w);
    BV_IMUL_MULH: r = (sval(a, w) * sval(b, w)) >>> w;
    BV_IMUL_MULHU: r = (uval(a, w) * uval(b, w)) >>> w;
    BV_IMUL_MULHSU: r = (sval(a, w) * uval(b, w)) >>> w;
    BV_IMUL_MACC: r = uval(b, w) * uval(a, w) + uval(d, w);
    BV_IMUL_NMSAC: r = -(uval(b, w) * uval(a, w)) + uval(d, w);
    BV_IMUL_MADD: r = uval(b, w) * uval(d, w) + uval(a, w);
    BV_IMUL_NMSUB: r = -(uval(b, w) * uval(d, w)) + uval(a, w);
    BV_IMUL_WMULU: r = uval(a, w) * uval(b, w);
    BV_IMUL_WMUL: r = sval(a, w) * sval(b, w);
    BV_IMUL_WMULSU: r = sval(a, w) * uval(b, w);
    BV_IMUL_WMACCU: r = uval(b, w) * uval(a, w) + uval(d, 2 * w);
    BV_IMUL_WMACC: r = sval(b, w) * sval(a, w) + uval(d, 2 * w);
    BV_IMUL_WMACCSU: r = sval(b, w) * uval(a, w) + uval(d, 2 * w);
    BV_IMUL_WMACCUS: r = uval(b, w) * sval(a, w) + uval(d, 2 * w);
    BV_IMUL_SMUL: begin
      // roundoff_signed(a*b, SEW-1), then clip to SEW bits
      p = sval(a, w) * sval(b, w);
      g = p[w-2];
      s = (p & ((wide_t'(1) <<< (w - 2)) - 1)) != 0;
      l = p[w-1];
      r = p >>> (w - 1);
      case (rm)
        0: r = r + wide_t'(g);
        1: r = r + wide_t'(g & (s | l));
        2: ;
        default: r = r + wide_t'(!l & (g | s));
      endcase
      hi = (wide_t'(1) <<< (w - 1)) - 1;
      lo = -(wide_t'(1) <<< (w - 1));
      if (r > hi) begin
        r   = hi;
        sat = 1'b1;
      end
      if (r < lo) begin
        r   = lo;
        sat = 1'b1;
      end
    end
    BV_IMUL_DIVU: r = (uval(b, w) == 0) ? -1 : uval(a, w) / uval(b, w);
    BV_IMUL_REMU: r = (uval(b, w) == 0) ? uval(a, w) : uval(a, w) % uval(b, w);
    BV_IMUL_DIV: begin
      if (uval(b, w) == 0) r = -1;
      else if (sval(a, w) == -(wide_t'(1) <<< (w - 1)) && sval(b, w) == -1) r = sval(a, w);
      else r = sval(a, w) / sval(b, w);
    end
    default: begin
      if (uval(b, w) == 0) r = sval(a, w);
      else if (sval(a, w) == -(wide_t'(1) <<< (w - 1)) && sval(b, w) == -1) r = 0;
      else r = sval(a, w) % sval(b, w);
    end
  endcase
  return low_bits(r, is_wide(op) ? 2 * w : w);
endfunction

// Micro-op fields as the generator chose them
typedef struct {
  int op;
  int sew;
  int lmul;
  int vd;
  int vs1;
  int vs2;
  bit vm;
  bit scalar_en;
  logic [63:0] scalar;
  int vl;
  int vstart;
  int vxrm;
} mop_t;

function automatic logic [63:0] slices_of(int r, int ew, int vstart, int vl);
  logic [63:0] s;
  s = '0;
  for (int i = vstart; i < vl; i++) s[2*r+((i<<ew)/32)] = 1'b1;
  return s;
endfunction

// Apply one micro-op to the model, and form its micro-op word and slice sets
function automatic void apply(int u, mop_t m);
  logic [BV_UOP_W-1:0] w;
  logic [63:0] rd;
  logic [63:0] wr;
  logic sat_any;
  logic [7:0] old_arch[32*64];
  int dew;
  dew = m.sew + (is_wide(m.op) ? 1 : 0);
  old_arch = arch;
  sat_any = 1'b0;
  for (int i = m.vstart; i < m.vl; i++) begin
    logic sat;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] d;
    logic [63:0] res;
    if (!m.vm && !old_arch[i/8][i%8]) continue;
    a = '0;
    b = '0;
    d = '0;
    for (int k = 0; k < (1 << m.sew); k++) begin
      a[8*k+:8] = old_arch[m.vs2*64+(i<<m.sew)+k];
      b[8*k+:8] = m.scalar_en ? m.scalar[8*k+:8] : old_arch[m.vs1*64+(i<<m.sew)+k];
    end
    for (int k = 0; k < (1 << dew); k++) d[8*k+:8] = old_arch[m.vd*64+(i<<dew)+k];
    res = elem_result(m.op, m.sew, a, b, d, m.vxrm, sat);
    if (m.op >= BV_IMUL_DIVU && uval(b, 8 << m.sew) == 0) cov_div_zero++;
    if ((m.op == BV_IMUL_DIV || m.op == BV_IMUL_REM) && sval(
            b, 8 << m.sew
        ) == -1 && sval(
            a, 8 << m.sew
        ) == -(wide_t'(1) <<< ((8 << m.sew) - 1)))
      cov_div_overflow++;
    if (sat) cov_sat++;
    sat_any |= sat;
    put_el(m.vd, dew, i, res);
  end

  rd = slices_of(m.vs2, m.sew, m.vstart, m.vl);
  if (!m.scalar_en) rd |= slices_of(m.vs1, m.sew, m.vstart, m.vl);
  if (reads_vd(m.op)) rd |= slices_of(m.vd, dew, m.vstart, m.vl);
  if (!m.vm) begin
    if (m.vstart < 256) rd[0] = 1'b1;
    if (m.vl > 256) rd[1] = 1'b1;
  end
  wr = slices_of(m.vd, dew, m.vstart, m.vl);

  w = '0;
  w[BV_UOP_UNIT_LSB+:BV_UNIT_W] = BV_UNIT_IMUL;
  w[BV_UOP_OP_LSB+:BV_UOP_OP_W] = 6'(m.op);
  w[BV_UOP_SEW_LSB+:BV_SEW_W] = 2'(m.sew);
  w[BV_UOP_LMUL_LSB+:BV_LMUL_W] = 3'(m.lmul);
  w[BV_UOP_VD_LSB+:5] = 5'(m.vd);
  w[BV_UOP_VS1_LSB+:5] = 5'(m.vs1);
  w[BV_UOP_VS2_LSB+:5] = 5'(m.vs2);
  w[BV_UOP_VM_BIT] = m.vm;
  w[BV_UOP_VD_WIDE_BIT] = is_wide(m.op);
  w[BV_UOP_VS1_EN_BIT] = !m.scalar_en;
  w[BV_UOP_VS2_EN_BIT] = 1'b1;
  w[BV_UOP_VD_RD_BIT] = reads_vd(m.op);
  w[BV_UOP_VD_WR_BIT] = 1'b1;
  w[BV_UOP_SCALAR_EN_BIT] = m.scalar_en;
  w[BV_UOP_VL_LSB+:BV_VL_W] = 10'(m.vl);
  w[BV_UOP_VSTART_LSB+:BV_VSTART_W] = 9'(m.vstart);
  w[BV_UOP_VXRM_LSB+:BV_VXRM_W] = 2'(m.vxrm);
  w[BV_UOP_SCALAR_LSB+:64] = m.scalar;
  w[BV_UOP_RDSET_LSB+:64] = rd;
  w[BV_UOP_WRSET_LSB+:64] = wr;
  uops[u] = w;
  uop_rdset[u] = rd;
  uop_wrset[u] = wr;
  uop_vxsat[u] = sat_any;
  uop_text[u] = $sformatf(
      "%s%s e%0d m%0d vd %0d vs2 %0d %s%0d vm %0d vl %0d vstart %0d vxrm %0d",
      op_name(
          m.op
      ),
      m.scalar_en ? ".vx" : ".vv",
      8 << m.sew,
      1 << m.lmul,
      m.vd,
      m.vs2,
      m.scalar_en ? "rs1 " : "vs1 ",
      m.scalar_en ? 0 : m.vs1,
      m.vm,
      m.vl,
      m.vstart,
      m.vxrm
  );
endfunction

// Operand values biased toward the corners: zero, one, minus one, the extremes
function automatic logic [63:0] corner_value(int ew);
  logic [63:0] v;
  int w;
  w = 8 << ew;
  case ($urandom % 12)
    0: v = 0;
    1: v = 1;
    2: v = '1;
    3: v = 64'd1 << (w - 1);
    4: v = (64'd1 << (w - 1)) - 1;
    5: v = (64'd1 << (w - 1)) + 1;
    6: v = 64'($urandom % 16);
    7: v = 64'd1 << (w - 2);
    8: v = -(64'd1 << (w - 2));
    default: v = {$urandom, $urandom};
  endcase
  return v;
endfunction

function automatic void fill_registers();
  for (int r = 0; r < 32; r++) begin
    for (int b = 0; b < 64; b++) arch[r*64+b] = 8'($urandom);
    if ($urandom % 2 == 0) begin
      int ew;
      ew = $urandom % 4;
      for (int i = 0; i < (64 >> ew); i++) begin
        if ($urandom % 3 != 0) put_el(r, ew, i, corner_value(ew));
      end
    end
  end
  // Sparse, dense and random masks in v0
  case ($urandom % 4)
    0: for (int b = 0; b < 64; b++) arch[b] = 8'hff;
    1: for (int b = 0; b < 64; b++) arch[b] = 8'($urandom) & 8'($urandom);
    default: ;
  endcase
  load_vrf_from_arch();
endfunction

function automatic void load_vrf_from_arch();
  for (int s = 0; s < 64; s++) begin
    for (int b = 0; b < 32; b++) vrf[s][8*b+:8] = arch[(s/2)*64+(s%2)*32+b];
  end
endfunction

function automatic void expect_vrf_from_arch();
  for (int s = 0; s < 64; s++) begin
    for (int b = 0; b < 32; b++) expect_vrf[s][8*b+:8] = arch[(s/2)*64+(s%2)*32+b];
  end
endfunction

function automatic int pick_group(int size);
  return 8 + size * ($urandom % (24 / size));
endfunction

function automatic bit overlaps(int a, int na, int b, int nb);
  return (a < b + nb) && (b < a + na);
endfunction

// One random micro-op; lmul < 0 lets the generator choose
function automatic mop_t random_mop(int op, int sew, int lmul);
  mop_t m;
  int   vlmax;
  int   nsrc;
  int   ndst;
  m.op   = op;
  m.sew  = (sew >= 0) ? sew : ($urandom % (is_wide(op) ? 3 : 4));
  m.lmul = (lmul >= 0) ? lmul : ($urandom % (is_wide(op) ? 3 : 4));
  nsrc   = 1 << m.lmul;
  ndst   = is_wide(op) ? 2 * nsrc : nsrc;
  m.vd   = pick_group(ndst);
  m.vs1  = pick_group(nsrc);
  m.vs2  = pick_group(nsrc);
  if (is_wide(op)) begin
    while (overlaps(m.vd, ndst, m.vs1, nsrc)) m.vs1 = pick_group(nsrc);
    while (overlaps(m.vd, ndst, m.vs2, nsrc)) m.vs2 = pick_group(nsrc);
  end
  m.vm = ($urandom % 2) == 0;
  // v0 as a single-register operand, and as the destination of an unmasked op
  if (nsrc == 1 && !is_wide(op)) begin
    if ($urandom % 8 == 0) m.vs1 = 0;
    if ($urandom % 8 == 0) m.vs2 = 0;
    if (m.vm && $urandom % 6 == 0) m.vd = 0;
  end
  m.scalar_en = (op == BV_IMUL_WMACCUS) ? 1'b1 : (($urandom % 3) == 0);
  m.scalar = corner_value(m.sew);
  if ($urandom % 4 == 0) m.scalar = {$urandom, $urandom};
  vlmax = (64 >> m.sew) * nsrc;
  case ($urandom % 6)
    0: m.vl = vlmax;
    1: m.vl = 1;
    2: m.vl = (32 >> m.sew) * (1 + $urandom % (2 * nsrc));
    3: m.vl = (32 >> m.sew) * (1 + $urandom % (2 * nsrc)) + 1;
    default: m.vl = 1 + $urandom % vlmax;
  endcase
  if (m.vl > vlmax) m.vl = vlmax;
  m.vstart = ($urandom % 3 == 0) ? $urandom % m.vl : 0;
  m.vxrm   = $urandom % 4;
  return m;
endfunction

function automatic int directed_count();
  return 20 * 4 + 5 * 4;
endfunction

// Corner groups at one SEW: the four divide ops on min / -1 and on zero divisors,
// and vsmul on the most negative value squared
function automatic void build_corner(int op, int sew);
  int w;
  w = 8 << sew;
  fill_registers();
  for (int i = 0; i < (64 >> sew); i++) begin
    put_el(8, sew, i, (i % 3 == 0) ? 64'd1 << (w - 1) : corner_value(sew));
    case (i % 4)
      0: put_el(16, sew, i, '1);
      1: put_el(16, sew, i, 0);
      2: put_el(16, sew, i, 64'd1 << (w - 1));
      default: put_el(16, sew, i, corner_value(sew));
    endcase
  end
  load_vrf_from_arch();
  n_uops = 4;
  for (int u = 0; u < n_uops; u++) begin
    mop_t m;
    m = random_mop(op, sew, 0);
    m.vd = 24 + u;
    m.vs2 = 8;
    m.vs1 = 16;
    m.scalar_en = (u == 3);
    m.scalar = (op == BV_IMUL_SMUL) ? 64'd1 << (w - 1) : 0;
    m.vm = (u != 0);
    m.vl = (u == 1) ? (64 >> sew) : m.vl;
    m.vstart = (u == 2) ? (32 >> sew) - 1 : 0;
    if (m.vstart >= m.vl) m.vstart = 0;
    m.vxrm = u;
    apply(u, m);
  end
  expect_vrf_from_arch();
  group_name = $sformatf("corner_%s_e%0d", op_name(op), w);
endfunction

// Directed group d: one op at one SEW, four micro-ops over every vxrm
function automatic bit build_directed(int d);
  int op;
  int sew;
  if (d >= 80) begin
    op = (d - 80) / 4;
    build_corner((op == 0) ? BV_IMUL_SMUL : BV_IMUL_DIVU + op - 1, (d - 80) % 4);
    return 1;
  end
  op  = d / 4;
  sew = d % 4;
  if (is_wide(op) && sew == 3) return 0;
  fill_registers();
  n_uops = 4;
  for (int u = 0; u < n_uops; u++) begin
    mop_t m;
    m = random_mop(op, sew, -1);
    m.vxrm = u;
    apply(u, m);
  end
  expect_vrf_from_arch();
  group_name = $sformatf("%s_e%0d", op_name(op), 8 << sew);
  return 1;
endfunction

// Random group: mixed ops on a small register pool, so micro-ops depend on each other
function automatic void build_random(int g);
  fill_registers();
  n_uops = 4 + $urandom % (MAX_UOPS - 3);
  for (int u = 0; u < n_uops; u++) begin
    mop_t m;
    int   op;
    op = $urandom % 20;
    if (g % 4 == 0) op = $urandom % 16;
    m = random_mop(op, -1, -1);
    apply(u, m);
  end
  expect_vrf_from_arch();
  group_name = $sformatf("random_%0d", g);
endfunction
