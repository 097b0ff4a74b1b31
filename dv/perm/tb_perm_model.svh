// Element-level model of the bv_perm operations, written from RVV 1.0

typedef logic [511:0] vreg_t;

typedef struct {
  logic [5:0]  op;
  logic [1:0]  sew;
  int          lmul;    // registers in a group (1, 2, 4, 8)
  int          lmul_log;  // -3 to 3, fractional for slides
  int          vd;
  int          vs1;
  int          vs2;
  logic        vm;
  int          vl;
  int          vstart;
  logic [63:0] scalar;
  logic [2:0]  frm;
  logic        vx;      // gather index from the scalar
} perm_insn_t;

function automatic logic [63:0] width_mask(input int bytes);
  return (bytes >= 8) ? '1 : ((64'd1 << (bytes * 8)) - 64'd1);
endfunction

// Element i of width bytes of the group starting at register base
function automatic logic [63:0] get_elem(ref vreg_t regs[32], input int base, input int i,
                                         input int bytes);
  int off = i * bytes;
  vreg_t r = regs[base+off/64];
  return (r >> ((off % 64) * 8)) & width_mask(bytes);
endfunction

function automatic void set_elem(ref vreg_t regs[32], input int base, input int i, input int bytes,
                                 input logic [63:0] value);
  int off = i * bytes;
  for (int b = 0; b < bytes; b++) begin
    regs[base+off/64][((off%64)+b)*8+:8] = value[b*8+:8];
  end
endfunction

function automatic logic mask_bit(ref vreg_t regs[32], input int r, input int i);
  return regs[r][i];
endfunction

function automatic logic [63:0] sext(input logic [63:0] v, input int bytes);
  if (bytes >= 8) return v;
  return (v[bytes*8-1]) ? (v | ~width_mask(bytes)) : (v & width_mask(bytes));
endfunction

// Signed and unsigned order of two values of one width
function automatic logic less_than(input logic [63:0] a, input logic [63:0] b, input int bytes,
                                   input logic signed_cmp);
  logic [63:0] x = a & width_mask(bytes);
  logic [63:0] y = b & width_mask(bytes);
  if (signed_cmp) return $signed(sext(x, bytes)) < $signed(sext(y, bytes));
  return x < y;
endfunction

// FP scalar of SEW: canonical NaN when not NaN-boxed
function automatic logic [63:0] unbox(input logic [63:0] v, input int bytes);
  if (bytes < 8 && (v | width_mask(bytes)) != '1) return (bytes == 2) ? 64'h7e00 : 64'h7fc0_0000;
  return v;
endfunction

function automatic int vlmax_of(input perm_insn_t in);
  int bytes = (in.lmul_log >= 0) ? (64 << in.lmul_log) : (64 >> -in.lmul_log);
  return bytes >> in.sew;
endfunction

// Executes one instruction on regs; returns the scalar result where there is one, and
// ORs the instruction's FP flags into fflags
function automatic logic [63:0] model_exec(ref vreg_t regs[32], input perm_insn_t in,
                                           ref logic [4:0] fflags);
  /*verilator no_inline_task*/
  int ew = 1 << in.sew;
  logic [63:0] result = '0;
  logic active;
  case (in.op)
    BV_PERM_MANDN, BV_PERM_MAND, BV_PERM_MOR, BV_PERM_MXOR, BV_PERM_MORN, BV_PERM_MNAND,
    BV_PERM_MNOR, BV_PERM_MXNOR: begin
      for (int i = in.vstart; i < in.vl; i++) begin
        logic a = mask_bit(regs, in.vs2, i);
        logic b = mask_bit(regs, in.vs1, i);
        logic y;
        case (in.op)
          BV_PERM_MANDN: y = a && !b;
          BV_PERM_MAND:  y = a && b;
          BV_PERM_MOR:   y = a || b;
          BV_PERM_MXOR:  y = a != b;
          BV_PERM_MORN:  y = a || !b;
          BV_PERM_MNAND: y = !(a && b);
          BV_PERM_MNOR:  y = !(a || b);
          default:       y = (a == b);
        endcase
        regs[in.vd][i] = y;
      end
    end
    BV_PERM_MSBF, BV_PERM_MSIF, BV_PERM_MSOF: begin
      logic  found = 1'b0;
      vreg_t src = regs[in.vs2];
      vreg_t v0 = regs[0];
      for (int i = 0; i < in.vl; i++) begin
        if (in.vm || v0[i]) begin
          logic y;
          if (!found && src[i]) begin
            y = (in.op != BV_PERM_MSBF);
            found = 1'b1;
          end else if (!found) begin
            y = (in.op != BV_PERM_MSOF);
          end else begin
            y = 1'b0;
          end
          regs[in.vd][i] = y;
        end
      end
    end
    BV_PERM_CPOP, BV_PERM_FIRST: begin
      int count = 0;
      int first = -1;
      for (int i = 0; i < in.vl; i++) begin
        active = in.vm || regs[0][i];
        if (active && regs[in.vs2][i]) begin
          if (first < 0) first = i;
          count++;
        end
      end
      result = (in.op == BV_PERM_CPOP) ? 64'(count) : 64'($signed(first));
    end
    BV_PERM_IOTA: begin
      int count = 0;
      vreg_t src = regs[in.vs2];
      vreg_t v0 = regs[0];
      for (int i = 0; i < in.vl; i++) begin
        if (in.vm || v0[i]) begin
          set_elem(regs, in.vd, i, ew, 64'(count));
          if (src[i]) count++;
        end
      end
    end
    BV_PERM_ID: begin
      for (int i = in.vstart; i < in.vl; i++) begin
        if (in.vm || regs[0][i]) set_elem(regs, in.vd, i, ew, 64'(i));
      end
    end
    BV_PERM_MV_X_S:  result = sext(get_elem(regs, in.vs2, 0, ew), ew);
    BV_PERM_FMV_F_S: result = get_elem(regs, in.vs2, 0, ew) | ~width_mask(ew);
    BV_PERM_MV_S_X:  set_elem(regs, in.vd, 0, ew, in.scalar);
    BV_PERM_FMV_S_F: begin
      logic [63:0] value = in.scalar;
      if (ew < 8 && (in.scalar | width_mask(ew)) != '1) begin
        value = (ew == 2) ? 64'h7e00 : 64'h7fc0_0000;
      end
      set_elem(regs, in.vd, 0, ew, value);
    end
    BV_PERM_REDSUM, BV_PERM_REDAND, BV_PERM_REDOR, BV_PERM_REDXOR, BV_PERM_REDMINU,
    BV_PERM_REDMIN, BV_PERM_REDMAXU, BV_PERM_REDMAX, BV_PERM_WREDSUMU, BV_PERM_WREDSUM: begin
      logic wide = (in.op == BV_PERM_WREDSUMU) || (in.op == BV_PERM_WREDSUM);
      int dw = wide ? 2 * ew : ew;
      logic [63:0] acc = get_elem(regs, in.vs1, 0, dw);
      for (int i = 0; i < in.vl; i++) begin
        if (in.vm || regs[0][i]) begin
          logic [63:0] x = get_elem(regs, in.vs2, i, ew);
          case (in.op)
            BV_PERM_REDSUM:   acc = acc + x;
            BV_PERM_REDAND:   acc = acc & x;
            BV_PERM_REDOR:    acc = acc | x;
            BV_PERM_REDXOR:   acc = acc ^ x;
            BV_PERM_REDMINU:  if (less_than(x, acc, ew, 1'b0)) acc = x;
            BV_PERM_REDMIN:   if (less_than(x, acc, ew, 1'b1)) acc = x;
            BV_PERM_REDMAXU:  if (less_than(acc, x, ew, 1'b0)) acc = x;
            BV_PERM_REDMAX:   if (less_than(acc, x, ew, 1'b1)) acc = x;
            BV_PERM_WREDSUMU: acc = acc + x;
            default:          acc = acc + sext(x, ew);
          endcase
        end
      end
      set_elem(regs, in.vd, 0, dw, acc & width_mask(dw));
    end
    BV_PERM_SLIDEUP, BV_PERM_SLIDEDOWN, BV_PERM_SLIDE1UP, BV_PERM_SLIDE1DOWN,
    BV_PERM_FSLIDE1UP, BV_PERM_FSLIDE1DOWN: begin
      vreg_t src[32] = regs;
      int vlmax = vlmax_of(in);
      logic [63:0] scalar = in.scalar;
      if (in.op == BV_PERM_FSLIDE1UP || in.op == BV_PERM_FSLIDE1DOWN) scalar = unbox(scalar, ew);
      for (int i = in.vstart; i < in.vl; i++) begin
        if (in.vm || src[0][i]) begin
          case (in.op)
            BV_PERM_SLIDEUP: begin
              if (64'(i) >= in.scalar) set_elem(regs, in.vd, i, ew,
                                                get_elem(src, in.vs2, i - int'(in.scalar), ew));
            end
            BV_PERM_SLIDEDOWN: begin
              if (in.scalar < 64'(vlmax) && i + int'(in.scalar) < vlmax)
                set_elem(regs, in.vd, i, ew, get_elem(src, in.vs2, i + int'(in.scalar), ew));
              else set_elem(regs, in.vd, i, ew, 64'd0);
            end
            BV_PERM_SLIDE1UP, BV_PERM_FSLIDE1UP: begin
              set_elem(regs, in.vd, i, ew, (i == 0) ? scalar : get_elem(src, in.vs2, i - 1, ew));
            end
            default: begin
              set_elem(regs, in.vd, i, ew, (i == in.vl - 1) ? scalar :
                       get_elem(src, in.vs2, i + 1, ew));
            end
          endcase
        end
      end
    end
    BV_PERM_COMPRESS: begin
      vreg_t src[32] = regs;
      int count = 0;
      for (int i = 0; i < in.vl; i++) begin
        if (src[in.vs1][i]) begin
          set_elem(regs, in.vd, count, ew, get_elem(src, in.vs2, i, ew));
          count++;
        end
      end
    end
    BV_PERM_RGATHER, BV_PERM_RGATHEREI16: begin
      vreg_t src[32] = regs;
      int vlmax = vlmax_of(in);
      for (int i = in.vstart; i < in.vl; i++) begin
        if (in.vm || src[0][i]) begin
          logic [63:0] idx;
          if (in.vx) idx = in.scalar;
          else if (in.op == BV_PERM_RGATHEREI16) idx = get_elem(src, in.vs1, i, 2);
          else idx = get_elem(src, in.vs1, i, ew);
          set_elem(regs, in.vd, i, ew, (idx < 64'(vlmax)) ? get_elem(src, in.vs2, int'(idx), ew)
                   : 64'd0);
        end
      end
    end
    BV_PERM_FREDOSUM, BV_PERM_FREDUSUM, BV_PERM_FREDMIN, BV_PERM_FREDMAX, BV_PERM_FWREDOSUM,
    BV_PERM_FWREDUSUM: begin
      logic wide = (in.op == BV_PERM_FWREDOSUM) || (in.op == BV_PERM_FWREDUSUM);
      logic [1:0] fmt = in.sew;
      logic [1:0] dfmt = wide ? in.sew + 2'd1 : in.sew;
      int dw = wide ? 2 * ew : ew;
      logic [63:0] acc = get_elem(regs, in.vs1, 0, dw);
      logic [4:0] fl;
      if (in.op == BV_PERM_FREDUSUM || in.op == BV_PERM_FWREDUSUM) begin
        logic [63:0] node[$];
        logic full[$];
        for (int i = 0; i < in.vl; i++) begin
          logic [63:0] x = get_elem(regs, in.vs2, i, ew);
          logic act = in.vm || regs[0][i];
          if (act && wide) begin
            x = tb_perm_fp_pkg::bv_fp_cvt_f_f(fmt, dfmt, x, in.frm, fl);
            fflags |= fl;
          end
          node.push_back(x);
          full.push_back(act);
        end
        while (node.size() > 1) begin
          logic [63:0] next_node[$];
          logic next_full[$];
          for (int j = 0; j < node.size(); j += 2) begin
            if (j + 1 == node.size() || !full[j+1]) begin
              next_node.push_back(node[j]);
              next_full.push_back(full[j]);
            end else if (!full[j]) begin
              next_node.push_back(node[j+1]);
              next_full.push_back(1'b1);
            end else begin
              next_node.push_back(tb_perm_fp_pkg::bv_fp_add(dfmt, node[j], node[j+1], in.frm, fl));
              next_full.push_back(1'b1);
              fflags |= fl;
            end
          end
          node = next_node;
          full = next_full;
        end
        if (full[0]) begin
          acc = tb_perm_fp_pkg::bv_fp_add(dfmt, acc, node[0], in.frm, fl);
          fflags |= fl;
        end
      end else begin
        for (int i = 0; i < in.vl; i++) begin
          if (in.vm || regs[0][i]) begin
            logic [63:0] x = get_elem(regs, in.vs2, i, ew);
            if (wide) begin
              x = tb_perm_fp_pkg::bv_fp_cvt_f_f(fmt, dfmt, x, in.frm, fl);
              fflags |= fl;
            end
            case (in.op)
              BV_PERM_FREDMIN: acc = tb_perm_fp_pkg::bv_fp_min(dfmt, acc, x, fl);
              BV_PERM_FREDMAX: acc = tb_perm_fp_pkg::bv_fp_max(dfmt, acc, x, fl);
              default: acc = tb_perm_fp_pkg::bv_fp_add(dfmt, acc, x, in.frm, fl);
            endcase
            fflags |= fl;
          end
        end
      end
      set_elem(regs, in.vd, 0, dw, acc & width_mask(dw));
    end
    default:         ;
  endcase
  return result;
endfunction
