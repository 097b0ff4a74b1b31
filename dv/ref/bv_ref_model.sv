// Architectural reference model of the vector unit

// The FP library repeats some names of bv_defs.vh, so it gets a package of its own.
package bv_ref_fp_pkg;
  `include "bv_ref_fp.svh"
endpackage

package bv_ref_pkg;
  import bv_ref_fp_pkg::*;

  `include "bv_defs.vh"
  `include "bv_uop.vh"

  localparam int BV_REF_VLENB = BV_VLEN / 8;
  localparam int BV_REF_VRF_BYTES = BV_NUM_VREGS * BV_REF_VLENB;

  typedef struct {
    logic [1:0]  status;
    logic [4:0]  cause;
    logic [63:0] tval;
    logic [8:0]  vstart;
    bit          has_result;
    logic [63:0] result;
    bit          vl_valid;
    logic [9:0]  vl;
    logic [63:0] vtype;
    logic [4:0]  fflags;
    bit          vxsat;
  } bv_ref_rsp;

  // Operand forms (funct3 of OP-V)
  localparam int F_IVV = 0;
  localparam int F_FVV = 1;
  localparam int F_MVV = 2;
  localparam int F_IVI = 3;
  localparam int F_IVX = 4;
  localparam int F_FVF = 5;
  localparam int F_MVX = 6;
  localparam int F_CFG = 7;

  // Integer ALU keys: funct6 for OPI, 64 + funct6 for OPM
  localparam int K_ADD = 'h00;
  localparam int K_SUB = 'h02;
  localparam int K_RSUB = 'h03;
  localparam int K_MINU = 'h04;
  localparam int K_MIN = 'h05;
  localparam int K_MAXU = 'h06;
  localparam int K_MAX = 'h07;
  localparam int K_AND = 'h09;
  localparam int K_OR = 'h0a;
  localparam int K_XOR = 'h0b;
  localparam int K_SADDU = 'h20;
  localparam int K_SADD = 'h21;
  localparam int K_SSUBU = 'h22;
  localparam int K_SSUB = 'h23;
  localparam int K_SLL = 'h25;
  localparam int K_SMUL = 'h27;
  localparam int K_SRL = 'h28;
  localparam int K_SRA = 'h29;
  localparam int K_SSRL = 'h2a;
  localparam int K_SSRA = 'h2b;
  localparam int K_AADDU = 64 + 'h08;
  localparam int K_AADD = 64 + 'h09;
  localparam int K_ASUBU = 64 + 'h0a;
  localparam int K_ASUB = 64 + 'h0b;
  localparam int K_DIVU = 64 + 'h20;
  localparam int K_DIV = 64 + 'h21;
  localparam int K_REMU = 64 + 'h22;
  localparam int K_REM = 64 + 'h23;
  localparam int K_MULHU = 64 + 'h24;
  localparam int K_MUL = 64 + 'h25;
  localparam int K_MULHSU = 64 + 'h26;
  localparam int K_MULH = 64 + 'h27;

  class bv_ref_model;

    // Architectural state
    logic [7:0] vrf[BV_REF_VRF_BYTES];
    logic [9:0] vl_q;
    logic [63:0] vtype_q;
    logic [7:0] mem[longint unsigned];

    // Record of the last instruction
    logic [7:0] vrf_old[BV_REF_VRF_BYTES];
    logic [63:0] wr_bytes[BV_NUM_VREGS];
    longint unsigned st_addr[$];
    logic [7:0] st_data[$];

    // Decoded instruction
    logic [31:0] insn;
    logic [63:0] op1;
    logic [63:0] op2;
    logic [2:0] rm;
    logic [1:0] xrm;
    int vstart;
    int funct6;
    int funct3;
    bit vm;
    int vd;
    int vs1;
    int vs2;

    // Decoded vtype
    bit vill;
    int sew_log;
    int sew_b;
    int lmul_log;
    int vlmax;
    int vl;

    bit ill;
    bit unmodeled;
    bv_ref_rsp r;

    function new();
      clear_state();
    endfunction

    // Reset and backdoor

    function void reset();
      vl_q = '0;
      vtype_q = 64'h8000_0000_0000_0000;
    endfunction

    function void clear_state();
      foreach (vrf[i]) vrf[i] = '0;
      foreach (vrf_old[i]) vrf_old[i] = '0;
      foreach (wr_bytes[i]) wr_bytes[i] = '0;
      mem.delete();
      st_addr.delete();
      st_data.delete();
      reset();
    endfunction

    function logic [511:0] get_vreg(int i);
      logic [511:0] v;
      for (int b = 0; b < BV_REF_VLENB; b++) v[8*b+:8] = vrf[i*BV_REF_VLENB+b];
      return v;
    endfunction

    function logic [511:0] get_old_vreg(int i);
      logic [511:0] v;
      for (int b = 0; b < BV_REF_VLENB; b++) v[8*b+:8] = vrf_old[i*BV_REF_VLENB+b];
      return v;
    endfunction

    function void set_vreg(int i, logic [511:0] v);
      for (int b = 0; b < BV_REF_VLENB; b++) vrf[i*BV_REF_VLENB+b] = v[8*b+:8];
    endfunction

    function logic [63:0] get_wr_mask(int i);
      return wr_bytes[i];
    endfunction

    function logic [9:0] get_vl();
      return vl_q;
    endfunction

    function logic [63:0] get_vtype();
      return vtype_q;
    endfunction

    function void set_vl_vtype(logic [9:0] new_vl, logic [63:0] new_vtype);
      vl_q = new_vl;
      vtype_q = new_vtype;
    endfunction

    function logic [7:0] read_byte(longint unsigned addr);
      if (mem.exists(addr)) return mem[addr];
      return 8'h00;
    endfunction

    function void write_byte(longint unsigned addr, logic [7:0] data);
      mem[addr] = data;
    endfunction

    function void load_image(longint unsigned addr, logic [63:0] data);
      for (int b = 0; b < 8; b++) mem[addr+b] = data[8*b+:8];
    endfunction

    function logic [63:0] read_dword(longint unsigned addr);
      logic [63:0] v;
      for (int b = 0; b < 8; b++) v[8*b+:8] = read_byte(addr + b);
      return v;
    endfunction

    function int unsigned store_count();
      return st_addr.size();
    endfunction

    function void get_store(int n, output longint unsigned addr, output logic [7:0] data);
      addr = st_addr[n];
      data = st_data[n];
    endfunction

    // The last instruction has no single defined outcome (vsuxei writing one byte twice)
    function bit get_unmodeled();
      return unmodeled;
    endfunction

    // Translation oracle, replaced by the testbench
    virtual function int unsigned xlate_fault(longint unsigned va, bit is_store);
      return 0;
    endfunction

    // Element access

    static function logic [63:0] zx(logic [63:0] v, int eb);
      if (eb >= 8) return v;
      return v & ((64'h1 << (8 * eb)) - 64'h1);
    endfunction

    static function logic [63:0] sx(logic [63:0] v, int eb);
      if (eb >= 8) return v;
      if (v[8*eb-1]) return v | (~64'h0 << (8 * eb));
      return v & ((64'h1 << (8 * eb)) - 64'h1);
    endfunction

    function logic [63:0] rd_el(int rg, int i, int eb);
      logic [63:0] v;
      int base;
      v = '0;
      base = rg * BV_REF_VLENB + i * eb;
      for (int b = 0; b < eb; b++) begin
        if (base + b < BV_REF_VRF_BYTES) v[8*b+:8] = vrf_old[base+b];
      end
      return v;
    endfunction

    function void wr_el(int rg, int i, int eb, logic [63:0] v);
      int base;
      base = rg * BV_REF_VLENB + i * eb;
      for (int b = 0; b < eb; b++) begin
        if (base + b < BV_REF_VRF_BYTES) begin
          vrf[base+b] = v[8*b+:8];
          wr_bytes[(base+b)/BV_REF_VLENB][(base+b)%BV_REF_VLENB] = 1'b1;
        end
      end
    endfunction

    function bit rd_bit(int rg, int i);
      return vrf_old[rg*BV_REF_VLENB+i/8][i%8];
    endfunction

    function void wr_bit(int rg, int i, bit v);
      vrf[rg*BV_REF_VLENB+i/8][i%8] = v;
      wr_bytes[rg][i/8] = 1'b1;
    endfunction

    function bit active(int i);
      return vm || vrf_old[i/8][i%8];
    endfunction

    // Legality helpers

    static function int nregs(int emul_log);
      return (emul_log > 0) ? (1 << emul_log) : 1;
    endfunction

    static function bit overlap(int a, int an, int b, int bn);
      return (a < b + bn) && (b < a + an);
    endfunction

    function void need_vtype();
      if (vill) ill = 1;
    endfunction

    // Every vector data operand is checked here, so this also keeps v0 from being read
    // as data beside the mask
    function void chk_group(int rg, int emul_log);
      if (emul_log < -3 || emul_log > 3) ill = 1;
      else if (rg % nregs(emul_log) != 0) ill = 1;
      chk_v0_src(rg);
    endfunction

    function void chk_v0_src(int s);
      if (!vm && s == 0) ill = 1;
    endfunction

    // Destination against one source, with EEW as log2 of bits (mask = 0)
    function void chk_ovl(int d, int d_emul, int d_eew, int s, int s_emul, int s_eew);
      int dn;
      int sn;
      dn = nregs(d_emul);
      sn = nregs(s_emul);
      if (!overlap(d, dn, s, sn)) return;
      if (d_eew == s_eew) return;
      if (d_eew < s_eew && d == s) return;
      if (d_eew > s_eew && s_emul >= 0 && s == d + dn - sn) return;
      ill = 1;
    endfunction

    function void chk_no_ovl(int d, int d_emul, int s, int s_emul);
      if (overlap(d, nregs(d_emul), s, nregs(s_emul))) ill = 1;
    endfunction

    // Two sources that share a register at different EEWs (log2 of bits, mask = 0),
    // which RVV 1.0 reserves
    function void chk_src_eew(int a, int a_emul, int a_eew, int b, int b_emul, int b_eew);
      if (a_eew != b_eew && overlap(a, nregs(a_emul), b, nregs(b_emul))) ill = 1;
    endfunction

    function void chk_v0(int d, int d_emul);
      if (!vm && overlap(d, nregs(d_emul), 0, 1)) ill = 1;
    endfunction

    function bit fp_ok(int eew_log);
      case (eew_log)
        1: return BV_HAS_FP16 != 0;
        2: return 1'b1;
        3: return BV_HAS_FP64 != 0;
        default: return 1'b0;
      endcase
    endfunction

    // Top level

    function void execute(input logic [31:0] insn_in, input logic [63:0] rs1_in,
                          input logic [63:0] rs2_in, input logic [2:0] frm_in,
                          input logic [1:0] vxrm_in, input logic [8:0] vstart_in,
                          output bv_ref_rsp rsp);
      r = '{default: '0};
      ill = 0;
      unmodeled = 0;
      foreach (wr_bytes[i]) wr_bytes[i] = '0;
      st_addr.delete();
      st_data.delete();
      vrf_old = vrf;

      insn = insn_in;
      op1 = rs1_in;
      op2 = rs2_in;
      rm = frm_in;
      xrm = vxrm_in;
      vstart = int'(vstart_in);
      funct6 = int'(insn[31:26]);
      funct3 = int'(insn[14:12]);
      vm = insn[25];
      vd = int'(insn[11:7]);
      vs1 = int'(insn[19:15]);
      vs2 = int'(insn[24:20]);
      decode_vtype(vtype_q, vill, sew_log, lmul_log, vlmax);
      sew_b = 1 << sew_log;
      vl = int'(vl_q);

      case (insn[6:0])
        7'h57: begin
          if (funct3 == F_CFG) do_vset();
          else do_opv();
        end
        7'h07:   do_mem(1'b0);
        7'h27:   do_mem(1'b1);
        7'h5b:   do_custom();
        default: ill = 1;
      endcase

      // Legality is settled before any write, but a late check must still leave no trace
      if (ill) begin
        vrf = vrf_old;
        foreach (wr_bytes[i]) wr_bytes[i] = '0;
        r = '{default: '0};
        r.status = BV_RSP_ILLEGAL;
        r.cause = BV_CAUSE_ILLEGAL_INSN;
        r.tval = {32'd0, insn};
      end
      rsp = r;
    endfunction

    static function void decode_vtype(logic [63:0] vt, output bit bad, output int sl, output int ll,
                                      output int vmax);
      bad = vt[63];
      sl  = int'(vt[5:3]);
      case (vt[2:0])
        3'b000: ll = 0;
        3'b001: ll = 1;
        3'b010: ll = 2;
        3'b011: ll = 3;
        3'b101: ll = -3;
        3'b110: ll = -2;
        3'b111: ll = -1;
        default: begin
          ll  = 0;
          bad = 1;
        end
      endcase
      if (vt[62:8] != '0 || sl > 3) bad = 1;
      if (!bad && sl + 3 > 6 + ll) bad = 1;
      if (bad) begin
        sl   = 0;
        ll   = 0;
        vmax = 0;
      end else begin
        vmax = 1 << (6 - sl + ll);
      end
    endfunction

    // vsetvli, vsetivli, vsetvl

    function void do_vset();
      logic [63:0] new_vtype;
      longint unsigned avl;
      bit bad;
      int sl;
      int ll;
      int vmax;
      int rd;
      int new_vl;

      rd = vd;
      if (insn[31] == 1'b0) begin
        new_vtype = {53'd0, insn[30:20]};
      end else if (insn[30] == 1'b1) begin
        new_vtype = {54'd0, insn[29:20]};
      end else begin
        if (insn[29:25] != 5'd0) begin
          ill = 1;
          return;
        end
        new_vtype = op2;
      end
      decode_vtype(new_vtype, bad, sl, ll, vmax);

      if (insn[31:30] == 2'b11) avl = longint'(vs1);
      else if (vs1 != 0) avl = op1;
      else if (rd != 0) avl = '1;
      else avl = longint'(vl_q);

      if (bad) begin
        new_vtype = 64'h8000_0000_0000_0000;
        new_vl = 0;
      end else begin
        new_vl = (avl > longint'(vmax)) ? vmax : int'(avl);
      end
      vtype_q = new_vtype;
      vl_q = 10'(new_vl);
      r.has_result = 1;
      r.result = 64'(new_vl);
      r.vl_valid = 1;
      r.vl = vl_q;
      r.vtype = vtype_q;
    endfunction

    // Loads and stores

    function void do_mem(bit is_store);
      int nf;
      int mop;
      int umop;
      int eew_log;
      int eb;
      int data_log;
      int data_emul;
      int idx_log;
      int idx_emul;
      int fregs;
      int evl;
      int k;
      bit whole;
      bit maskls;
      bit ff;
      bit misaligned;
      int unsigned xf;
      longint unsigned addr;
      longint unsigned fault_addr;
      int fault_kind;
      bit seen[longint unsigned];

      nf   = int'(insn[31:29]) + 1;
      mop  = int'(insn[27:26]);
      umop = vs2;
      case (funct3)
        0: eew_log = 0;
        5: eew_log = 1;
        6: eew_log = 2;
        7: eew_log = 3;
        default: begin
          ill = 1;
          return;
        end
      endcase
      if (insn[28]) begin
        ill = 1;
        return;
      end
      whole = (mop == BV_MOP_UNIT) && (umop == BV_UMOP_WHOLE);
      maskls = (mop == BV_MOP_UNIT) && (umop == BV_UMOP_MASK);
      ff = (mop == BV_MOP_UNIT) && (umop == BV_UMOP_FF);
      if (mop == BV_MOP_UNIT && !whole && !maskls && !ff && umop != BV_UMOP_NORMAL) ill = 1;
      if (ff && is_store) ill = 1;
      if (ill) return;

      // Element layout
      if (whole) begin
        if (!(nf == 1 || nf == 2 || nf == 4 || nf == 8) || !vm) ill = 1;
        if (is_store && eew_log != 0) ill = 1;
        if (vd % nf != 0) ill = 1;
        if (ill) return;
        data_log = eew_log;
        data_emul = 0;
        fregs = nf;
        evl = nf * BV_REF_VLENB >> eew_log;
        nf = 1;
      end else if (maskls) begin
        if (nf != 1 || eew_log != 0 || !vm) ill = 1;
        need_vtype();
        if (ill) return;
        data_log = 0;
        data_emul = 0;
        fregs = 1;
        evl = (vl + 7) / 8;
      end else begin
        need_vtype();
        if (ill) return;
        if (mop == BV_MOP_UNIT || mop == BV_MOP_STRIDE) begin
          data_log  = eew_log;
          data_emul = eew_log - sew_log + lmul_log;
        end else begin
          data_log  = sew_log;
          data_emul = lmul_log;
          idx_log   = eew_log;
          idx_emul  = eew_log - sew_log + lmul_log;
          chk_group(vs2, idx_emul);
        end
        chk_group(vd, data_emul);
        if (ill) return;
        fregs = nregs(data_emul);
        if (nf * fregs > 8 || vd + nf * fregs > 32) ill = 1;
        if (!is_store && !vm && vd == 0) ill = 1;
        if (!is_store && (mop == BV_MOP_INDEX_UNORD || mop == BV_MOP_INDEX_ORD)) begin
          if (nf > 1 && overlap(vd, nf * fregs, vs2, nregs(idx_emul))) ill = 1;
          else chk_ovl(vd, data_emul, data_log, vs2, idx_emul, idx_log);
        end
        // Store data of every field against the index
        if (is_store && (mop == BV_MOP_INDEX_UNORD || mop == BV_MOP_INDEX_ORD) &&
            idx_log != data_log && overlap(vd, nf * fregs, vs2, nregs(idx_emul)))
          ill = 1;
        if (ill) return;
        evl = vl;
      end
      eb = 1 << data_log;
      if (vstart >= evl) return;

      // Probe in element order
      k = evl;
      fault_kind = 0;
      for (int i = vstart; i < evl && k == evl; i++) begin
        if (whole || maskls || active(i)) begin
          for (int f = 0; f < nf; f++) begin
            addr = elem_addr(mop, i, f, nf, eb, idx_log);
            misaligned = (addr % longint'(eb)) != 0;
            xf = misaligned ? 0 : xlate_fault(addr, is_store);
            if (misaligned || xf != 0) begin
              k = i;
              fault_addr = addr;
              fault_kind = misaligned ? 3 : int'(xf);
              break;
            end
          end
        end
      end

      // Elements below the fault. vsuxei leaves the order of writes to one byte free.
      seen.delete();
      for (int i = vstart; i < k; i++) begin
        if (whole || maskls || active(i)) begin
          for (int f = 0; f < nf; f++) begin
            addr = elem_addr(mop, i, f, nf, eb, idx_log);
            if (is_store && mop == BV_MOP_INDEX_UNORD) begin
              for (int b = 0; b < eb; b++) begin
                if (seen.exists(addr + b)) unmodeled = 1;
                seen[addr+b] = 1'b1;
              end
            end
            if (is_store) store_el(addr, rd_el(vd + f * fregs, i, eb), eb);
            else wr_el(vd + f * fregs, i, eb, load_el(addr, eb));
          end
        end
      end

      if (k == evl) return;
      if (ff && k > 0) begin
        vl_q = 10'(k);
        r.vl_valid = 1;
        r.vl = vl_q;
        r.vtype = vtype_q;
        return;
      end
      r.status = BV_RSP_FAULT;
      r.vstart = 9'(k);
      r.tval   = fault_addr;
      case (fault_kind)
        1: r.cause = is_store ? BV_CAUSE_STORE_PAGE : BV_CAUSE_LOAD_PAGE;
        2: r.cause = is_store ? BV_CAUSE_STORE_ACCESS : BV_CAUSE_LOAD_ACCESS;
        default: r.cause = is_store ? BV_CAUSE_STORE_MISALIGNED : BV_CAUSE_LOAD_MISALIGNED;
      endcase
    endfunction

    function longint unsigned elem_addr(int mop, int i, int f, int nf, int eb, int idx_log);
      longint unsigned base;
      base = op1;
      case (mop)
        BV_MOP_UNIT: return base + longint'((i * nf + f) * eb);
        BV_MOP_STRIDE: return base + longint'(i) * op2 + longint'(f * eb);
        default: return base + zx(rd_el(vs2, i, 1 << idx_log), 1 << idx_log) + longint'(f * eb);
      endcase
    endfunction

    function logic [63:0] load_el(longint unsigned addr, int eb);
      logic [63:0] v;
      v = '0;
      for (int b = 0; b < eb; b++) v[8*b+:8] = read_byte(addr + b);
      return v;
    endfunction

    function void store_el(longint unsigned addr, logic [63:0] v, int eb);
      for (int b = 0; b < eb; b++) begin
        mem[addr+b] = v[8*b+:8];
        st_addr.push_back(addr + b);
        st_data.push_back(v[8*b+:8]);
      end
    endfunction

    // Arithmetic helpers

    function logic signed [129:0] rnd(logic signed [129:0] v, int d);
      logic [129:0] u;
      logic signed [129:0] t;
      logic inc;
      if (d <= 0) return v;
      u = v;
      case (xrm)
        2'd0: inc = u[d-1];
        2'd1: inc = u[d-1] && (((d >= 2) && ((u & ((130'd1 << (d - 1)) - 130'd1)) != '0)) || u[d]);
        2'd2: inc = 1'b0;
        default: inc = !u[d] && ((u & ((130'd1 << d) - 130'd1)) != '0);
      endcase
      t = v >>> d;
      t = t + 130'(inc);
      return t;
    endfunction

    static function logic [63:0] clamp_s(logic signed [129:0] v, int w, output bit sat);
      logic signed [129:0] hi;
      logic signed [129:0] lo;
      hi  = (130'sd1 <<< (w - 1)) - 130'sd1;
      lo  = -(130'sd1 <<< (w - 1));
      sat = 0;
      if (v > hi) begin
        sat = 1;
        return hi[63:0];
      end
      if (v < lo) begin
        sat = 1;
        return lo[63:0];
      end
      return v[63:0];
    endfunction

    static function logic [63:0] clamp_u(logic signed [129:0] v, int w, output bit sat);
      logic signed [129:0] hi;
      hi  = (130'sd1 <<< w) - 130'sd1;
      sat = 0;
      if (v > hi) begin
        sat = 1;
        return hi[63:0];
      end
      if (v < 0) begin
        sat = 1;
        return 64'd0;
      end
      return v[63:0];
    endfunction

    static function logic signed [129:0] wu(logic [63:0] v, int eb);
      logic signed [129:0] t;
      t = {66'd0, zx(v, eb)};
      return t;
    endfunction

    static function logic signed [129:0] ws(logic [63:0] v, int eb);
      logic signed [ 63:0] s;
      logic signed [129:0] t;
      s = sx(v, eb);
      t = s;
      return t;
    endfunction

    function logic [63:0] alu(int key, logic [63:0] a, logic [63:0] b, int eb, output bit sat);
      int w;
      int sh;
      logic [63:0] au;
      logic [63:0] bu;
      logic signed [129:0] ua;
      logic signed [129:0] ub;
      logic signed [129:0] sa;
      logic signed [129:0] sb;
      logic signed [129:0] t;

      w   = 8 * eb;
      sh  = int'(b[5:0]) & (w - 1);
      au  = zx(a, eb);
      bu  = zx(b, eb);
      ua  = wu(a, eb);
      ub  = wu(b, eb);
      sa  = ws(a, eb);
      sb  = ws(b, eb);
      sat = 0;
      case (key)
        K_ADD: return a + b;
        K_SUB: return a - b;
        K_RSUB: return b - a;
        K_MINU: return (au < bu) ? a : b;
        K_MIN: return (sa < sb) ? a : b;
        K_MAXU: return (au > bu) ? a : b;
        K_MAX: return (sa > sb) ? a : b;
        K_AND: return a & b;
        K_OR: return a | b;
        K_XOR: return a ^ b;
        K_SADDU: return clamp_u(ua + ub, w, sat);
        K_SADD: return clamp_s(sa + sb, w, sat);
        K_SSUBU: return clamp_u(ua - ub, w, sat);
        K_SSUB: return clamp_s(sa - sb, w, sat);
        K_SLL: return a << sh;
        K_SRL: return au >> sh;
        K_SRA: begin
          t = sa >>> sh;
          return t[63:0];
        end
        K_SSRL: begin
          t = rnd(ua, sh);
          return t[63:0];
        end
        K_SSRA: begin
          t = rnd(sa, sh);
          return t[63:0];
        end
        K_SMUL: begin
          t = sa * sb;
          return clamp_s(rnd(t, w - 1), w, sat);
        end
        K_AADDU: begin
          t = rnd(ua + ub, 1);
          return t[63:0];
        end
        K_AADD: begin
          t = rnd(sa + sb, 1);
          return t[63:0];
        end
        K_ASUBU: begin
          t = rnd(ua - ub, 1);
          return t[63:0];
        end
        K_ASUB: begin
          t = rnd(sa - sb, 1);
          return t[63:0];
        end
        K_DIVU: return (bu == 0) ? '1 : au / bu;
        K_REMU: return (bu == 0) ? a : au % bu;
        K_DIV: begin
          if (bu == 0) return '1;
          if (sb == -1 && sa == -(130'sd1 <<< (w - 1))) return a;
          t = sa / sb;
          return t[63:0];
        end
        K_REM: begin
          if (bu == 0) return a;
          if (sb == -1) return 64'd0;
          t = sa % sb;
          return t[63:0];
        end
        K_MUL: return a * b;
        K_MULHU: begin
          t = ua * ub;
          t = t >>> w;
          return t[63:0];
        end
        K_MULH: begin
          t = sa * sb;
          t = t >>> w;
          return t[63:0];
        end
        K_MULHSU: begin
          t = sa * ub;
          t = t >>> w;
          return t[63:0];
        end
        default: begin
          ill = 1;
          return '0;
        end
      endcase
    endfunction

    static function bit icmp(int f6, logic [63:0] a, logic [63:0] b, int eb);
      logic [63:0] au;
      logic [63:0] bu;
      logic signed [63:0] sa;
      logic signed [63:0] sb;
      au = zx(a, eb);
      bu = zx(b, eb);
      sa = sx(a, eb);
      sb = sx(b, eb);
      case (f6)
        'h18: return au == bu;
        'h19: return au != bu;
        'h1a: return au < bu;
        'h1b: return sa < sb;
        'h1c: return au <= bu;
        'h1d: return sa <= sb;
        'h1e: return au > bu;
        default: return sa > sb;
      endcase
    endfunction

    // Operand forms

    function void forms(bit allow_v, bit allow_x, bit allow_i);
      case (funct3)
        F_IVV, F_MVV, F_FVV: if (!allow_v) ill = 1;
        F_IVX, F_MVX, F_FVF: if (!allow_x) ill = 1;
        F_IVI: if (!allow_i) ill = 1;
        default: ill = 1;
      endcase
    endfunction

    function bit is_vv();
      return funct3 == F_IVV || funct3 == F_MVV || funct3 == F_FVV;
    endfunction

    // Scalar operand of .vx and .vi forms
    function logic [63:0] xop(bit uimm);
      if (funct3 != F_IVI) return op1;
      if (uimm) return 64'(vs1);
      return {{59{insn[19]}}, insn[19:15]};
    endfunction

    // OP-V

    function void do_opv();
      case (funct3)
        F_IVV, F_IVI, F_IVX: do_opi();
        F_MVV, F_MVX: do_opm();
        default: do_opf();
      endcase
    endfunction

    function void do_opi();
      bit uimm;
      uimm = (funct6 == 'h25) || (funct6 >= 'h28 && funct6 <= 'h2f) || funct6 == 'h0c
          || funct6 == 'h0e || funct6 == 'h0f;
      case (funct6)
        'h00, 'h09, 'h0a, 'h0b, 'h20, 'h21, 'h25, 'h28, 'h29, 'h2a, 'h2b: begin
          forms(1, 1, 1);
          op_bin(funct6, uimm);
        end
        'h02, 'h04, 'h05, 'h06, 'h07, 'h22, 'h23: begin
          forms(1, 1, 0);
          op_bin(funct6, uimm);
        end
        'h03: begin
          forms(0, 1, 1);
          op_bin(funct6, uimm);
        end
        'h27: begin
          if (funct3 == F_IVI) op_mvnr();
          else op_bin(K_SMUL, 0);
        end
        'h0c: op_gather(0);
        'h0e: begin
          if (funct3 == F_IVV) op_gather(1);
          else op_slide(1, xop(1));
        end
        'h0f: begin
          forms(0, 1, 1);
          op_slide(0, xop(1));
        end
        'h10, 'h12: begin
          forms(1, 1, funct6 == 'h10);
          op_adc(funct6 == 'h12);
        end
        'h11, 'h13: begin
          forms(1, 1, funct6 == 'h11);
          op_madc(funct6 == 'h13);
        end
        'h17: op_merge();
        'h18, 'h19, 'h1c, 'h1d: begin
          forms(1, 1, 1);
          op_cmp();
        end
        'h1a, 'h1b: begin
          forms(1, 1, 0);
          op_cmp();
        end
        'h1e, 'h1f: begin
          forms(0, 1, 1);
          op_cmp();
        end
        'h2c, 'h2d, 'h2e, 'h2f: op_narrow();
        'h30, 'h31: begin
          forms(1, 0, 0);
          op_ired();
        end
        default: ill = 1;
      endcase
    endfunction

    function void do_opm();
      case (funct6)
        'h00, 'h01, 'h02, 'h03, 'h04, 'h05, 'h06, 'h07: begin
          forms(1, 0, 0);
          op_ired();
        end
        'h08, 'h09, 'h0a, 'h0b, 'h20, 'h21, 'h22, 'h23, 'h24, 'h25, 'h26, 'h27: begin
          op_bin(64 + funct6, 0);
        end
        'h0e, 'h0f: begin
          forms(0, 1, 0);
          op_slide1(funct6 == 'h0e, op1);
        end
        'h10: op_xunary();
        'h12: op_ext();
        'h14: op_munary();
        'h17: begin
          forms(1, 0, 0);
          op_compress();
        end
        'h18, 'h19, 'h1a, 'h1b, 'h1c, 'h1d, 'h1e, 'h1f: begin
          forms(1, 0, 0);
          op_mlogic();
        end
        'h29, 'h2b, 'h2d, 'h2f: op_imacc();
        'h30, 'h31, 'h32, 'h33, 'h34, 'h35, 'h36, 'h37, 'h38, 'h3a, 'h3b, 'h3c, 'h3d, 'h3f: begin
          op_iwiden();
        end
        'h3e: begin
          forms(0, 1, 0);
          op_iwiden();
        end
        default: ill = 1;
      endcase
    endfunction

    // Single-width integer

    function void op_bin(int key, bit uimm);
      logic [63:0] b;
      logic [63:0] res;
      bit sat;
      need_vtype();
      chk_group(vd, lmul_log);
      chk_group(vs2, lmul_log);
      if (is_vv()) chk_group(vs1, lmul_log);
      chk_v0(vd, lmul_log);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        if (active(i)) begin
          b   = is_vv() ? rd_el(vs1, i, sew_b) : xop(uimm);
          res = alu(key, rd_el(vs2, i, sew_b), b, sew_b, sat);
          r.vxsat |= sat;
          wr_el(vd, i, sew_b, res);
        end
      end
    endfunction

    function void op_imacc();
      logic [63:0] a;
      logic [63:0] b;
      logic [63:0] d;
      logic [63:0] res;
      forms(1, 1, 0);
      need_vtype();
      chk_group(vd, lmul_log);
      chk_group(vs2, lmul_log);
      if (is_vv()) chk_group(vs1, lmul_log);
      chk_v0(vd, lmul_log);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        if (active(i)) begin
          a = rd_el(vs2, i, sew_b);
          b = is_vv() ? rd_el(vs1, i, sew_b) : op1;
          d = rd_el(vd, i, sew_b);
          case (funct6)
            'h29: res = b * d + a;
            'h2b: res = a - b * d;
            'h2d: res = b * a + d;
            default: res = d - b * a;
          endcase
          wr_el(vd, i, sew_b, res);
        end
      end
    endfunction

    function void op_adc(bit sub);
      logic [63:0] a;
      logic [63:0] b;
      logic [63:0] c;
      need_vtype();
      if (vm) ill = 1;
      chk_group(vd, lmul_log);
      chk_group(vs2, lmul_log);
      if (is_vv()) chk_group(vs1, lmul_log);
      chk_v0(vd, lmul_log);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        a = rd_el(vs2, i, sew_b);
        b = is_vv() ? rd_el(vs1, i, sew_b) : xop(0);
        c = 64'(rd_bit(0, i));
        wr_el(vd, i, sew_b, sub ? a - b - c : a + b + c);
      end
    endfunction

    function void op_madc(bit sub);
      logic signed [129:0] a;
      logic signed [129:0] b;
      logic signed [129:0] t;
      bit c;
      need_vtype();
      chk_group(vs2, lmul_log);
      if (is_vv()) chk_group(vs1, lmul_log);
      chk_ovl(vd, 0, 0, vs2, lmul_log, 3 + sew_log);
      if (is_vv()) chk_ovl(vd, 0, 0, vs1, lmul_log, 3 + sew_log);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        a = wu(rd_el(vs2, i, sew_b), sew_b);
        b = wu(is_vv() ? rd_el(vs1, i, sew_b) : xop(0), sew_b);
        c = vm ? 1'b0 : rd_bit(0, i);
        if (sub) begin
          t = a - b - 130'(c);
          wr_bit(vd, i, t < 0);
        end else begin
          t = a + b + 130'(c);
          wr_bit(vd, i, t[8*sew_b]);
        end
      end
    endfunction

    function void op_merge();
      logic [63:0] b;
      forms(1, 1, 1);
      need_vtype();
      if (vm && vs2 != 0) ill = 1;
      chk_group(vd, lmul_log);
      if (!vm) chk_group(vs2, lmul_log);
      if (is_vv()) chk_group(vs1, lmul_log);
      chk_v0(vd, lmul_log);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        b = is_vv() ? rd_el(vs1, i, sew_b) : xop(0);
        if (!vm && !rd_bit(0, i)) b = rd_el(vs2, i, sew_b);
        wr_el(vd, i, sew_b, b);
      end
    endfunction

    function void op_cmp();
      logic [63:0] b;
      need_vtype();
      chk_group(vs2, lmul_log);
      if (is_vv()) chk_group(vs1, lmul_log);
      chk_ovl(vd, 0, 0, vs2, lmul_log, 3 + sew_log);
      if (is_vv()) chk_ovl(vd, 0, 0, vs1, lmul_log, 3 + sew_log);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        if (active(i)) begin
          b = is_vv() ? rd_el(vs1, i, sew_b) : xop(0);
          wr_bit(vd, i, icmp(funct6, rd_el(vs2, i, sew_b), b, sew_b));
        end
      end
    endfunction

    // Narrowing shifts and clips
    function void op_narrow();
      logic [63:0] b;
      logic signed [129:0] a;
      logic signed [129:0] t;
      logic [63:0] res;
      int sh;
      bit sat;
      forms(1, 1, 1);
      need_vtype();
      if (sew_log == 3) ill = 1;
      chk_group(vd, lmul_log);
      chk_group(vs2, lmul_log + 1);
      if (is_vv()) chk_group(vs1, lmul_log);
      if (ill) return;
      chk_ovl(vd, lmul_log, 3 + sew_log, vs2, lmul_log + 1, 4 + sew_log);
      if (is_vv()) chk_src_eew(vs2, lmul_log + 1, 4 + sew_log, vs1, lmul_log, 3 + sew_log);
      chk_v0(vd, lmul_log);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        if (active(i)) begin
          b  = is_vv() ? rd_el(vs1, i, sew_b) : xop(1);
          sh = int'(b[6:0]) & (16 * sew_b - 1);
          if (funct6 == 'h2c || funct6 == 'h2e) a = wu(rd_el(vs2, i, 2 * sew_b), 2 * sew_b);
          else a = ws(rd_el(vs2, i, 2 * sew_b), 2 * sew_b);
          sat = 0;
          case (funct6)
            'h2c, 'h2d: begin
              t   = a >>> sh;
              res = t[63:0];
            end
            'h2e: res = clamp_u(rnd(a, sh), 8 * sew_b, sat);
            default: res = clamp_s(rnd(a, sh), 8 * sew_b, sat);
          endcase
          r.vxsat |= sat;
          wr_el(vd, i, sew_b, res);
        end
      end
    endfunction

    // Widening add, subtract, multiply and multiply-add
    function void op_iwiden();
      bit wide2;
      logic [63:0] a;
      logic [63:0] b;
      logic signed [129:0] x;
      logic signed [129:0] y;
      logic signed [129:0] t;
      int weeb;
      forms(1, 1, 0);
      wide2 = funct6 >= 'h34 && funct6 <= 'h37;
      weeb  = 2 * sew_b;
      need_vtype();
      if (sew_log == 3) ill = 1;
      chk_group(vd, lmul_log + 1);
      chk_group(vs2, wide2 ? lmul_log + 1 : lmul_log);
      if (is_vv()) chk_group(vs1, lmul_log);
      if (ill) return;
      if (!wide2) chk_ovl(vd, lmul_log + 1, 4 + sew_log, vs2, lmul_log, 3 + sew_log);
      if (is_vv()) chk_ovl(vd, lmul_log + 1, 4 + sew_log, vs1, lmul_log, 3 + sew_log);
      // The wide vs2 of the .w forms and the wide vd that vwmacc reads
      if (wide2 && is_vv()) chk_src_eew(vs2, lmul_log + 1, 4 + sew_log, vs1, lmul_log, 3 + sew_log);
      if (funct6 >= 'h3c) begin
        chk_src_eew(vd, lmul_log + 1, 4 + sew_log, vs2, lmul_log, 3 + sew_log);
        if (is_vv()) chk_src_eew(vd, lmul_log + 1, 4 + sew_log, vs1, lmul_log, 3 + sew_log);
      end
      chk_v0(vd, lmul_log + 1);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        if (active(i)) begin
          a = rd_el(vs2, i, wide2 ? weeb : sew_b);
          b = is_vv() ? rd_el(vs1, i, sew_b) : op1;
          case (funct6)
            'h30: t = wu(a, sew_b) + wu(b, sew_b);
            'h31: t = ws(a, sew_b) + ws(b, sew_b);
            'h32: t = wu(a, sew_b) - wu(b, sew_b);
            'h33: t = ws(a, sew_b) - ws(b, sew_b);
            'h34: t = wu(a, weeb) + wu(b, sew_b);
            'h35: t = wu(a, weeb) + ws(b, sew_b);
            'h36: t = wu(a, weeb) - wu(b, sew_b);
            'h37: t = wu(a, weeb) - ws(b, sew_b);
            'h38: t = wu(a, sew_b) * wu(b, sew_b);
            'h3a: t = ws(a, sew_b) * wu(b, sew_b);
            'h3b: t = ws(a, sew_b) * ws(b, sew_b);
            default: begin
              case (funct6)
                'h3c: begin
                  x = wu(b, sew_b);
                  y = wu(a, sew_b);
                end
                'h3d: begin
                  x = ws(b, sew_b);
                  y = ws(a, sew_b);
                end
                'h3e: begin
                  x = wu(b, sew_b);
                  y = ws(a, sew_b);
                end
                default: begin
                  x = ws(b, sew_b);
                  y = wu(a, sew_b);
                end
              endcase
              t = x * y + wu(rd_el(vd, i, weeb), weeb);
            end
          endcase
          wr_el(vd, i, weeb, t[63:0]);
        end
      end
    endfunction

    // vzext and vsext
    function void op_ext();
      int frac;
      int src_log;
      logic [63:0] a;
      forms(1, 0, 0);
      need_vtype();
      case (vs1)
        2, 3: frac = 3;
        4, 5: frac = 2;
        6, 7: frac = 1;
        default: ill = 1;
      endcase
      if (ill) return;
      src_log = sew_log - frac;
      if (src_log < 0) ill = 1;
      chk_group(vd, lmul_log);
      chk_group(vs2, lmul_log - frac);
      if (ill) return;
      chk_ovl(vd, lmul_log, 3 + sew_log, vs2, lmul_log - frac, 3 + src_log);
      chk_v0(vd, lmul_log);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        if (active(i)) begin
          a = rd_el(vs2, i, 1 << src_log);
          wr_el(vd, i, sew_b, vs1[0] ? sx(a, 1 << src_log) : zx(a, 1 << src_log));
        end
      end
    endfunction

    // Integer reductions
    function void op_ired();
      bit widen;
      int aeb;
      logic [63:0] acc;
      logic [63:0] e;
      bit sat;
      widen = funct3 == F_IVV;
      aeb   = widen ? 2 * sew_b : sew_b;
      need_vtype();
      if (vstart != 0) ill = 1;
      if (widen && sew_log == 3) ill = 1;
      chk_group(vs2, lmul_log);
      chk_v0_src(vs1);
      if (widen) chk_src_eew(vs1, 0, 4 + sew_log, vs2, lmul_log, 3 + sew_log);
      if (ill) return;
      if (vl == 0) return;
      acc = rd_el(vs1, 0, aeb);
      for (int i = 0; i < vl; i++) begin
        if (active(i)) begin
          e = rd_el(vs2, i, sew_b);
          if (widen) begin
            acc = acc + ((funct6 == 'h31) ? sx(e, sew_b) : e);
          end else begin
            case (funct6)
              'h00: acc = acc + e;
              'h01: acc = acc & e;
              'h02: acc = acc | e;
              'h03: acc = acc ^ e;
              'h04: acc = alu(K_MINU, acc, e, sew_b, sat);
              'h05: acc = alu(K_MIN, acc, e, sew_b, sat);
              'h06: acc = alu(K_MAXU, acc, e, sew_b, sat);
              default: acc = alu(K_MAX, acc, e, sew_b, sat);
            endcase
          end
        end
      end
      wr_el(vd, 0, aeb, acc);
    endfunction

    // Permutation

    function void op_slide(bit up, logic [63:0] offset);
      longint unsigned src;
      need_vtype();
      chk_group(vd, lmul_log);
      chk_group(vs2, lmul_log);
      if (up) chk_no_ovl(vd, lmul_log, vs2, lmul_log);
      chk_v0(vd, lmul_log);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        if (active(i)) begin
          if (up) begin
            if (longint'(i) >= offset) wr_el(vd, i, sew_b, rd_el(vs2, i - int'(offset), sew_b));
          end else begin
            src = longint'(i) + offset;
            if (offset < longint'(vlmax) && src < longint'(vlmax)) begin
              wr_el(vd, i, sew_b, rd_el(vs2, int'(src), sew_b));
            end else begin
              wr_el(vd, i, sew_b, 64'd0);
            end
          end
        end
      end
    endfunction

    function void op_slide1(bit up, logic [63:0] scalar);
      need_vtype();
      chk_group(vd, lmul_log);
      chk_group(vs2, lmul_log);
      if (up) chk_no_ovl(vd, lmul_log, vs2, lmul_log);
      chk_v0(vd, lmul_log);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        if (active(i)) begin
          if (up) wr_el(vd, i, sew_b, (i == 0) ? scalar : rd_el(vs2, i - 1, sew_b));
          else wr_el(vd, i, sew_b, (i == vl - 1) ? scalar : rd_el(vs2, i + 1, sew_b));
        end
      end
    endfunction

    function void op_gather(bit ei16);
      int idx_log;
      int idx_emul;
      logic [63:0] idx;
      need_vtype();
      idx_log  = ei16 ? 1 : sew_log;
      idx_emul = ei16 ? 1 - sew_log + lmul_log : lmul_log;
      chk_group(vd, lmul_log);
      chk_group(vs2, lmul_log);
      if (is_vv()) chk_group(vs1, idx_emul);
      if (is_vv()) chk_src_eew(vs1, idx_emul, 3 + idx_log, vs2, lmul_log, 3 + sew_log);
      if (ill) return;
      chk_no_ovl(vd, lmul_log, vs2, lmul_log);
      if (is_vv()) chk_no_ovl(vd, lmul_log, vs1, idx_emul);
      chk_v0(vd, lmul_log);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        if (active(i)) begin
          idx = is_vv() ? rd_el(vs1, i, 1 << idx_log) : xop(1);
          if (idx < 64'(vlmax)) wr_el(vd, i, sew_b, rd_el(vs2, int'(idx), sew_b));
          else wr_el(vd, i, sew_b, 64'd0);
        end
      end
    endfunction

    function void op_compress();
      int j;
      need_vtype();
      if (!vm || vstart != 0) ill = 1;
      chk_group(vd, lmul_log);
      chk_group(vs2, lmul_log);
      if (ill) return;
      chk_no_ovl(vd, lmul_log, vs2, lmul_log);
      chk_no_ovl(vd, lmul_log, vs1, 0);
      chk_src_eew(vs1, 0, 0, vs2, lmul_log, 3 + sew_log);
      if (ill) return;
      j = 0;
      for (int i = 0; i < vl; i++) begin
        if (rd_bit(vs1, i)) begin
          wr_el(vd, j, sew_b, rd_el(vs2, i, sew_b));
          j++;
        end
      end
    endfunction

    // Whole-register move, which runs with vill set
    function void op_mvnr();
      int nr;
      int eb;
      int evl;
      nr = vs1 + 1;
      if (!(nr == 1 || nr == 2 || nr == 4 || nr == 8) || !vm) ill = 1;
      if (vd % nr != 0 || vs2 % nr != 0) ill = 1;
      if (ill) return;
      eb  = vill ? 1 : sew_b;
      evl = nr * BV_REF_VLENB / eb;
      for (int i = vstart; i < evl; i++) wr_el(vd, i, eb, rd_el(vs2, i, eb));
    endfunction

    // Mask instructions

    function void op_mlogic();
      bit a;
      bit b;
      bit res;
      need_vtype();
      if (!vm) ill = 1;
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        a = rd_bit(vs2, i);
        b = rd_bit(vs1, i);
        case (funct6)
          'h18: res = a & !b;
          'h19: res = a & b;
          'h1a: res = a | b;
          'h1b: res = a ^ b;
          'h1c: res = a | !b;
          'h1d: res = !(a & b);
          'h1e: res = !(a | b);
          default: res = !(a ^ b);
        endcase
        wr_bit(vd, i, res);
      end
    endfunction

    // vmv.x.s, vcpop.m, vfirst.m, vmv.s.x
    function void op_xunary();
      int count;
      int first;
      need_vtype();
      if (funct3 == F_MVX) begin
        if (vs2 != 0 || !vm) ill = 1;
        if (ill) return;
        if (vstart < vl) wr_el(vd, 0, sew_b, op1);
        return;
      end
      case (vs1)
        'h00: begin
          if (!vm) ill = 1;
          if (ill) return;
          r.has_result = 1;
          r.result = sx(rd_el(vs2, 0, sew_b), sew_b);
        end
        'h10, 'h11: begin
          if (vstart != 0) ill = 1;
          if (ill) return;
          count = 0;
          first = -1;
          for (int i = 0; i < vl; i++) begin
            if (active(i) && rd_bit(vs2, i)) begin
              if (first < 0) first = i;
              count++;
            end
          end
          r.has_result = 1;
          r.result = (vs1 == 'h10) ? 64'(count) : 64'(longint'(first));
        end
        default: ill = 1;
      endcase
    endfunction

    // vmsbf, vmsof, vmsif, viota, vid
    function void op_munary();
      bit found;
      bit b;
      int count;
      forms(1, 0, 0);
      need_vtype();
      case (vs1)
        'h01, 'h02, 'h03: begin
          if (vstart != 0) ill = 1;
          chk_no_ovl(vd, 0, vs2, 0);
          chk_v0(vd, 0);
          if (ill) return;
          found = 0;
          for (int i = 0; i < vl; i++) begin
            if (active(i)) begin
              b = rd_bit(vs2, i);
              case (vs1)
                'h01: wr_bit(vd, i, !found && !b);
                'h02: wr_bit(vd, i, !found && b);
                default: wr_bit(vd, i, !found);
              endcase
              found |= b;
            end
          end
        end
        'h10: begin
          if (vstart != 0) ill = 1;
          chk_group(vd, lmul_log);
          if (ill) return;
          chk_no_ovl(vd, lmul_log, vs2, 0);
          chk_v0(vd, lmul_log);
          if (ill) return;
          count = 0;
          for (int i = 0; i < vl; i++) begin
            if (active(i)) begin
              wr_el(vd, i, sew_b, 64'(count));
              if (rd_bit(vs2, i)) count++;
            end
          end
        end
        'h11: begin
          if (vs2 != 0) ill = 1;
          chk_group(vd, lmul_log);
          chk_v0(vd, lmul_log);
          if (ill) return;
          for (int i = vstart; i < vl; i++) begin
            if (active(i)) wr_el(vd, i, sew_b, 64'(i));
          end
        end
        default: ill = 1;
      endcase
    endfunction

    // Floating point

    static function logic [63:0] fneg(int fmt, logic [63:0] v);
      return v ^ (64'h1 << ((8 << fmt) - 1));
    endfunction

    function logic [63:0] fscalar(int fmt);
      return bv_fp_nanbox_unbox(2'(fmt), op1);
    endfunction

    // Legal FP element widths and a defined rounding mode
    function void need_fp(int eew_log);
      need_vtype();
      if (!fp_ok(eew_log)) ill = 1;
      if (rm > BV_RM_RMM) ill = 1;
    endfunction

    function logic [63:0] fwiden(int fmt, logic [63:0] v);
      logic [ 4:0] fl;
      logic [63:0] res;
      res = bv_fp_cvt_f_f(2'(fmt), 2'(fmt + 1), v, rm, fl);
      r.fflags |= fl;
      return res;
    endfunction

    function void do_opf();
      case (funct6)
        'h00, 'h02, 'h04, 'h06, 'h08, 'h09, 'h0a, 'h20, 'h24: begin
          forms(1, 1, 0);
          op_fbin();
        end
        'h21, 'h27: begin
          forms(0, 1, 0);
          op_fbin();
        end
        'h01, 'h03, 'h05, 'h07, 'h31, 'h33: begin
          forms(1, 0, 0);
          op_fred();
        end
        'h0e, 'h0f: begin
          forms(0, 1, 0);
          need_fp(sew_log);
          if (ill) return;
          op_slide1(funct6 == 'h0e, fscalar(sew_log));
        end
        'h10: op_fmove();
        'h12: op_fcvt();
        'h13: op_funary1();
        'h17: op_fmerge();
        'h18, 'h19, 'h1b, 'h1c: begin
          forms(1, 1, 0);
          op_fcmp();
        end
        'h1d, 'h1f: begin
          forms(0, 1, 0);
          op_fcmp();
        end
        'h28, 'h29, 'h2a, 'h2b, 'h2c, 'h2d, 'h2e, 'h2f: begin
          forms(1, 1, 0);
          op_ffma();
        end
        'h30, 'h32, 'h34, 'h36, 'h38, 'h3c, 'h3d, 'h3e, 'h3f: begin
          forms(1, 1, 0);
          op_fwiden();
        end
        default: ill = 1;
      endcase
    endfunction

    function logic [63:0] fbin(int f6, int fmt, logic [63:0] a, logic [63:0] b);
      logic [ 4:0] fl;
      logic [63:0] res;
      logic [ 1:0] f;
      f  = 2'(fmt);
      fl = '0;
      case (f6)
        'h00: res = bv_fp_add(f, a, b, rm, fl);
        'h02: res = bv_fp_sub(f, a, b, rm, fl);
        'h27: res = bv_fp_sub(f, b, a, rm, fl);
        'h04: res = bv_fp_min(f, a, b, fl);
        'h06: res = bv_fp_max(f, a, b, fl);
        'h08: res = bv_fp_sgnj(f, a, b);
        'h09: res = bv_fp_sgnjn(f, a, b);
        'h0a: res = bv_fp_sgnjx(f, a, b);
        'h20: res = bv_fp_div(f, a, b, rm, fl);
        'h21: res = bv_fp_div(f, b, a, rm, fl);
        default: res = bv_fp_mul(f, a, b, rm, fl);
      endcase
      r.fflags |= fl;
      return res;
    endfunction

    function void op_fbin();
      logic [63:0] b;
      need_fp(sew_log);
      chk_group(vd, lmul_log);
      chk_group(vs2, lmul_log);
      if (is_vv()) chk_group(vs1, lmul_log);
      chk_v0(vd, lmul_log);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        if (active(i)) begin
          b = is_vv() ? rd_el(vs1, i, sew_b) : fscalar(sew_log);
          wr_el(vd, i, sew_b, fbin(funct6, sew_log, rd_el(vs2, i, sew_b), b));
        end
      end
    endfunction

    // Multiply-add with vd as addend (macc forms) or multiplicand (madd forms)
    function logic [63:0] ffma(int f6, int fmt, logic [63:0] a, logic [63:0] b, logic [63:0] d);
      logic [ 4:0] fl;
      logic [63:0] res;
      logic [ 1:0] f;
      f = 2'(fmt);
      case (f6 & 'h0f)
        'h08: res = bv_fp_fma(f, b, d, a, rm, fl);
        'h09: res = bv_fp_fma(f, fneg(fmt, b), d, fneg(fmt, a), rm, fl);
        'h0a: res = bv_fp_fma(f, b, d, fneg(fmt, a), rm, fl);
        'h0b: res = bv_fp_fma(f, fneg(fmt, b), d, a, rm, fl);
        'h0c: res = bv_fp_fma(f, b, a, d, rm, fl);
        'h0d: res = bv_fp_fma(f, fneg(fmt, b), a, fneg(fmt, d), rm, fl);
        'h0e: res = bv_fp_fma(f, b, a, fneg(fmt, d), rm, fl);
        default: res = bv_fp_fma(f, fneg(fmt, b), a, d, rm, fl);
      endcase
      r.fflags |= fl;
      return res;
    endfunction

    function void op_ffma();
      logic [63:0] b;
      need_fp(sew_log);
      chk_group(vd, lmul_log);
      chk_group(vs2, lmul_log);
      if (is_vv()) chk_group(vs1, lmul_log);
      chk_v0(vd, lmul_log);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        if (active(i)) begin
          b = is_vv() ? rd_el(vs1, i, sew_b) : fscalar(sew_log);
          wr_el(vd, i, sew_b, ffma(funct6, sew_log, rd_el(vs2, i, sew_b), b, rd_el(vd, i, sew_b)));
        end
      end
    endfunction

    function void op_fwiden();
      bit wide2;
      int weeb;
      logic [63:0] a;
      logic [63:0] b;
      logic [63:0] res;
      wide2 = funct6 == 'h34 || funct6 == 'h36;
      weeb  = 2 * sew_b;
      need_fp(sew_log);
      if (!fp_ok(sew_log + 1)) ill = 1;
      chk_group(vd, lmul_log + 1);
      chk_group(vs2, wide2 ? lmul_log + 1 : lmul_log);
      if (is_vv()) chk_group(vs1, lmul_log);
      if (ill) return;
      if (!wide2) chk_ovl(vd, lmul_log + 1, 4 + sew_log, vs2, lmul_log, 3 + sew_log);
      if (is_vv()) chk_ovl(vd, lmul_log + 1, 4 + sew_log, vs1, lmul_log, 3 + sew_log);
      // The wide vs2 of the .w forms and the wide vd that vfwmacc reads
      if (wide2 && is_vv()) chk_src_eew(vs2, lmul_log + 1, 4 + sew_log, vs1, lmul_log, 3 + sew_log);
      if (funct6 >= 'h3c) begin
        chk_src_eew(vd, lmul_log + 1, 4 + sew_log, vs2, lmul_log, 3 + sew_log);
        if (is_vv()) chk_src_eew(vd, lmul_log + 1, 4 + sew_log, vs1, lmul_log, 3 + sew_log);
      end
      chk_v0(vd, lmul_log + 1);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        if (active(i)) begin
          a = wide2 ? rd_el(vs2, i, weeb) : fwiden(sew_log, rd_el(vs2, i, sew_b));
          b = fwiden(sew_log, is_vv() ? rd_el(vs1, i, sew_b) : fscalar(sew_log));
          case (funct6)
            'h30, 'h34: res = fbin('h00, sew_log + 1, a, b);
            'h32, 'h36: res = fbin('h02, sew_log + 1, a, b);
            'h38: res = fbin('h24, sew_log + 1, a, b);
            default: res = ffma(funct6, sew_log + 1, a, b, rd_el(vd, i, weeb));
          endcase
          wr_el(vd, i, weeb, res);
        end
      end
    endfunction

    function void op_fcmp();
      logic [63:0] a;
      logic [63:0] b;
      logic [4:0] fl;
      logic [1:0] f;
      bit res;
      need_fp(sew_log);
      chk_group(vs2, lmul_log);
      if (is_vv()) chk_group(vs1, lmul_log);
      chk_ovl(vd, 0, 0, vs2, lmul_log, 3 + sew_log);
      if (is_vv()) chk_ovl(vd, 0, 0, vs1, lmul_log, 3 + sew_log);
      if (ill) return;
      f = 2'(sew_log);
      for (int i = vstart; i < vl; i++) begin
        if (active(i)) begin
          a = rd_el(vs2, i, sew_b);
          b = is_vv() ? rd_el(vs1, i, sew_b) : fscalar(sew_log);
          case (funct6)
            'h18: res = bv_fp_eq(f, a, b, fl);
            'h19: res = bv_fp_le(f, a, b, fl);
            'h1b: res = bv_fp_lt(f, a, b, fl);
            'h1c: res = !bv_fp_eq(f, a, b, fl);
            'h1d: res = bv_fp_lt(f, b, a, fl);
            default: res = bv_fp_le(f, b, a, fl);
          endcase
          r.fflags |= fl;
          wr_bit(vd, i, res);
        end
      end
    endfunction

    // vfmerge.vfm and vfmv.v.f
    function void op_fmerge();
      forms(0, 1, 0);
      need_fp(sew_log);
      if (vm && vs2 != 0) ill = 1;
      chk_group(vd, lmul_log);
      if (!vm) chk_group(vs2, lmul_log);
      chk_v0(vd, lmul_log);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        if (vm || rd_bit(0, i)) wr_el(vd, i, sew_b, fscalar(sew_log));
        else wr_el(vd, i, sew_b, rd_el(vs2, i, sew_b));
      end
    endfunction

    // vfmv.f.s and vfmv.s.f
    function void op_fmove();
      need_fp(sew_log);
      if (!vm) ill = 1;
      if (funct3 == F_FVV) begin
        if (vs1 != 0) ill = 1;
        if (ill) return;
        r.has_result = 1;
        r.result = bv_fp_nanbox(2'(sew_log), rd_el(vs2, 0, sew_b));
      end else begin
        if (vs2 != 0) ill = 1;
        if (ill) return;
        if (vstart < vl) wr_el(vd, 0, sew_b, fscalar(sew_log));
      end
    endfunction

    // vfsqrt.v and vfclass.v; vfrsqrt7.v and vfrec7.v are not implemented
    function void op_funary1();
      logic [63:0] res;
      logic [ 4:0] fl;
      forms(1, 0, 0);
      need_fp(sew_log);
      if (vs1 != 'h00 && vs1 != 'h10) ill = 1;
      chk_group(vd, lmul_log);
      chk_group(vs2, lmul_log);
      chk_v0(vd, lmul_log);
      if (ill) return;
      for (int i = vstart; i < vl; i++) begin
        if (active(i)) begin
          fl = '0;
          if (vs1 == 'h10) res = 64'(bv_fp_class(2'(sew_log), rd_el(vs2, i, sew_b)));
          else res = bv_fp_sqrt(2'(sew_log), rd_el(vs2, i, sew_b), rm, fl);
          r.fflags |= fl;
          wr_el(vd, i, sew_b, res);
        end
      end
    endfunction

    // Conversions. Kind 0 single-width, 1 widening, 2 narrowing.
    function void op_fcvt();
      int kind;
      int op;
      int src_eb;
      int dst_eb;
      int fp_log;
      logic [2:0] crm;
      logic [63:0] a;
      logic [63:0] res;
      logic [4:0] fl;

      forms(1, 0, 0);
      kind = vs1 >> 3;
      op   = vs1 & 7;
      if (kind > 2) ill = 1;
      if (kind == 0 && (op == 4 || op == 5)) ill = 1;
      if (kind == 1 && op == 5) ill = 1;
      if (ill) return;
      need_vtype();
      if (rm > BV_RM_RMM) ill = 1;

      // Element widths and the FP format that must be built
      src_eb = (kind == 2) ? 2 * sew_b : sew_b;
      dst_eb = (kind == 1) ? 2 * sew_b : sew_b;
      if (kind != 0 && sew_log == 3) ill = 1;
      case (op)
        0, 1, 6, 7: fp_log = (kind == 2) ? sew_log + 1 : sew_log;
        2, 3: fp_log = (kind == 1) ? sew_log + 1 : sew_log;
        default: fp_log = sew_log;
      endcase
      if (!fp_ok(fp_log)) ill = 1;
      if ((op == 4 || op == 5) && !(fp_ok(sew_log) && fp_ok(sew_log + 1))) ill = 1;
      // Trimmed builds drop 64-bit and 16-bit integer conversion widths with FP64 and FP16
      if (kind != 0 && (op == 0 || op == 1 || op == 6 || op == 7) && dst_eb > 1 &&
          !fp_ok($clog2(dst_eb)))
        ill = 1;
      if (kind != 0 && (op == 2 || op == 3) && src_eb > 1 && !fp_ok($clog2(src_eb))) ill = 1;

      case (kind)
        1: begin
          chk_group(vd, lmul_log + 1);
          chk_group(vs2, lmul_log);
          if (ill) return;
          chk_ovl(vd, lmul_log + 1, 4 + sew_log, vs2, lmul_log, 3 + sew_log);
          chk_v0(vd, lmul_log + 1);
        end
        2: begin
          chk_group(vd, lmul_log);
          chk_group(vs2, lmul_log + 1);
          if (ill) return;
          chk_ovl(vd, lmul_log, 3 + sew_log, vs2, lmul_log + 1, 4 + sew_log);
          chk_v0(vd, lmul_log);
        end
        default: begin
          chk_group(vd, lmul_log);
          chk_group(vs2, lmul_log);
          chk_v0(vd, lmul_log);
        end
      endcase
      if (ill) return;

      crm = (op == 6 || op == 7) ? BV_RM_RTZ : rm;
      for (int i = vstart; i < vl; i++) begin
        if (active(i)) begin
          a  = rd_el(vs2, i, src_eb);
          fl = '0;
          case (op)
            0, 1, 6, 7: begin
              res = bv_fp_cvt_x_f(2'(fp_log), 2'($clog2(dst_eb)), op[0], a, crm, fl);
            end
            2, 3: begin
              res = bv_fp_cvt_f_x(2'(fp_log), 2'($clog2(src_eb)), op[0], a, crm, fl);
            end
            4: begin
              res = bv_fp_cvt_f_f(2'($clog2(src_eb)), 2'($clog2(dst_eb)), a, crm, fl);
            end
            default: res = bv_fp_cvt_f_f_rod(2'($clog2(src_eb)), 2'($clog2(dst_eb)), a, fl);
          endcase
          r.fflags |= fl;
          wr_el(vd, i, dst_eb, res);
        end
      end
    endfunction

    // FP reductions
    function void op_fred();
      bit widen;
      int acc_log;
      int aeb;
      logic [63:0] acc;
      logic [63:0] e;
      widen = funct6 >= 'h30;
      acc_log = widen ? sew_log + 1 : sew_log;
      aeb = 1 << acc_log;
      need_fp(sew_log);
      if (widen && !fp_ok(sew_log + 1)) ill = 1;
      if (vstart != 0) ill = 1;
      chk_group(vs2, lmul_log);
      chk_v0_src(vs1);
      if (widen) chk_src_eew(vs1, 0, 4 + sew_log, vs2, lmul_log, 3 + sew_log);
      if (ill) return;
      if (vl == 0) return;
      if (funct6 == 'h01 || funct6 == 'h31) begin
        fred_tree(widen, acc_log);
        return;
      end
      acc = rd_el(vs1, 0, aeb);
      for (int i = 0; i < vl; i++) begin
        if (active(i)) begin
          e = rd_el(vs2, i, sew_b);
          if (widen) e = fwiden(sew_log, e);
          case (funct6)
            'h05: acc = fbin('h04, acc_log, acc, e);
            'h07: acc = fbin('h06, acc_log, acc, e);
            default: acc = fbin('h00, acc_log, acc, e);
          endcase
        end
      end
      wr_el(vd, 0, aeb, acc);
    endfunction

    // Unordered FP sum in the fixed pairwise tree over element positions
    function void fred_tree(bit widen, int acc_log);
      logic [63:0] node[$];
      bit full[$];
      logic [63:0] next_node[$];
      bit next_full[$];
      logic [63:0] e;
      int aeb;

      aeb = 1 << acc_log;
      for (int i = 0; i < vl; i++) begin
        full.push_back(active(i));
        e = rd_el(vs2, i, sew_b);
        if (active(i) && widen) e = fwiden(sew_log, e);
        node.push_back(e);
      end
      while (node.size() > 1) begin
        next_node.delete();
        next_full.delete();
        for (int j = 0; j < node.size(); j += 2) begin
          if (j + 1 >= node.size() || !full[j+1]) begin
            next_node.push_back(node[j]);
            next_full.push_back(full[j]);
          end else if (!full[j]) begin
            next_node.push_back(node[j+1]);
            next_full.push_back(1'b1);
          end else begin
            next_node.push_back(fbin('h00, acc_log, node[j], node[j+1]));
            next_full.push_back(1'b1);
          end
        end
        node = next_node;
        full = next_full;
      end
      if (full[0]) wr_el(vd, 0, aeb, fbin('h00, acc_log, rd_el(vs1, 0, aeb), node[0]));
      else wr_el(vd, 0, aeb, rd_el(vs1, 0, aeb));
    endfunction

    // custom-2: vftrv4, vfdot4, vfdot4bf
    function void do_custom();
      if (!vm || BV_HAS_DOT == 0) ill = 1;
      need_vtype();
      if (ill) return;
      if (funct6 == 0 && funct3 == 1) op_vftrv4();
      else if (funct6 == 1 && (funct3 == 1 || funct3 == 2)) op_vfdot4();
      else ill = 1;
    endfunction

    function logic [127:0] rd_quad(int rg, int k, int eb);
      logic [127:0] v;
      logic [ 63:0] e;
      v = '0;
      for (int i = 0; i < 4; i++) begin
        e = rd_el(rg, 4 * k + i, eb);
        for (int b = 0; b < eb; b++) v[8*(i*eb+b)+:8] = e[8*b+:8];
      end
      return v;
    endfunction

    // The matrix is taken from the old register file, so vs1 inside vs2 is harmless
    function void op_vftrv4();
      logic [127:0] vertex;
      logic [127:0] row;
      logic [  4:0] fl;
      if (sew_log != 2 || vl % 4 != 0 || vstart % 4 != 0) ill = 1;
      chk_group(vd, lmul_log);
      chk_group(vs2, lmul_log);
      if (overlap(vd, nregs(lmul_log), vs1, 1)) ill = 1;
      if (ill) return;
      for (int k = vstart / 4; k < vl / 4; k++) begin
        vertex = rd_quad(vs2, k, 4);
        for (int m = 0; m < 4; m++) begin
          row = rd_quad(vs1, m, 4);
          wr_el(vd, 4 * k + m, 4, 64'(bv_fp_dot4_fp32(BV_DOT_FP32, row, vertex, fl)));
          r.fflags |= fl;
        end
      end
    endfunction

    function void op_vfdot4();
      logic [1:0] src;
      int src_emul;
      int dst_emul;
      logic [4:0] fl;
      if (funct3 == 2) begin
        src = BV_DOT_BF16;
        if (sew_log != 1 || BV_HAS_FP16 == 0) ill = 1;
      end else begin
        src = (sew_log == 1) ? BV_DOT_FP16 : BV_DOT_FP32;
        if (sew_log != 2 && !(sew_log == 1 && BV_HAS_FP16 != 0)) ill = 1;
      end
      src_emul = lmul_log + 2;
      dst_emul = lmul_log + 2 - sew_log;
      chk_group(vs2, src_emul);
      chk_group(vs1, src_emul);
      chk_group(vd, dst_emul);
      if (ill) return;
      chk_no_ovl(vd, dst_emul, vs2, src_emul);
      chk_no_ovl(vd, dst_emul, vs1, src_emul);
      if (ill) return;
      for (int k = vstart; k < vl; k++) begin
        wr_el(vd, k, 4, 64'(bv_fp_dot4_fp32(src, rd_quad(vs2, k, sew_b), rd_quad(vs1, k, sew_b), fl
              )));
        r.fflags |= fl;
      end
    endfunction

  endclass

endpackage
