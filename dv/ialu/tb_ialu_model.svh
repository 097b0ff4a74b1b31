// Element-level model of the integer and fixed-point instructions, and the
// micro-op generator that drives it

typedef logic signed [129:0] big_t;

logic [7:0] arch[32*64];

function automatic logic [63:0] rd_el(int r, int ew, int i);
  logic [63:0] v;
  v = '0;
  for (int b = 0; b < (1 << ew); b++) v[8*b+:8] = arch[r*64+(i<<ew)+b];
  return v;
endfunction

function automatic void wr_el(int r, int ew, int i, logic [63:0] v);
  for (int b = 0; b < (1 << ew); b++) arch[r*64+(i<<ew)+b] = v[8*b+:8];
endfunction

function automatic logic rd_bit(int r, int i);
  return arch[r*64+i/8][i%8];
endfunction

function automatic void wr_bit(int r, int i, logic v);
  arch[r*64+i/8][i%8] = v;
endfunction

function automatic big_t sx(logic [63:0] v, int bits);
  /*verilator no_inline_task*/
  big_t x;
  x = big_t'(v & ((bits == 64) ? '1 : ((64'd1 << bits) - 1)));
  if (v[bits-1]) x = x - (big_t'(1) <<< bits);
  return x;
endfunction

function automatic big_t zx(logic [63:0] v, int bits);
  /*verilator no_inline_task*/
  return big_t'(v & ((bits == 64) ? '1 : ((64'd1 << bits) - 1)));
endfunction

function automatic logic [63:0] trunc(big_t v, int bits);
  /*verilator no_inline_task*/
  logic [63:0] t;
  t = v[63:0];
  if (bits < 64) t = t & ((64'd1 << bits) - 1);
  return t;
endfunction

// roundoff(v, d) = (v >> d) + r, with r from vxrm
function automatic big_t roundoff(big_t v, int d, int rm);
  /*verilator no_inline_task*/
  logic r;
  logic g;
  logic s;
  logic l;
  if (d == 0) return v;
  g = v[d-1];
  s = (d >= 2) ? ((v & ((big_t'(1) <<< (d - 1)) - 1)) != 0) : 1'b0;
  l = v[d];
  case (rm)
    0: r = g;
    1: r = g & (s | l);
    2: r = 1'b0;
    default: r = !l & (g | s);
  endcase
  return (v >>> d) + big_t'(r);
endfunction

// Micro-op kinds
typedef enum int {
  K_SINGLE,
  K_CARRY,
  K_MADC,
  K_MERGE,
  K_CMP,
  K_NARROW,
  K_WIDEN,
  K_EXT,
  K_MVNR
} kind_t;

function automatic kind_t kind_of(int op);
  /*verilator no_inline_task*/
  case (op)
    BV_IALU_ADC, BV_IALU_SBC: return K_CARRY;
    BV_IALU_MADC, BV_IALU_MSBC: return K_MADC;
    BV_IALU_MERGE: return K_MERGE;
    BV_IALU_SEQ, BV_IALU_SNE, BV_IALU_SLTU, BV_IALU_SLT, BV_IALU_SLEU, BV_IALU_SLE,
    BV_IALU_SGTU, BV_IALU_SGT:
    return K_CMP;
    BV_IALU_NSRL, BV_IALU_NSRA, BV_IALU_NCLIPU, BV_IALU_NCLIP: return K_NARROW;
    BV_IALU_WADDU, BV_IALU_WADD, BV_IALU_WSUBU, BV_IALU_WSUB: return K_WIDEN;
    BV_IALU_ZEXT2, BV_IALU_SEXT2, BV_IALU_ZEXT4, BV_IALU_SEXT4, BV_IALU_ZEXT8, BV_IALU_SEXT8:
    return K_EXT;
    BV_IALU_MVNR: return K_MVNR;
    default: return K_SINGLE;
  endcase
endfunction

function automatic int ext_log(int op);
  /*verilator no_inline_task*/
  case (op)
    BV_IALU_ZEXT2, BV_IALU_SEXT2: return 1;
    BV_IALU_ZEXT4, BV_IALU_SEXT4: return 2;
    default: return 3;
  endcase
endfunction

// One element of a vector-result operation; sat reports saturation
function automatic logic [63:0] elem_result(int op, int sew, logic [63:0] a, logic [63:0] b,
                                            logic v0, int rm, output logic sat);
  /*verilator no_inline_task*/
  int   w;
  int   sh;
  big_t sa;
  big_t sb;
  big_t ua;
  big_t ub;
  big_t r;
  big_t lo;
  big_t hi;
  w   = 8 << sew;
  sat = 1'b0;
  sa  = sx(a, w);
  sb  = sx(b, w);
  ua  = zx(a, w);
  ub  = zx(b, w);
  sh  = int'(b & 64'(w - 1));
  case (op)
    BV_IALU_ADD: r = ua + ub;
    BV_IALU_SUB: r = ua - ub;
    BV_IALU_RSUB: r = ub - ua;
    BV_IALU_MINU: r = (ua < ub) ? ua : ub;
    BV_IALU_MIN: r = (sa < sb) ? sa : sb;
    BV_IALU_MAXU: r = (ua > ub) ? ua : ub;
    BV_IALU_MAX: r = (sa > sb) ? sa : sb;
    BV_IALU_AND: r = ua & ub;
    BV_IALU_OR: r = ua | ub;
    BV_IALU_XOR: r = ua ^ ub;
    BV_IALU_ADC: r = ua + ub + big_t'(v0);
    BV_IALU_SBC: r = ua - ub - big_t'(v0);
    BV_IALU_SADDU, BV_IALU_SSUBU: begin
      r  = (op == BV_IALU_SADDU) ? ua + ub : ua - ub;
      hi = (big_t'(1) <<< w) - 1;
      if (r > hi) begin
        r   = hi;
        sat = 1'b1;
      end
      if (r < 0) begin
        r   = 0;
        sat = 1'b1;
      end
    end
    BV_IALU_SADD, BV_IALU_SSUB: begin
      r  = (op == BV_IALU_SADD) ? sa + sb : sa - sb;
      hi = (big_t'(1) <<< (w - 1)) - 1;
      lo = -(big_t'(1) <<< (w - 1));
      if (r > hi) begin
        r   = hi;
        sat = 1'b1;
      end
      if (r < lo) begin
        r   = lo;
        sat = 1'b1;
      end
    end
    BV_IALU_SLL: r = ua <<< sh;
    BV_IALU_SRL: r = ua >>> sh;
    BV_IALU_SRA: r = sa >>> sh;
    BV_IALU_SSRL: r = roundoff(ua, sh, rm);
    BV_IALU_SSRA: r = roundoff(sa, sh, rm);
    BV_IALU_AADDU: r = roundoff(ua + ub, 1, rm);
    BV_IALU_AADD: r = roundoff(sa + sb, 1, rm);
    BV_IALU_ASUBU: r = roundoff(ua - ub, 1, rm);
    BV_IALU_ASUB: r = roundoff(sa - sb, 1, rm);
    default: r = 0;
  endcase
  return trunc(r, w);
endfunction

// Narrowing: a is 2*SEW wide, b is the SEW shift operand
function automatic logic [63:0] narrow_result(int op, int sew, logic [63:0] a, logic [63:0] b,
                                              int rm, output logic sat);
  /*verilator no_inline_task*/
  int   w;
  int   sh;
  big_t r;
  big_t hi;
  big_t lo;
  w   = 8 << sew;
  sh  = int'(b & 64'(2 * w - 1));
  sat = 1'b0;
  case (op)
    BV_IALU_NSRL: r = zx(a, 2 * w) >>> sh;
    BV_IALU_NSRA: r = sx(a, 2 * w) >>> sh;
    BV_IALU_NCLIPU: begin
      r  = roundoff(zx(a, 2 * w), sh, rm);
      hi = (big_t'(1) <<< w) - 1;
      if (r > hi) begin
        r   = hi;
        sat = 1'b1;
      end
    end
    default: begin
      r  = roundoff(sx(a, 2 * w), sh, rm);
      hi = (big_t'(1) <<< (w - 1)) - 1;
      lo = -(big_t'(1) <<< (w - 1));
      if (r > hi) begin
        r   = hi;
        sat = 1'b1;
      end
      if (r < lo) begin
        r   = lo;
        sat = 1'b1;
      end
    end
  endcase
  return trunc(r, w);
endfunction

function automatic logic cmp_result(int op, int sew, logic [63:0] a, logic [63:0] b);
  /*verilator no_inline_task*/
  int w;
  w = 8 << sew;
  case (op)
    BV_IALU_SEQ: return zx(a, w) == zx(b, w);
    BV_IALU_SNE: return zx(a, w) != zx(b, w);
    BV_IALU_SLTU: return zx(a, w) < zx(b, w);
    BV_IALU_SLT: return sx(a, w) < sx(b, w);
    BV_IALU_SLEU: return zx(a, w) <= zx(b, w);
    BV_IALU_SLE: return sx(a, w) <= sx(b, w);
    BV_IALU_SGTU: return zx(a, w) > zx(b, w);
    default: return sx(a, w) > sx(b, w);
  endcase
endfunction

function automatic string op_name(int op);
  /*verilator no_inline_task*/
  string names[51] = '{
      "add",
      "sub",
      "rsub",
      "minu",
      "min",
      "maxu",
      "max",
      "and",
      "or",
      "xor",
      "adc",
      "madc",
      "sbc",
      "msbc",
      "merge",
      "mseq",
      "msne",
      "msltu",
      "mslt",
      "msleu",
      "msle",
      "msgtu",
      "msgt",
      "saddu",
      "sadd",
      "ssubu",
      "ssub",
      "sll",
      "srl",
      "sra",
      "ssrl",
      "ssra",
      "nsrl",
      "nsra",
      "nclipu",
      "nclip",
      "waddu",
      "wadd",
      "wsubu",
      "wsub",
      "aaddu",
      "aadd",
      "asubu",
      "asub",
      "zext2",
      "sext2",
      "zext4",
      "sext4",
      "zext8",
      "sext8",
      "mvnr"
  };
  return names[op];
endfunction

// Slices holding elements [vstart, vl) of a group of 2^ew-byte elements
function automatic logic [63:0] elem_set(int r, int ew, int vstart, int vl);
  logic [63:0] s;
  s = '0;
  for (int i = vstart; i < vl; i++) s[2*r+((i<<ew)>>5)] = 1'b1;
  return s;
endfunction

function automatic logic [63:0] bit_set(int r, int vstart, int vl);
  logic [63:0] s;
  s = '0;
  for (int i = vstart; i < vl; i++) s[2*r+(i>>8)] = 1'b1;
  return s;
endfunction

// Register blocks v8, v16 and v24 hold the operands, and only mask results go to v0
function automatic int pick_reg(int block, int regs);
  return 8 * block + regs * ($urandom % (8 / regs));
endfunction

function automatic int group_regs(int emul);
  return (emul <= 0) ? 1 : (1 << emul);
endfunction

// Generate one legal micro-op, apply the model to arch, append it to the group.
// A forced field is used when it is not negative.
task automatic gen_uop(int f_op, int f_sew, int f_lmul, int f_vl, int f_vstart, int f_vm, int f_rm);
  int op, sew, lmul, vl, vstart, vm, rm, vlmax;
  int vd, vs1, vs2, a_ew, d_ew, nr, emul_a, emul_d;
  int blocks[3];
  kind_t k;
  bit vs1_en, vs2_en, scalar_en, vd_wide, vs2_wide, vxsat;
  logic [63:0] scalar, rdset, wrset;
  logic [63:0] res[512];
  logic rbit[512];
  logic wen[512];
  logic [BV_UOP_W-1:0] u;

  // Operation and shape
  do begin
    op = (f_op >= 0) ? f_op : $urandom % 51;
    k = kind_of(op);
    sew = (f_sew >= 0) ? f_sew : $urandom % 4;
    lmul = (f_lmul >= -3) ? f_lmul : int'($urandom % 7) - 3;
  end while (!((lmul >= sew - 3) && !((k == K_WIDEN || k == K_NARROW) && (sew == 3 || lmul == 3)) &&
               !(k == K_EXT && (sew < ext_log(
      op
  ) || lmul - ext_log(
      op
  ) < -3))));
  rm = (f_rm >= 0) ? f_rm : $urandom % 4;
  vd_wide = (k == K_WIDEN);
  vs2_wide = (k == K_NARROW) || (k == K_WIDEN && $urandom % 2 == 1);
  a_ew = vs2_wide ? sew + 1 : (k == K_EXT ? sew - ext_log(op) : sew);
  d_ew = vd_wide ? sew + 1 : sew;
  emul_a = vs2_wide ? lmul + 1 : (k == K_EXT ? lmul - ext_log(op) : lmul);
  emul_d = vd_wide ? lmul + 1 : lmul;
  vlmax = (lmul >= 0) ? (64 >> sew) << lmul : (64 >> sew) >> -lmul;
  nr = 1 << ($urandom % 4);
  if (k == K_MVNR) begin
    vlmax  = nr * (64 >> sew);
    emul_a = $clog2(nr);
    emul_d = emul_a;
  end

  // Vector length and start
  case ($urandom % 10)
    0, 1, 2: vl = vlmax;
    3: vl = 1;
    default: vl = 1 + $urandom % vlmax;
  endcase
  if (k == K_MVNR) vl = vlmax;
  if (f_vl > 0) vl = f_vl;
  vstart = ($urandom % 3 == 0) ? $urandom % vl : 0;
  if (f_vstart >= 0) vstart = f_vstart;

  // Mask and operands
  vm = (f_vm >= 0) ? f_vm : $urandom % 2;
  if (k == K_CARRY) vm = 0;
  if (k == K_MVNR) vm = 1;
  vs1_en = (k != K_EXT && k != K_MVNR) && ($urandom % 2 == 0);
  scalar_en = (k != K_EXT && k != K_MVNR) && !vs1_en;
  vs2_en = !(k == K_MERGE && vm == 1);
  case ($urandom % 4)
    0: scalar = {$urandom, $urandom};
    1: scalar = 64'($signed(5'($urandom)));
    2: scalar = 64'($urandom % 32);
    default: scalar = {$urandom, $urandom} >> ($urandom % 64);
  endcase

  blocks[0] = 1;
  blocks[1] = 2;
  blocks[2] = 3;
  blocks.shuffle();
  vd  = pick_reg(blocks[0], (k == K_CMP || k == K_MADC) ? 1 : group_regs(emul_d));
  vs1 = pick_reg(blocks[1], group_regs(lmul));
  vs2 = pick_reg(blocks[2], group_regs(emul_a));
  if (k == K_MVNR) begin
    vd  = pick_reg(blocks[0], nr);
    vs2 = pick_reg(blocks[2], nr);
  end

  // Legal overlaps: one register read twice, in place, and a mask over its source
  if (vs1_en && a_ew == sew && $urandom % 5 == 0) vs1 = vs2;
  if ((k == K_SINGLE || k == K_CARRY || k == K_MERGE) && vs2_en && $urandom % 5 == 0) vd = vs2;
  if ((k == K_CMP || k == K_MADC || k == K_NARROW) && vs2_en && $urandom % 5 == 0) vd = vs2;
  // A mask result may replace v0 while older masked micro-ops still read it
  if ((k == K_CMP || k == K_MADC) && $urandom % 4 == 0) vd = 0;

  // Model: read every source, then write
  vxsat = 1'b0;
  for (int i = vstart; i < vl; i++) begin
    logic [63:0] a, b;
    logic m, s;
    a = vs2_en ? rd_el(vs2, a_ew, i) : 64'd0;
    b = scalar_en ? scalar : (vs1_en ? rd_el(vs1, sew, i) : 64'd0);
    m = rd_bit(0, i);
    s = 1'b0;
    wen[i] = vm || m || k == K_CARRY || k == K_MADC || k == K_MERGE;
    case (k)
      K_SINGLE, K_CARRY: res[i] = elem_result(op, sew, a, b, m, rm, s);
      K_MADC: begin
        big_t t;
        int   w;
        w = 8 << sew;
        if (op == BV_IALU_MADC) begin
          t = zx(a, w) + zx(b, w) + big_t'(vm ? 1'b0 : m);
          rbit[i] = (t >>> w) != 0;
        end else begin
          t = zx(a, w) - zx(b, w) - big_t'(vm ? 1'b0 : m);
          rbit[i] = t < 0;
        end
      end
      K_MERGE: res[i] = (vm || m) ? b : a;
      K_CMP: rbit[i] = cmp_result(op, sew, a, b);
      K_NARROW: res[i] = narrow_result(op, sew, a, b, rm, s);
      K_WIDEN: begin
        big_t x, y;
        bit sg;
        sg = (op == BV_IALU_WADD || op == BV_IALU_WSUB);
        x = vs2_wide ? zx(a, 16 << sew) : (sg ? sx(a, 8 << sew) : zx(a, 8 << sew));
        y = sg ? sx(b, 8 << sew) : zx(b, 8 << sew);
        res[i] = trunc((op == BV_IALU_WADDU || op == BV_IALU_WADD) ? x + y : x - y, 16 << sew);
      end
      K_EXT: begin
        bit sg;
        sg = (op == BV_IALU_SEXT2 || op == BV_IALU_SEXT4 || op == BV_IALU_SEXT8);
        res[i] = trunc(sg ? sx(a, 8 << a_ew) : zx(a, 8 << a_ew), 8 << sew);
      end
      default: res[i] = a;
    endcase
    if (wen[i] && s) vxsat = 1'b1;
  end
  for (int i = vstart; i < vl; i++) begin
    if (!wen[i]) continue;
    if (k == K_CMP || k == K_MADC) wr_bit(vd, i, rbit[i]);
    else wr_el(vd, d_ew, i, res[i]);
  end

  // Slice sets
  rdset = '0;
  if (vs1_en) rdset |= elem_set(vs1, sew, vstart, vl);
  if (vs2_en) rdset |= elem_set(vs2, a_ew, vstart, vl);
  if (!vm) rdset |= bit_set(0, vstart, vl);
  if (k == K_CMP || k == K_MADC) begin
    rdset |= bit_set(vd, vstart, vl);
    wrset = bit_set(vd, vstart, vl);
  end else begin
    wrset = elem_set(vd, d_ew, vstart, vl);
  end

  u = '0;
  u[BV_UOP_UNIT_LSB+:BV_UNIT_W] = BV_UNIT_IALU;
  u[BV_UOP_OP_LSB+:BV_UOP_OP_W] = 6'(op);
  u[BV_UOP_SEW_LSB+:BV_SEW_W] = 2'(sew);
  u[BV_UOP_LMUL_LSB+:3] = 3'(lmul);
  u[BV_UOP_VD_LSB+:5] = 5'(vd);
  u[BV_UOP_VS1_LSB+:5] = 5'(vs1);
  u[BV_UOP_VS2_LSB+:5] = 5'(vs2);
  u[BV_UOP_VM_BIT] = 1'(vm);
  u[BV_UOP_VD_WIDE_BIT] = vd_wide;
  u[BV_UOP_VS2_WIDE_BIT] = vs2_wide;
  u[BV_UOP_VS1_EN_BIT] = vs1_en;
  u[BV_UOP_VS2_EN_BIT] = vs2_en;
  u[BV_UOP_VD_RD_BIT] = (k == K_CMP || k == K_MADC);
  u[BV_UOP_VD_WR_BIT] = 1'b1;
  u[BV_UOP_SCALAR_EN_BIT] = scalar_en;
  u[BV_UOP_VL_LSB+:BV_VL_W] = 10'(vl);
  u[BV_UOP_VSTART_LSB+:BV_VSTART_W] = 9'(vstart);
  u[BV_UOP_VXRM_LSB+:BV_VXRM_W] = 2'(rm);
  u[BV_UOP_SCALAR_LSB+:64] = scalar;
  u[BV_UOP_RDSET_LSB+:64] = rdset;
  u[BV_UOP_WRSET_LSB+:64] = wrset;
  uops[n_uops] = u;
  uop_rdset[n_uops] = rdset;
  uop_wrset[n_uops] = wrset;
  uop_vxsat[n_uops] = vxsat;
  uop_text[n_uops] = $sformatf(
      "%s sew %0d lmul %0d vl %0d vstart %0d vm %0d vxrm %0d vd %0d vs1 %0d%s vs2 %0d%s x %h",
      op_name(
          op
      ),
      8 << sew,
      lmul,
      vl,
      vstart,
      vm,
      rm,
      vd,
      vs1,
      vs1_en ? "" : "(off)",
      vs2,
      vs2_wide ? "(w)" : "",
      scalar
  );
  n_uops++;
endtask

task automatic start_group(string name);
  group_name = name;
  n_uops = 0;
  for (int s = 0; s < 64; s++) vrf[s] = {8{$urandom}};
  for (int s = 0; s < 64; s++) begin
    for (int b = 0; b < 32; b++) arch[(s/2)*64+(s%2)*32+b] = vrf[s][8*b+:8];
  end
endtask

task automatic end_group();
  for (int s = 0; s < 64; s++) begin
    for (int b = 0; b < 32; b++) expect_vrf[s][8*b+:8] = arch[(s/2)*64+(s%2)*32+b];
  end
endtask

task automatic build_random(int g);
  start_group($sformatf("random_%0d", g));
  repeat (1 + $urandom % 8) gen_uop(-1, -1, -9, -1, -1, -1, -1);
  end_group();
endtask

// Directed corners: every operation at every SEW, both mask slices of an
// e8 m8 compare, narrowing and averaging under every vxrm, vstart and vl edges
localparam int N_DIRECTED = 51 + 4 + 16 + 4;

function automatic int directed_count();
  return N_DIRECTED;
endfunction

task automatic build_directed(int d);
  if (d < 51) begin
    start_group($sformatf("op_%s", op_name(d)));
    for (int s = 0; s < 4; s++) begin
      if ((kind_of(d) == K_WIDEN || kind_of(d) == K_NARROW) && s == 3) continue;
      if (kind_of(d) == K_EXT && s < ext_log(d)) continue;
      gen_uop(d, s, -9, -1, -1, -1, -1);
    end
  end else if (d < 55) begin
    start_group($sformatf("mask_e8m8_%0d", d - 51));
    gen_uop(BV_IALU_SLTU + (d - 51), 0, 3, 512, (d - 51) * 100, -1, -1);
    gen_uop(BV_IALU_MADC, 0, 3, 300 + d, 250, -1, -1);
  end else if (d < 71) begin
    start_group($sformatf("vxrm_%0d_%0d", (d - 55) % 4, (d - 55) / 4));
    for (int s = 0; s < 3; s++) begin
      gen_uop(
          ((d - 55) / 4 < 2) ? BV_IALU_NCLIPU + (d - 55) / 4 : BV_IALU_AADDU + (d - 55) / 4 - 2 +
                  2 * ($urandom % 2),
          s, -9, -1, -1, -1, (d - 55) % 4);
      gen_uop(BV_IALU_SSRL + $urandom % 2, s, -9, -1, -1, -1, (d - 55) % 4);
    end
  end else begin
    start_group($sformatf("edges_%0d", d - 71));
    gen_uop(-1, d - 71, 0, 1, 0, -1, -1);
    gen_uop(-1, d - 71, 3, -1, -1, 1, -1);
    gen_uop(-1, d - 71, 0, 64 >> (d - 71), (64 >> (d - 71)) - 1, -1, -1);
  end
  end_group();
endtask

// Rate of independent vadd.vv at e32 m8 with no stalls
task automatic perf_group();
  int  slices;
  real rate;
  start_group("perf_vadd_e32m8");
  for (int u = 0; u < 8; u++) gen_uop(BV_IALU_ADD, 2, 3, 128, 0, 1, 0);
  end_group();
  random_delays = 1'b0;
  run_group(1, 0);
  slices = 0;
  for (int u = 0; u < n_uops; u++) slices += $countones(uop_wrset[u]);
  rate = real'(slices) / real'(last_cmp_cycle - first_launch_cycle + 1);
  $display("ialu: %s sustained %0d slices in %0d cycles, %.3f slices per cycle", group_name,
           slices, last_cmp_cycle - first_launch_cycle + 1, rate);
  if (rate < 0.9) begin
    $display("ERROR %s: rate below 0.9 slices per cycle", group_name);
    group_errors++;
  end
  finish_group();
endtask
