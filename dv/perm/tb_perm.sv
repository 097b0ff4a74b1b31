// bv_perm testbench: random instructions against an element-level model, with a
// behavioural register file and a sequencer permission model
module tb_perm;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "tb_perm_model.svh"

  localparam int TEST_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Device under test
  logic seq_perm_valid;
  logic perm_ready;
  logic [BV_UOP_W-1:0] seq_alu_uop;
  logic [3:0] seq_alu_tag;
  logic [16*64-1:0] seq_rd_ok;
  logic [16*64-1:0] seq_wr_ok;
  logic [2:0] perm_rd_valid;
  logic [2:0] perm_rd_mask_en;
  logic [3*6-1:0] perm_rd_slice;
  logic [3*4-1:0] perm_rd_tag;
  logic [3*9-1:0] perm_rd_mask_idx;
  logic [2:0] vrf_rd_grant;
  logic [2:0] vrf_rd_valid;
  logic [3*256-1:0] vrf_rd_data;
  logic [3*32-1:0] vrf_rd_mask;
  logic perm_wr_valid;
  logic [5:0] perm_wr_slice;
  logic [3:0] perm_wr_tag;
  logic [255:0] perm_wr_data;
  logic [31:0] perm_wr_be;
  logic vrf_wr_grant;
  logic perm_rdb_valid;
  logic [3:0] perm_rdb_tag;
  logic [63:0] perm_rdb_slices;
  logic perm_wrb_valid;
  logic [3:0] perm_wrb_tag;
  logic [63:0] perm_wrb_slices;
  logic perm_cmp_valid;
  logic [3:0] perm_cmp_tag;
  logic [4:0] perm_cmp_fflags;
  logic perm_xres_valid;
  logic [63:0] perm_xres_data;

  bv_perm u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_perm_valid(seq_perm_valid),
      .perm_ready(perm_ready),
      .seq_alu_uop(seq_alu_uop),
      .seq_alu_tag(seq_alu_tag),
      .seq_rd_ok(seq_rd_ok),
      .seq_wr_ok(seq_wr_ok),
      .perm_rd_valid(perm_rd_valid),
      .perm_rd_mask_en(perm_rd_mask_en),
      .perm_rd_slice(perm_rd_slice),
      .perm_rd_tag(perm_rd_tag),
      .perm_rd_mask_idx(perm_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .perm_wr_valid(perm_wr_valid),
      .perm_wr_slice(perm_wr_slice),
      .perm_wr_tag(perm_wr_tag),
      .perm_wr_data(perm_wr_data),
      .perm_wr_be(perm_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .perm_rdb_valid(perm_rdb_valid),
      .perm_rdb_tag(perm_rdb_tag),
      .perm_rdb_slices(perm_rdb_slices),
      .perm_wrb_valid(perm_wrb_valid),
      .perm_wrb_tag(perm_wrb_tag),
      .perm_wrb_slices(perm_wrb_slices),
      .perm_cmp_valid(perm_cmp_valid),
      .perm_cmp_tag(perm_cmp_tag),
      .perm_cmp_fflags(perm_cmp_fflags),
      .perm_xres_valid(perm_xres_valid),
      .perm_xres_data(perm_xres_data)
  );

  // Test state
  string test_name;
  int passed = 0;
  int failed = 0;
  int errors;
  int cycle = 0;
  int grant_pct = 100;
  int perm_delay_max = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Register file model
  logic [255:0] vrf[64];
  vreg_t ref_regs[32];
  logic [2:0] rd_en_q;
  logic wr_en_q;
  logic [2:0] rd_s1_valid;
  logic [2:0] rd_s2_valid;
  logic [255:0] rd_s1_data[3];
  logic [255:0] rd_s2_data[3];
  logic [31:0] rd_s1_mask[3];
  logic [31:0] rd_s2_mask[3];

  assign vrf_rd_grant = perm_rd_valid & rd_en_q;
  assign vrf_wr_grant = perm_wr_valid & wr_en_q;

  always_comb begin
    for (int q = 0; q < 3; q++) begin
      vrf_rd_valid[q] = rd_s2_valid[q];
      vrf_rd_data[q*256+:256] = rd_s2_data[q];
      vrf_rd_mask[q*32+:32] = rd_s2_mask[q];
    end
  end

  always @(posedge clk) begin
    for (int q = 0; q < 3; q++) begin
      rd_en_q[q] <= ($urandom_range(99) < grant_pct);
      // The register file is reset with the unit, so reads in flight are dropped
      rd_s1_valid[q] <= rst_n && vrf_rd_grant[q];
      rd_s2_valid[q] <= rst_n && rd_s1_valid[q];
      rd_s2_data[q] <= rd_s1_data[q];
      rd_s2_mask[q] <= rd_s1_mask[q];
      if (vrf_rd_grant[q]) begin
        automatic int idx = perm_rd_mask_idx[q*9+:9];
        automatic logic [511:0] v0 = {vrf[1], vrf[0]};
        rd_s1_data[q] <= vrf[perm_rd_slice[q*6+:6]];
        rd_s1_mask[q] <= perm_rd_mask_en[q] ? 32'(v0 >> idx) : 32'hx;
      end
    end
    wr_en_q <= ($urandom_range(99) < grant_pct);
    if (vrf_wr_grant && $test$plusargs("trace")) begin
      $display("%0d write slice %0d be %h data %h", cycle, perm_wr_slice, perm_wr_be, perm_wr_data);
    end
    if (vrf_wr_grant) begin
      for (int b = 0; b < 32; b++) begin
        if (perm_wr_be[b]) vrf[perm_wr_slice][b*8+:8] <= perm_wr_data[b*8+:8];
      end
    end
  end

  // Sequencer model: pending sets, permissions one cycle late, tags in order
  logic live[16];
  logic [63:0] rdset[16];
  logic [63:0] wrset[16];
  logic [63:0] rdpend[16];
  logic [63:0] wrpend[16];
  int release_at[16];
  logic [3:0] head_tag;
  logic [3:0] next_tag;
  int launched;
  int completed;
  logic [63:0] xres_expect[$];
  logic [4:0] flags_expect[$];

  always @(posedge clk) begin
    for (int t = 0; t < 16; t++) begin
      automatic logic [63:0] older_wr = '0;
      automatic logic [63:0] older_any = '0;
      for (int k = 0; k < 16; k++) begin
        automatic logic [3:0] u = head_tag + 4'(k);
        if (u == 4'(t)) break;
        if (live[u]) begin
          older_wr |= wrpend[u];
          older_any |= wrpend[u] | rdpend[u];
        end
      end
      if (live[t] && cycle >= release_at[t]) begin
        seq_rd_ok[t*64+:64] <= rdset[t] & ~older_wr;
        seq_wr_ok[t*64+:64] <= wrset[t] & ~older_any;
      end else begin
        seq_rd_ok[t*64+:64] <= '0;
        seq_wr_ok[t*64+:64] <= '0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (perm_rdb_valid) begin
        if (!live[perm_rdb_tag] || (perm_rdb_slices & ~rdset[perm_rdb_tag]) != 0) begin
          $display("ERROR %s: read broadcast of tag %0d outside its read set", test_name,
                   perm_rdb_tag);
          errors++;
        end
        rdpend[perm_rdb_tag] &= ~perm_rdb_slices;
      end
      if (perm_wrb_valid) begin
        if (!live[perm_wrb_tag] || (perm_wrb_slices & ~wrset[perm_wrb_tag]) != 0) begin
          $display("ERROR %s: write broadcast of tag %0d outside its write set", test_name,
                   perm_wrb_tag);
          errors++;
        end
        wrpend[perm_wrb_tag] &= ~perm_wrb_slices;
      end
      if (vrf_wr_grant && !wrset[perm_wr_tag][perm_wr_slice]) begin
        $display("ERROR %s: write of slice %0d outside the write set", test_name, perm_wr_slice);
        errors++;
      end
      if (perm_cmp_valid) begin
        if (!live[perm_cmp_tag]) begin
          $display("ERROR %s: completion of dead tag %0d", test_name, perm_cmp_tag);
          errors++;
        end
        if (flags_expect.size() == 0) begin
          $display("ERROR %s: completion without a launch", test_name);
          errors++;
        end else begin
          automatic logic [4:0] f = flags_expect.pop_front();
          if (perm_cmp_fflags !== f) begin
            $display("ERROR %s: flags %b, expected %b", test_name, perm_cmp_fflags, f);
            errors++;
          end
        end
        live[perm_cmp_tag] = 1'b0;
        completed++;
        while (head_tag != next_tag && !live[head_tag]) head_tag = head_tag + 4'd1;
      end
      if (perm_xres_valid) begin
        if (xres_expect.size() == 0) begin
          $display("ERROR %s: unexpected scalar result %h", test_name, perm_xres_data);
          errors++;
        end else begin
          automatic logic [63:0] e = xres_expect.pop_front();
          if (e !== perm_xres_data) begin
            $display("ERROR %s: scalar result %h, expected %h", test_name, perm_xres_data, e);
            errors++;
          end
        end
      end
    end
  end

  // Slice sets
  function automatic logic [63:0] slice_range(input int reg_num, input int first_byte,
                                              input int last_byte);
    logic [63:0] s = '0;
    for (int a = 2 * reg_num + first_byte / 32; a <= 2 * reg_num + last_byte / 32; a++) s[a] = 1'b1;
    return s;
  endfunction

  function automatic logic [63:0] mask_range(input int reg_num, input int first, input int last);
    return slice_range(reg_num, first / 8, last / 8);
  endfunction

  // Micro-op of one instruction: returns 0 when the instruction does no work
  function automatic logic build_uop(input perm_insn_t in, output logic [BV_UOP_W-1:0] uop,
                                     output logic [63:0] rs, output logic [63:0] ws);
    /*verilator no_inline_task*/
    int   ew = 1 << in.sew;
    logic xd = 1'b0;
    logic vd_rd = 1'b0;
    logic vd_wr = 1'b1;
    logic vs1_en = 1'b0;
    logic vs2_en = 1'b1;
    int   uvl = in.vl;
    int   uvstart = in.vstart;
    rs = '0;
    ws = '0;
    case (in.op)
      BV_PERM_MANDN, BV_PERM_MAND, BV_PERM_MOR, BV_PERM_MXOR, BV_PERM_MORN, BV_PERM_MNAND,
      BV_PERM_MNOR, BV_PERM_MXNOR: begin
        vs1_en = 1'b1;
        vd_rd = 1'b1;
        rs = mask_range(in.vs1, in.vstart, in.vl - 1) | mask_range(in.vs2, in.vstart, in.vl - 1) |
            mask_range(in.vd, in.vstart, in.vl - 1);
        ws = mask_range(in.vd, in.vstart, in.vl - 1);
      end
      BV_PERM_MSBF, BV_PERM_MSIF, BV_PERM_MSOF: begin
        vd_rd = 1'b1;
        rs = mask_range(in.vs2, 0, in.vl - 1) | mask_range(in.vd, 0, in.vl - 1);
        ws = mask_range(in.vd, 0, in.vl - 1);
      end
      BV_PERM_CPOP, BV_PERM_FIRST: begin
        vd_wr = 1'b0;
        xd = 1'b1;
        rs = mask_range(in.vs2, 0, in.vl - 1);
      end
      BV_PERM_IOTA: begin
        rs = mask_range(in.vs2, 0, in.vl - 1);
        ws = slice_range(in.vd, 0, in.vl * ew - 1);
      end
      BV_PERM_ID: begin
        vs2_en = 1'b0;
        ws = slice_range(in.vd, in.vstart * ew, in.vl * ew - 1);
      end
      BV_PERM_MV_X_S, BV_PERM_FMV_F_S: begin
        vd_wr = 1'b0;
        xd = 1'b1;
        uvl = 1;
        uvstart = 0;
        rs = slice_range(in.vs2, 0, 0);
      end
      BV_PERM_MV_S_X, BV_PERM_FMV_S_F: begin
        vs2_en = 1'b0;
        if (in.vstart >= in.vl) return 1'b0;
        uvl = 1;
        uvstart = 0;
        ws = slice_range(in.vd, 0, 0);
      end
      BV_PERM_SLIDEUP, BV_PERM_SLIDEDOWN, BV_PERM_SLIDE1UP, BV_PERM_SLIDE1DOWN,
      BV_PERM_FSLIDE1UP, BV_PERM_FSLIDE1DOWN: begin
        if (in.vstart >= in.vl) return 1'b0;
        case (in.op)
          BV_PERM_SLIDEDOWN: rs = slice_range(in.vs2, 0, vlmax_of(in) * ew - 1);
          BV_PERM_SLIDE1DOWN, BV_PERM_FSLIDE1DOWN:
          rs = slice_range(in.vs2, in.vstart * ew, in.vl * ew - 1);
          default: rs = slice_range(in.vs2, 0, in.vl * ew - 1);
        endcase
        ws = slice_range(in.vd, in.vstart * ew, in.vl * ew - 1);
      end
      BV_PERM_COMPRESS: begin
        vs1_en = 1'b1;
        rs = mask_range(in.vs1, 0, in.vl - 1) | slice_range(in.vs2, 0, in.vl * ew - 1);
        ws = slice_range(in.vd, 0, in.vl * ew - 1);
      end
      BV_PERM_RGATHER, BV_PERM_RGATHEREI16: begin
        if (in.vstart >= in.vl) return 1'b0;
        vs1_en = !in.vx;
        rs = slice_range(in.vs2, 0, vlmax_of(in) * ew - 1);
        if (in.op == BV_PERM_RGATHEREI16) rs |= slice_range(in.vs1, in.vstart * 2, in.vl * 2 - 1);
        else if (!in.vx) rs |= slice_range(in.vs1, in.vstart * ew, in.vl * ew - 1);
        ws = slice_range(in.vd, in.vstart * ew, in.vl * ew - 1);
      end
      default: begin
        vs1_en = 1'b1;
        rs = slice_range(in.vs1, 0, 0) | slice_range(in.vs2, 0, in.vl * ew - 1);
        ws = slice_range(in.vd, 0, 0);
      end
    endcase
    if (!in.vm) rs |= mask_range(0, uvstart, uvl - 1);
    uop = '0;
    uop[BV_UOP_UNIT_LSB+:BV_UNIT_W] = BV_UNIT_PERM;
    uop[BV_UOP_OP_LSB+:BV_UOP_OP_W] = in.op;
    uop[BV_UOP_SEW_LSB+:BV_SEW_W] = in.sew;
    uop[BV_UOP_LMUL_LSB+:BV_LMUL_W] = 3'(in.lmul_log);
    uop[BV_UOP_VD_LSB+:5] = 5'(in.vd);
    uop[BV_UOP_VS1_LSB+:5] = 5'(in.vs1);
    uop[BV_UOP_VS2_LSB+:5] = 5'(in.vs2);
    uop[BV_UOP_VM_BIT] = in.vm;
    uop[BV_UOP_VD_WIDE_BIT] = (in.op == BV_PERM_WREDSUMU) || (in.op == BV_PERM_WREDSUM) ||
        (in.op == BV_PERM_FWREDOSUM) || (in.op == BV_PERM_FWREDUSUM);
    uop[BV_UOP_FRM_LSB+:BV_RM_W] = in.frm;
    uop[BV_UOP_VS1_EN_BIT] = vs1_en;
    uop[BV_UOP_VS2_EN_BIT] = vs2_en;
    uop[BV_UOP_VD_RD_BIT] = vd_rd;
    uop[BV_UOP_VD_WR_BIT] = vd_wr;
    uop[BV_UOP_SCALAR_EN_BIT] = (in.op == BV_PERM_MV_S_X) || (in.op == BV_PERM_FMV_S_F) ||
        (in.op <= BV_PERM_FSLIDE1DOWN) || in.vx;
    uop[BV_UOP_XD_BIT] = xd;
    uop[BV_UOP_VL_LSB+:BV_VL_W] = 10'(uvl);
    uop[BV_UOP_VSTART_LSB+:BV_VSTART_W] = 9'(uvstart);
    uop[BV_UOP_SCALAR_LSB+:64] = in.scalar;
    uop[BV_UOP_RDSET_LSB+:64] = rs;
    uop[BV_UOP_WRSET_LSB+:64] = ws;
    return 1'b1;
  endfunction

  // Launch in program order; the model runs at launch
  task automatic launch(input perm_insn_t in);
    logic [BV_UOP_W-1:0] uop;
    logic [63:0] rs;
    logic [63:0] ws;
    logic [63:0] x;
    logic [4:0] fflags;
    int gap;
    if (!build_uop(in, uop, rs, ws)) return;
    if ($test$plusargs("trace")) begin
      $display("%0d launch op %0d sew %0d lmul %0d vd %0d vs1 %0d vs2 %0d vm %b vl %0d vstart %0d",
               cycle, in.op, in.sew, in.lmul, in.vd, in.vs1, in.vs2, in.vm, in.vl, in.vstart);
    end
    if ($test$plusargs("trace")) begin
      $display("  vs1 %h vs2 %h frm %0d", ref_regs[in.vs1][63:0], ref_regs[in.vs2][255:0], in.frm);
    end
    fflags = '0;
    x = model_exec(ref_regs, in, fflags);
    if (uop[BV_UOP_XD_BIT]) xres_expect.push_back(x);
    flags_expect.push_back(fflags);
    while (live[next_tag]) @(posedge clk);
    live[next_tag] = 1'b1;
    rdset[next_tag] = rs;
    wrset[next_tag] = ws;
    rdpend[next_tag] = rs;
    wrpend[next_tag] = ws;
    release_at[next_tag] = cycle + $urandom_range(perm_delay_max);
    @(negedge clk);
    seq_alu_uop = uop;
    seq_alu_tag = next_tag;
    seq_perm_valid = 1'b1;
    while (!perm_ready) @(negedge clk);
    @(negedge clk);
    seq_perm_valid = 1'b0;
    next_tag = next_tag + 4'd1;
    launched++;
    gap = $urandom_range(3) == 0 ? $urandom_range(6) : 0;
    repeat (gap) @(posedge clk);
  endtask

  // Random instruction of one class
  function automatic perm_insn_t random_insn(input logic [5:0] op);
    /*verilator no_inline_task*/
    perm_insn_t in;
    int vlmax;
    int lmul_log;
    in.op  = op;
    in.sew = 2'($urandom_range(3));
    if (op == BV_PERM_WREDSUMU || op == BV_PERM_WREDSUM) in.sew = 2'($urandom_range(2));
    if (op == BV_PERM_FMV_F_S || op == BV_PERM_FMV_S_F) in.sew = 2'($urandom_range(3, 1));
    lmul_log = $urandom_range(3);
    in.lmul = 1 << lmul_log;
    in.lmul_log = lmul_log;
    vlmax = in.lmul * 64 / (1 << in.sew);
    case ($urandom_range(
        4
    ))
      0: in.vl = vlmax;
      1: in.vl = 1;
      default: in.vl = $urandom_range(vlmax, 1);
    endcase
    in.vm = ($urandom_range(1) == 0);
    in.vstart = 0;
    in.frm = 3'($urandom_range(4));
    in.vx = 1'b0;
    in.scalar = {$urandom, $urandom};
    if ($urandom_range(3) == 0) in.scalar = {32'hffff_ffff, $urandom};
    if ($urandom_range(3) == 0) in.scalar = {48'hffff_ffff_ffff, 16'($urandom)};
    in.vd  = $urandom_range(31);
    in.vs1 = $urandom_range(31);
    in.vs2 = $urandom_range(31);
    case (op)
      BV_PERM_MANDN, BV_PERM_MAND, BV_PERM_MOR, BV_PERM_MXOR, BV_PERM_MORN, BV_PERM_MNAND,
      BV_PERM_MNOR, BV_PERM_MXNOR: begin
        in.vl = $urandom_range(512, 1);
        if ($urandom_range(3) == 0) in.vl = 512;
        in.vstart = ($urandom_range(1) == 0) ? 0 : $urandom_range(in.vl - 1);
        in.vm = 1'b1;
      end
      BV_PERM_MSBF, BV_PERM_MSIF, BV_PERM_MSOF: begin
        in.vl = $urandom_range(512, 1);
        while (in.vd == in.vs2 || (!in.vm && in.vd == 0)) in.vd = $urandom_range(31);
      end
      BV_PERM_CPOP, BV_PERM_FIRST: begin
        in.vl = $urandom_range(512, 1);
        if ($urandom_range(3) == 0) in.vl = 512;
      end
      BV_PERM_IOTA: begin
        in.vd = $urandom_range(31 / in.lmul) * in.lmul;
        while ((in.vs2 >= in.vd && in.vs2 < in.vd + in.lmul) || (!in.vm && in.vd == 0)) begin
          in.vd  = $urandom_range(31 / in.lmul) * in.lmul;
          in.vs2 = $urandom_range(31);
        end
      end
      BV_PERM_ID: begin
        in.vd = $urandom_range(31 / in.lmul) * in.lmul;
        while (!in.vm && in.vd == 0) in.vd = $urandom_range(31 / in.lmul) * in.lmul;
        in.vstart = ($urandom_range(1) == 0) ? 0 : $urandom_range(in.vl - 1);
      end
      BV_PERM_MV_X_S, BV_PERM_FMV_F_S: begin
        in.vm = 1'b1;
        in.vstart = $urandom_range(3);
      end
      BV_PERM_MV_S_X, BV_PERM_FMV_S_F: begin
        in.vm = 1'b1;
        in.vstart = ($urandom_range(3) == 0) ? $urandom_range(in.vl + 1) : 0;
      end
      BV_PERM_SLIDEUP, BV_PERM_SLIDEDOWN, BV_PERM_SLIDE1UP, BV_PERM_SLIDE1DOWN,
      BV_PERM_FSLIDE1UP, BV_PERM_FSLIDE1DOWN: begin
        if (op == BV_PERM_FSLIDE1UP || op == BV_PERM_FSLIDE1DOWN) begin
          in.sew = 2'($urandom_range(3, 1));
        end
        // Fractional LMUL now and then, with SEW <= LMUL x ELEN
        if ($urandom_range(3) == 0 && in.sew != 2'd3) begin
          in.lmul_log = -$urandom_range(3 - in.sew, 1);
          in.lmul = 1;
        end else begin
          in.lmul_log = $urandom_range(3);
          in.lmul = 1 << in.lmul_log;
        end
        vlmax = vlmax_of(in);
        case ($urandom_range(4))
          0: in.vl = vlmax;
          1: in.vl = 1;
          default: in.vl = $urandom_range(vlmax, 1);
        endcase
        in.vstart = ($urandom_range(2) == 0) ? $urandom_range(in.vl) : 0;
        if (op == BV_PERM_SLIDEUP || op == BV_PERM_SLIDEDOWN) begin
          case ($urandom_range(5))
            0: in.scalar = {$urandom, $urandom};
            1: in.scalar = 64'(vlmax + $urandom_range(2)) - 64'd1;
            2: in.scalar = 64'($urandom_range(31));
            default: in.scalar = 64'($urandom_range(vlmax));
          endcase
        end
        in.vd  = $urandom_range(31 / in.lmul) * in.lmul;
        in.vs2 = $urandom_range(31 / in.lmul) * in.lmul;
        while ((!in.vm && in.vd == 0) || ((op == BV_PERM_SLIDEUP || op == BV_PERM_SLIDE1UP ||
                op == BV_PERM_FSLIDE1UP) && in.vd == in.vs2)) begin
          in.vd  = $urandom_range(31 / in.lmul) * in.lmul;
          in.vs2 = $urandom_range(31 / in.lmul) * in.lmul;
        end
      end
      BV_PERM_FREDOSUM, BV_PERM_FREDUSUM, BV_PERM_FREDMIN, BV_PERM_FREDMAX, BV_PERM_FWREDOSUM,
      BV_PERM_FWREDUSUM: begin
        if (op == BV_PERM_FWREDOSUM || op == BV_PERM_FWREDUSUM) in.sew = 2'($urandom_range(2, 1));
        else in.sew = 2'($urandom_range(3, 1));
        vlmax = in.lmul * 64 / (1 << in.sew);
        case ($urandom_range(4))
          0: in.vl = vlmax;
          1: in.vl = $urandom_range(3, 1);
          default: in.vl = $urandom_range(vlmax, 1);
        endcase
        in.vs2 = $urandom_range(31 / in.lmul) * in.lmul;
      end
      BV_PERM_COMPRESS: begin
        in.vm = 1'b1;
        if ($urandom_range(3) == 0 && in.sew != 2'd3) begin
          in.lmul_log = -$urandom_range(3 - in.sew, 1);
          in.lmul = 1;
        end
        vlmax = vlmax_of(in);
        case ($urandom_range(4))
          0: in.vl = vlmax;
          1: in.vl = $urandom_range(3, 1);
          default: in.vl = $urandom_range(vlmax, 1);
        endcase
        forever begin
          in.vd  = $urandom_range(31 / in.lmul) * in.lmul;
          in.vs2 = $urandom_range(31 / in.lmul) * in.lmul;
          in.vs1 = $urandom_range(31);
          if (in.vd == in.vs2) continue;
          if (in.vs1 >= in.vd && in.vs1 < in.vd + in.lmul) continue;
          break;
        end
      end
      BV_PERM_RGATHER, BV_PERM_RGATHEREI16: begin
        int idx_log;
        int idx_regs;
        if ($urandom_range(3) == 0 && in.sew != 2'd3) begin
          in.lmul_log = -$urandom_range(3 - in.sew, 1);
          in.lmul = 1;
        end else begin
          in.lmul_log = $urandom_range(3);
          in.lmul = 1 << in.lmul_log;
        end
        // The 16-bit index group must have an EMUL of at most 8
        idx_log = in.lmul_log + 1 - in.sew;
        if (op == BV_PERM_RGATHEREI16 && idx_log > 3) begin
          in.lmul_log = in.lmul_log - 1;
          in.lmul = 1 << in.lmul_log;
          idx_log = idx_log - 1;
        end
        if (op == BV_PERM_RGATHER) idx_log = in.lmul_log;
        idx_regs = (idx_log > 0) ? (1 << idx_log) : 1;
        vlmax = vlmax_of(in);
        case ($urandom_range(4))
          0: in.vl = vlmax;
          1: in.vl = 1;
          default: in.vl = $urandom_range(vlmax, 1);
        endcase
        in.vstart = ($urandom_range(3) == 0) ? $urandom_range(in.vl) : 0;
        in.vx = (op == BV_PERM_RGATHER) && ($urandom_range(2) == 0);
        case ($urandom_range(3))
          0: in.scalar = {$urandom, $urandom};
          1: in.scalar = 64'(vlmax + $urandom_range(2)) - 64'd1;
          default: in.scalar = 64'($urandom_range(vlmax - 1));
        endcase
        forever begin
          in.vd  = $urandom_range(31 / in.lmul) * in.lmul;
          in.vs2 = $urandom_range(31 / in.lmul) * in.lmul;
          in.vs1 = $urandom_range(31 / idx_regs) * idx_regs;
          if (!in.vm && in.vd == 0) continue;
          if (in.vd == in.vs2) continue;
          if (!in.vx && in.vs1 < in.vd + in.lmul && in.vd < in.vs1 + idx_regs) continue;
          break;
        end
      end
      default: begin
        in.vs2 = $urandom_range(31 / in.lmul) * in.lmul;
      end
    endcase
    return in;
  endfunction

  // Random register contents, with sparse masks now and then
  task automatic fill_registers();
    for (int a = 0; a < 64; a++) begin
      logic [255:0] v;
      for (int w = 0; w < 8; w++) v[w*32+:32] = $urandom;
      if ($urandom_range(3) == 0) begin
        logic [255:0] sparse = '0;
        for (int w = 0; w < 8; w++) sparse[w*32+:32] = $urandom & $urandom & $urandom;
        v = sparse;
      end
      if ($urandom_range(7) == 0) v = '0;
      vrf[a] = v;
    end
    for (int r = 0; r < 32; r++) ref_regs[r] = {vrf[2*r+1], vrf[2*r]};
  endtask

  // FP values of one format: mostly small normals of both signs, with zeros,
  // infinities, NaNs, tiny and huge values
  function automatic logic [63:0] fp_value(input int fmt);
    int ebits = (fmt == 1) ? 5 : (fmt == 2) ? 8 : 11;
    int mbits = (fmt == 1) ? 10 : (fmt == 2) ? 23 : 52;
    int bias = (1 << (ebits - 1)) - 1;
    logic [63:0] sign = 64'($urandom_range(1)) << (ebits + mbits);
    logic [63:0] mant = {$urandom, $urandom} & ((64'd1 << mbits) - 1);
    logic [63:0] expo;
    int pick = $urandom_range(99);
    if (pick < 10) return sign;
    if (pick < 14) return sign | (((64'd1 << ebits) - 1) << mbits);
    if (pick < 17) return (((64'd1 << ebits) - 1) << mbits) | (64'd1 << (mbits - 1)) | mant;
    if (pick < 20) return (((64'd1 << ebits) - 1) << mbits) | (mant >> 1) | 64'd1;
    if (pick < 25) return sign | (mant >> $urandom_range(mbits - 1));
    if (pick < 30) expo = 64'((1 << ebits) - 2 - $urandom_range(1));
    else expo = 64'(bias - 3 + $urandom_range(6));
    return sign | (expo << mbits) | mant;
  endfunction

  task automatic fill_fp_registers();
    for (int a = 0; a < 64; a++) begin
      for (int w = 0; w < 4; w++) begin
        int fmt = $urandom_range(3, 1);
        int width = 8 << fmt;
        logic [63:0] word = '0;
        for (int k = 0; k < (8 >> fmt); k++) begin
          word |= (fp_value(fmt) & ((width == 64) ? '1 : ((64'd1 << width) - 1))) << (k * width);
        end
        if ($urandom_range(5) == 0) word = {$urandom, $urandom};
        vrf[a][w*64+:64] = word;
      end
    end
    for (int r = 0; r < 32; r++) ref_regs[r] = {vrf[2*r+1], vrf[2*r]};
  endtask

  // Small element values of every width, so that most gather indices fall below VLMAX
  task automatic fill_index_registers();
    for (int a = 0; a < 64; a++) begin
      for (int w = 0; w < 4; w++) begin
        int fmt = $urandom_range(3);
        int width = 8 << fmt;
        logic [63:0] word = {$urandom, $urandom};
        if ($urandom_range(5) != 0 && fmt != 0) begin
          word = '0;
          for (int k = 0; k < (8 >> fmt); k++) begin
            word |= 64'($urandom_range(520)) << (k * width);
          end
        end
        vrf[a][w*64+:64] = word;
      end
    end
    for (int r = 0; r < 32; r++) ref_regs[r] = {vrf[2*r+1], vrf[2*r]};
  endtask

  task automatic start_test(input string name, input int seed);
    test_name = name;
    errors = 0;
    void'($urandom(seed));
    grant_pct = 100;
    perm_delay_max = 0;
    fill_registers();
  endtask

  // Waits for every launched micro-op, then compares the register file
  task automatic finish_test();
    int start = cycle;
    while (completed != launched && cycle - start < TEST_CYCLES) @(posedge clk);
    repeat (4) @(posedge clk);
    if (completed != launched) begin
      $display("ERROR %s: watchdog, %0d of %0d micro-ops completed", test_name, completed,
               launched);
      errors++;
    end
    if (xres_expect.size() != 0) begin
      $display("ERROR %s: %0d scalar results missing", test_name, xres_expect.size());
      errors++;
    end
    for (int r = 0; r < 32; r++) begin
      if ({vrf[2*r+1], vrf[2*r]} !== ref_regs[r]) begin
        if (errors < 8) begin
          $display("ERROR %s: v%0d = %h", test_name, r, {vrf[2*r+1], vrf[2*r]});
          $display("   expected %h", ref_regs[r]);
        end
        errors++;
      end
    end
    $display("%s: %0d micro-ops, %0d errors", test_name, launched, errors);
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL perm/%s (%0d errors)", test_name, errors);
    end
  endtask

  task automatic run_class(input string name, input int seed, input logic [5:0] ops[$],
                           input int count);
    string only;
    if ($value$plusargs("only=%s", only) && only != name) return;
    start_test(name, seed);
    if (ops[0] >= BV_PERM_FREDUSUM && ops[0] <= BV_PERM_FWREDOSUM) fill_fp_registers();
    if (ops[0] == BV_PERM_RGATHER) fill_index_registers();
    for (int n = 0; n < count; n++) begin
      launch(random_insn(ops[$urandom_range(ops.size()-1)]));
      if ($test$plusargs("serial")) begin
        while (completed != launched) @(posedge clk);
        repeat (2) @(posedge clk);
        for (int r = 0; r < 32; r++) begin
          if ({vrf[2*r+1], vrf[2*r]} !== ref_regs[r]) begin
            $display("MISMATCH v%0d\n  got %h\n  exp %h", r, {vrf[2*r+1], vrf[2*r]}, ref_regs[r]);
            $finish;
          end
        end
      end
      if (n % 3 == 2) begin
        grant_pct = 40 + $urandom_range(60);
        perm_delay_max = $urandom_range(1) ? 0 : 12;
      end
    end
    finish_test();
  endtask

  // Reset in mid-traffic, then a request in the first cycle after reset
  // The ordered and unordered FP sums with signed zeros and NaNs under every rounding
  // mode, with results also checked against the values IEEE 754 gives
  task automatic run_fp_corner();
    logic [31:0] vals[6][4] = '{
        '{32'h8000_0000, 32'h8000_0000, 32'h8000_0000, 32'h8000_0000},
        '{32'h0000_0000, 32'h8000_0000, 32'h0000_0000, 32'h8000_0000},
        '{32'h3f80_0000, 32'h7f80_0001, 32'h3f80_0000, 32'h3f80_0000},
        '{32'h3f80_0000, 32'h7fc1_2345, 32'hbf80_0000, 32'h0000_0000},
        '{32'h7f80_0001, 32'h3f80_0000, 32'h4000_0000, 32'hc000_0000},
        '{32'h3f80_0000, 32'hbf80_0000, 32'h0000_0000, 32'h8000_0000}
    };
    logic [31:0] init[6] = '{32'h8000_0000, 32'h0000_0000, 32'h0, 32'h0, 32'h0, 32'h8000_0000};
    start_test("fp_corner", 23);
    for (int c = 0; c < 6; c++) begin
      for (int w = 0; w < 8; w++) begin
        vrf[2*(8+c)][w*32+:32]  = (w < 4) ? vals[c][w] : 32'h0;
        vrf[2*(16+c)][w*32+:32] = init[c];
      end
    end
    // v0 masks off element 0 of every group of four, so the sNaN of case 4 is inactive
    vrf[0] = {64{4'b1110}};
    for (int r = 0; r < 32; r++) ref_regs[r] = {vrf[2*r+1], vrf[2*r]};
    for (int rm = 0; rm < 5; rm++) begin
      for (int c = 0; c < 6; c++) begin
        for (int k = 0; k < 2; k++) begin
          perm_insn_t in;
          in.op = (k == 0) ? BV_PERM_FREDOSUM : BV_PERM_FREDUSUM;
          in.sew = 2'd2;
          in.lmul = 1;
          in.lmul_log = 0;
          in.vd = 24 + c;
          in.vs1 = 16 + c;
          in.vs2 = 8 + c;
          in.vm = (c != 4);
          in.vl = 4;
          in.vstart = 0;
          in.scalar = '0;
          in.frm = 3'(rm);
          in.vx = 1'b0;
          launch(in);
          while (completed != launched) @(posedge clk);
          repeat (2) @(posedge clk);
          if ($test$plusargs("trace")) begin
            $display("case %0d rm %0d op %0d: %h", c, rm, in.op, vrf[2*in.vd][31:0]);
          end
          case (c)
            0: if (vrf[2*in.vd][31:0] !== 32'h8000_0000) errors++;
            1: if (vrf[2*in.vd][31:0] !== ((rm == 2) ? 32'h8000_0000 : 32'h0000_0000)) errors++;
            2, 3: if (vrf[2*in.vd][31:0] !== 32'h7fc0_0000) errors++;
            4: if (vrf[2*in.vd][31:0] !== 32'h3f80_0000) errors++;
            default: ;
          endcase
        end
      end
    end
    finish_test();
  endtask

  // Rate of the FP reductions at LMUL 8 and vl = VLMAX: cycles from launch to
  // completion, and the cycles over which the vs2 slices are read. The unordered forms
  // must take one slice a cycle, so their 16 reads may not spread over more than 18.
  int rd1_first;
  int rd1_last;
  int rd1_count;
  always @(posedge clk) begin
    if (vrf_rd_grant[1]) begin
      if (rd1_count == 0) rd1_first <= cycle;
      rd1_last  <= cycle;
      rd1_count <= rd1_count + 1;
    end
  end

  task automatic run_fred_rate();
    string only;
    logic [5:0] ops[5] = '{
        BV_PERM_FREDUSUM,
        BV_PERM_FWREDUSUM,
        BV_PERM_FREDMIN,
        BV_PERM_FREDMAX,
        BV_PERM_FREDOSUM
    };
    string names[5] = '{"vfredusum", "vfwredusum", "vfredmin", "vfredmax", "vfredosum"};
    if ($value$plusargs("only=%s", only) && only != "fred_rate") return;
    start_test("fred_rate", 24);
    fill_fp_registers();
    for (int o = 0; o < 5; o++) begin
      for (int w = 1; w <= 3; w++) begin
        perm_insn_t in;
        int start;
        int span;
        if (ops[o] == BV_PERM_FWREDUSUM && w == 3) continue;
        in.op = ops[o];
        in.sew = 2'(w);
        in.lmul = 8;
        in.lmul_log = 3;
        in.vl = 8 * 64 / (1 << w);
        in.vd = 1;
        in.vs1 = 2;
        in.vs2 = 8;
        in.vm = 1'b1;
        in.vstart = 0;
        in.scalar = '0;
        in.frm = 3'd0;
        in.vx = 1'b0;
        @(negedge clk);
        rd1_count = 0;
        start = cycle;
        launch(in);
        while (completed != launched) @(posedge clk);
        span = rd1_last - rd1_first + 1;
        $display("figure: fred_rate %s e%0d m8: %0d cycles, %0d vs2 slices read over %0d cycles",
                 names[o], 8 << w, cycle - start, rd1_count, span);
        if (ops[o] != BV_PERM_FREDOSUM && (rd1_count != 16 || span > 18)) begin
          $display("ERROR fred_rate: %s e%0d reads %0d slices over %0d cycles", names[o], 8 << w,
                   rd1_count, span);
          errors++;
        end
      end
    end
    finish_test();
  endtask

  task automatic run_reset(input int seed);
    logic [5:0] ops[$] = '{BV_PERM_REDSUM, BV_PERM_IOTA, BV_PERM_MAND, BV_PERM_CPOP};
    start_test("reset_mid_traffic", seed);
    grant_pct = 50;
    fork
      begin
        for (int n = 0; n < 6; n++) launch(random_insn(ops[$urandom_range(ops.size()-1)]));
      end
      begin
        repeat (25) @(posedge clk);
      end
    join_any
    disable fork;
    @(negedge clk);
    rst_n = 1'b0;
    seq_perm_valid = 1'b0;
    repeat (3) @(negedge clk);
    for (int t = 0; t < 16; t++) live[t] = 1'b0;
    head_tag  = next_tag;
    launched  = 0;
    completed = 0;
    xres_expect.delete();
    flags_expect.delete();
    for (int r = 0; r < 32; r++) ref_regs[r] = {vrf[2*r+1], vrf[2*r]};
    rst_n = 1'b1;
    for (int n = 0; n < 20; n++) launch(random_insn(ops[$urandom_range(ops.size()-1)]));
    finish_test();
  endtask

  initial begin
    static
    logic [5:0]
    mask_ops[$] = '{
        BV_PERM_MANDN,
        BV_PERM_MAND,
        BV_PERM_MOR,
        BV_PERM_MXOR,
        BV_PERM_MORN,
        BV_PERM_MNAND,
        BV_PERM_MNOR,
        BV_PERM_MXNOR
    };
    static logic [5:0] set_ops[$] = '{BV_PERM_MSBF, BV_PERM_MSIF, BV_PERM_MSOF};
    static logic [5:0] count_ops[$] = '{BV_PERM_CPOP, BV_PERM_FIRST};
    static logic [5:0] elem_ops[$] = '{BV_PERM_IOTA, BV_PERM_ID};
    static
    logic [5:0]
    move_ops[$] = '{BV_PERM_MV_X_S, BV_PERM_FMV_F_S, BV_PERM_MV_S_X, BV_PERM_FMV_S_F};
    static
    logic [5:0]
    red_ops[$] = '{
        BV_PERM_REDSUM,
        BV_PERM_REDAND,
        BV_PERM_REDOR,
        BV_PERM_REDXOR,
        BV_PERM_REDMINU,
        BV_PERM_REDMIN,
        BV_PERM_REDMAXU,
        BV_PERM_REDMAX,
        BV_PERM_WREDSUMU,
        BV_PERM_WREDSUM
    };
    static
    logic [5:0]
    slide_ops[$] = '{
        BV_PERM_SLIDEUP,
        BV_PERM_SLIDEDOWN,
        BV_PERM_SLIDE1UP,
        BV_PERM_SLIDE1DOWN,
        BV_PERM_FSLIDE1UP,
        BV_PERM_FSLIDE1DOWN
    };
    static
    logic [5:0]
    fred_ops[$] = '{
        BV_PERM_FREDOSUM,
        BV_PERM_FREDUSUM,
        BV_PERM_FREDMIN,
        BV_PERM_FREDMAX,
        BV_PERM_FWREDOSUM,
        BV_PERM_FWREDUSUM
    };
    static logic [5:0] gather_ops[$] = '{BV_PERM_RGATHER, BV_PERM_RGATHEREI16};
    static logic [5:0] compress_ops[$] = '{BV_PERM_COMPRESS};
    string only_name;
    logic [5:0] all_ops[$];
    logic [5:0] run_ops[$];
    string run_names[11] = '{
        "mask_logic",
        "mask_set_first",
        "cpop_first",
        "iota_id",
        "scalar_moves",
        "int_reductions",
        "slides",
        "fp_reductions",
        "gathers",
        "compress",
        "mixed"
    };
    int run_seeds[11] = '{11, 12, 13, 14, 15, 16, 19, 20, 21, 22, 17};
    int run_counts[11] = '{300, 300, 300, 300, 300, 400, 600, 500, 400, 300, 600};
    all_ops = {
      mask_ops,
      set_ops,
      count_ops,
      elem_ops,
      move_ops,
      red_ops,
      slide_ops,
      fred_ops,
      gather_ops,
      compress_ops
    };

    seq_perm_valid = 1'b0;
    seq_alu_uop = '0;
    seq_alu_tag = '0;
    for (int t = 0; t < 16; t++) begin
      live[t] = 1'b0;
      rdset[t] = '0;
      wrset[t] = '0;
      rdpend[t] = '0;
      wrpend[t] = '0;
      release_at[t] = 0;
    end
    head_tag  = '0;
    next_tag  = '0;
    launched  = 0;
    completed = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // One call site for every class, because each call of run_class is compiled apart
    for (int k = 0; k < 11; k++) begin
      case (k)
        0: run_ops = mask_ops;
        1: run_ops = set_ops;
        2: run_ops = count_ops;
        3: run_ops = elem_ops;
        4: run_ops = move_ops;
        5: run_ops = red_ops;
        6: run_ops = slide_ops;
        7: run_ops = fred_ops;
        8: run_ops = gather_ops;
        9: run_ops = compress_ops;
        default: run_ops = all_ops;
      endcase
      run_class(run_names[k], run_seeds[k], run_ops, run_counts[k]);
    end
    if (!$value$plusargs("only=%s", only_name) || only_name == "fp_corner") run_fp_corner();
    run_fred_rate();
    run_reset(18);

    $display("perm: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1);
    $finish;
  end

  // Stall monitor
  int last_cmp = 0;
  always @(posedge clk) begin
    if (perm_cmp_valid || completed == launched) last_cmp <= cycle;
    if (rst_n && cycle - last_cmp > 5000) begin
      $display("STALL %s: state %0d pre_cnt %0d %0d %0d pre_n %0d %0d %0d jd %b rd %b wr %b",
               test_name, u_dut.state, u_dut.pre_cnt[0], u_dut.pre_cnt[1], u_dut.pre_cnt[2],
               u_dut.pre_n[0], u_dut.pre_n[1], u_dut.pre_n[2], u_dut.job_done_q, perm_rd_valid,
               perm_wr_valid);
      errors++;
      last_cmp <= cycle;
    end
  end

  // Watchdog
  initial begin
    #20_000_000;
    $display("FAIL perm/watchdog");
    $display("perm: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
