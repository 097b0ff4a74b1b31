// bv_perm testbench: random instructions against an element-level model
module tb_perm;

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_uop.vh"
  `include "bv_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "tb_perm_model.svh"


  localparam int MAX_UOPS = 1024;
  localparam int TEST_CYCLES = 200000;
  localparam int VSTART_MAX = (1 << BV_VSTART_W) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // The environment leaves reset one cycle ahead of the unit, so that its first launch
  // meets the unit's first cycle out of reset
  logic env_rst_n = 1'b0;

  // Device under test
  logic seq_perm_valid;
  logic perm_ready;
  logic [BV_UOP_W-1:0] seq_alu_uop;
  logic [BV_TAG_W-1:0] seq_alu_tag;
  logic [3*BV_TAG_W-1:0] perm_rdp_tag;
  logic [3*64-1:0] seq_rdp_ok;
  logic [BV_TAG_W-1:0] perm_wrp_tag;
  logic [63:0] seq_wrp_ok;
  logic [2:0] perm_rd_valid;
  logic [2:0] perm_rd_mask_en;
  logic [3*6-1:0] perm_rd_slice;
  logic [3*BV_TAG_W-1:0] perm_rd_tag;
  logic [3*9-1:0] perm_rd_mask_idx;
  logic [2:0] vrf_rd_grant;
  logic [2:0] vrf_rd_valid;
  logic [3*256-1:0] vrf_rd_data;
  logic [3*32-1:0] vrf_rd_mask;
  logic perm_wr_valid;
  logic [5:0] perm_wr_slice;
  logic [BV_TAG_W-1:0] perm_wr_tag;
  logic [255:0] perm_wr_data;
  logic [31:0] perm_wr_be;
  logic vrf_wr_grant;
  logic perm_rdb_valid;
  logic [BV_TAG_W-1:0] perm_rdb_tag;
  logic [63:0] perm_rdb_slices;
  logic perm_wrb_valid;
  logic [BV_TAG_W-1:0] perm_wrb_tag;
  logic [63:0] perm_wrb_slices;
  logic perm_cmp_valid;
  logic [BV_TAG_W-1:0] perm_cmp_tag;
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
      .perm_rdp_tag(perm_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .perm_wrp_tag(perm_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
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

  // Register file, sequencer and launch
  bv_tb_unit_env #(
      .TAGS(BV_NUM_TAGS),
      .NRD(3),
      .STAT_W(5),
      .MAX_UOPS(MAX_UOPS),
      .UOP_W(BV_UOP_W),
      .UNIT("perm"),
      .XRES(1'b1),
      .CMP_CLEARS_WR(1'b1)
  ) u_env (
      .clk(clk),
      .rst_n(env_rst_n),
      .launch_valid(seq_perm_valid),
      .launch_ready(perm_ready),
      .launch_uop(seq_alu_uop),
      .launch_tag(seq_alu_tag),
      .rdp_tag(perm_rdp_tag),
      .seq_rdp_ok(seq_rdp_ok),
      .wrp_tag(perm_wrp_tag),
      .seq_wrp_ok(seq_wrp_ok),
      .rd_valid(perm_rd_valid),
      .rd_mask_en(perm_rd_mask_en),
      .rd_slice(perm_rd_slice),
      .rd_tag(perm_rd_tag),
      .rd_mask_idx(perm_rd_mask_idx),
      .vrf_rd_grant(vrf_rd_grant),
      .vrf_rd_valid(vrf_rd_valid),
      .vrf_rd_data(vrf_rd_data),
      .vrf_rd_mask(vrf_rd_mask),
      .wr_valid(perm_wr_valid),
      .wr_slice(perm_wr_slice),
      .wr_tag(perm_wr_tag),
      .wr_data(perm_wr_data),
      .wr_be(perm_wr_be),
      .vrf_wr_grant(vrf_wr_grant),
      .rdb_valid(perm_rdb_valid),
      .rdb_tag(perm_rdb_tag),
      .rdb_slices(perm_rdb_slices),
      .wrb_valid(perm_wrb_valid),
      .wrb_tag(perm_wrb_tag),
      .wrb_slices(perm_wrb_slices),
      .cmp_valid(perm_cmp_valid),
      .cmp_tag(perm_cmp_tag),
      .cmp_stat(perm_cmp_fflags),
      .xres_valid(perm_xres_valid),
      .xres_data(perm_xres_data)
  );

  // Test state
  string test_name;
  int test_id = 0;
  int passed = 0;
  int failed = 0;
  int errors;
  longint checks = 0;
  int cycle;
  int test_start;
  int noops;
  int wr_withheld;
  int earlier_uops;
  vreg_t ref_regs[32];
  perm_insn_t insns[$];

  assign cycle = u_env.cycle;

  function automatic void error(string text);
    $display("ERROR %s: %s", test_name, text);
    errors++;
  endfunction

  // Reset edges: quiet outputs in reset, and whether a request met the unit's first
  // cycle after reset
  logic rst_n_q = 1'b1;
  int   first_cycle_requests = 0;
  int   launch_cycle;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n && !rst_n_q) begin
      checks++;
      if (perm_ready || perm_rd_valid != 0 || perm_wr_valid || perm_rdb_valid || perm_wrb_valid ||
          perm_cmp_valid || perm_xres_valid) begin
        error("output active in reset");
      end
    end
    if (rst_n && !rst_n_q && seq_perm_valid) first_cycle_requests++;
    if (seq_perm_valid && perm_ready) launch_cycle <= cycle;
    if (rst_n && perm_wr_valid && !vrf_wr_grant) wr_withheld++;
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
    // The dispatcher answers vl = 0 and vstart >= vl itself, except for vmv.x.s and vfmv.f.s
    if (in.op != BV_PERM_MV_X_S && in.op != BV_PERM_FMV_F_S && in.vstart >= in.vl) return 1'b0;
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
        uvl = 1;
        uvstart = 0;
        ws = slice_range(in.vd, 0, 0);
      end
      BV_PERM_SLIDEUP, BV_PERM_SLIDEDOWN, BV_PERM_SLIDE1UP, BV_PERM_SLIDE1DOWN,
      BV_PERM_FSLIDE1UP, BV_PERM_FSLIDE1DOWN: begin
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

  function automatic string insn_text(input perm_insn_t in);
    return $sformatf(
        "op %0d sew %0d lmul %0d vd %0d vs1 %0d vs2 %0d vm %b vl %0d vstart %0d scalar %h frm %0d",
        in.op,
        in.sew,
        in.lmul_log,
        in.vd,
        in.vs1,
        in.vs2,
        in.vm,
        in.vl,
        in.vstart,
        in.scalar,
        in.frm
    );
  endfunction

  // Micro-op and model result of one instruction; returns 0 when the dispatcher answers
  // the instruction alone
  function automatic logic prepare(input perm_insn_t in, ref vreg_t regs[32],
                                   output logic [BV_UOP_W-1:0] uop, output logic [63:0] rs,
                                   output logic [63:0] ws, output logic [63:0] x,
                                   output logic [4:0] fflags, output string text);
    /*verilator no_inline_task*/
    if (!build_uop(in, uop, rs, ws)) return 1'b0;
    text = insn_text(in);
    if ($test$plusargs("trace")) begin
      $display("push: %s", text);
      $display("  vs1 %h vs2 %h", regs[in.vs1][63:0], regs[in.vs2][255:0]);
    end
    fflags = '0;
    x = model_exec(regs, in, fflags);
    return 1'b1;
  endfunction

  // Appends one instruction to the running group. The model runs here, in program
  // order. An instruction that the dispatcher answers alone sends nothing.
  function automatic void push(input perm_insn_t in);
    logic [BV_UOP_W-1:0] uop;
    logic [63:0] rs;
    logic [63:0] ws;
    logic [63:0] x;
    logic [4:0] fflags;
    string text;
    int u;
    u = u_env.n_uops;
    if (u >= MAX_UOPS) begin
      error("too many micro-ops for one group");
      return;
    end
    if (!prepare(in, ref_regs, uop, rs, ws, x, fflags, text)) begin
      noops++;
      return;
    end
    u_env.uops[u] = uop;
    u_env.uop_rdset[u] = rs;
    u_env.uop_wrset[u] = ws;
    u_env.uop_stat[u] = fflags;
    u_env.uop_xd[u] = uop[BV_UOP_XD_BIT];
    u_env.uop_xres[u] = x;
    u_env.uop_text[u] = text;
    u_env.n_uops = u + 1;
  endfunction

  // Random instruction of one class
  function automatic perm_insn_t random_insn(input logic [5:0] op, input bit wide);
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
        case ($urandom_range(
            4
        ))
          0: in.vl = vlmax;
          1: in.vl = 1;
          default: in.vl = $urandom_range(vlmax, 1);
        endcase
        in.vstart = ($urandom_range(2) == 0) ? $urandom_range(in.vl) : 0;
        if (op == BV_PERM_SLIDEUP || op == BV_PERM_SLIDEDOWN) begin
          case ($urandom_range(
              5
          ))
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
        case ($urandom_range(
            4
        ))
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
        case ($urandom_range(
            4
        ))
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
        case ($urandom_range(
            4
        ))
          0: in.vl = vlmax;
          1: in.vl = 1;
          default: in.vl = $urandom_range(vlmax, 1);
        endcase
        in.vstart = ($urandom_range(3) == 0) ? $urandom_range(in.vl) : 0;
        in.vx = (op == BV_PERM_RGATHER) && ($urandom_range(2) == 0);
        case ($urandom_range(
            3
        ))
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
    if (wide) begin
      // vl = 0 for every operation, and vstart at, below and past vl wherever RVV 1.0
      // allows a nonzero vstart
      if ($urandom_range(7) == 0) in.vl = 0;
      case (op)
        BV_PERM_MANDN, BV_PERM_MAND, BV_PERM_MOR, BV_PERM_MXOR, BV_PERM_MORN, BV_PERM_MNAND,
        BV_PERM_MNOR, BV_PERM_MXNOR, BV_PERM_ID, BV_PERM_MV_X_S, BV_PERM_FMV_F_S, BV_PERM_MV_S_X,
        BV_PERM_FMV_S_F, BV_PERM_SLIDEUP, BV_PERM_SLIDEDOWN, BV_PERM_SLIDE1UP, BV_PERM_SLIDE1DOWN,
        BV_PERM_FSLIDE1UP, BV_PERM_FSLIDE1DOWN, BV_PERM_RGATHER, BV_PERM_RGATHEREI16: begin
          case ($urandom_range(
              9
          ))
            0, 1, 2: in.vstart = 0;
            3, 4: in.vstart = (in.vl > 1) ? $urandom_range(in.vl - 1) : 0;
            5: in.vstart = (in.vl > 0) ? in.vl - 1 : 0;
            6, 7: in.vstart = in.vl;
            default:
            in.vstart = (in.vl < VSTART_MAX) ? $urandom_range(VSTART_MAX, in.vl + 1) : in.vl;
          endcase
        end
        default: in.vstart = 0;
      endcase
    end
    return in;
  endfunction

  // Register images are built out of line, because every inlined copy of these loops
  // is unrolled into the initial process
  logic [255:0] vrf_image[64];

  // Random register contents, with sparse masks now and then
  function automatic void fill_registers(ref logic [255:0] image[64]);
    /*verilator no_inline_task*/
    for (int a = 0; a < 64; a++) begin
      logic [255:0] v;
      for (int w = 0; w < 8; w++) v[w*32+:32] = $urandom;
      if ($urandom_range(3) == 0) begin
        logic [255:0] sparse = '0;
        for (int w = 0; w < 8; w++) sparse[w*32+:32] = $urandom & $urandom & $urandom;
        v = sparse;
      end
      if ($urandom_range(7) == 0) v = '0;
      image[a] = v;
    end
  endfunction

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

  function automatic void fill_fp_registers(ref logic [255:0] image[64]);
    /*verilator no_inline_task*/
    for (int a = 0; a < 64; a++) begin
      for (int w = 0; w < 4; w++) begin
        int fmt = $urandom_range(3, 1);
        int width = 8 << fmt;
        logic [63:0] word = '0;
        for (int k = 0; k < (8 >> fmt); k++) begin
          word |= (fp_value(fmt) & ((width == 64) ? '1 : ((64'd1 << width) - 1))) << (k * width);
        end
        if ($urandom_range(5) == 0) word = {$urandom, $urandom};
        image[a][w*64+:64] = word;
      end
    end
  endfunction

  // Small element values of every width, so that most gather indices fall below VLMAX
  function automatic void fill_index_registers(ref logic [255:0] image[64]);
    /*verilator no_inline_task*/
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
        image[a][w*64+:64] = word;
      end
    end
  endfunction

  function automatic void load_model();
    for (int r = 0; r < 32; r++) ref_regs[r] = {u_env.vrf[2*r+1], u_env.vrf[2*r]};
  endfunction

  function automatic void load_registers();
    for (int a = 0; a < 64; a++) u_env.vrf[a] = vrf_image[a];
    load_model();
  endfunction

  // Puts the unit and the environment in reset for a new group
  task automatic enter_reset();
    #1;
    rst_n = 1'b0;
    env_rst_n = 1'b0;
    errors += u_env.errors;
    earlier_uops += u_env.n_uops;
    u_env.begin_group();
    u_env.group_name = test_name;
    u_env.n_uops = 0;
  endtask

  task automatic release_reset();
    repeat (2) @(posedge clk);
    #1 env_rst_n = 1'b1;
    @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic start_test(input string name, input int seed);
    test_name  = name;
    test_start = cycle;
    test_id++;
    errors = 0;
    noops = 0;
    wr_withheld = 0;
    insns.delete();
    enter_reset();
    earlier_uops = 0;
    void'($urandom(seed));
    u_env.random_delays = 1'b1;
    u_env.wr_hold_max   = 0;
    u_env.strict_ports  = 1'b1;
    fill_registers(vrf_image);
    load_registers();
  endtask

  // Changes the grant delays and the write back-pressure now and then while a test runs
  task automatic vary_grants(input int id, input int hold_top);
    while (id == test_id) begin
      u_env.random_delays = ($urandom_range(3) != 0);
      case ($urandom_range(
          3
      ))
        0: u_env.wr_hold_max = 0;
        1: u_env.wr_hold_max = hold_top / 4;
        default: u_env.wr_hold_max = hold_top;
      endcase
      repeat ($urandom_range(200, 40)) @(posedge clk);
    end
  endtask

  task automatic wait_idle();
    int start = cycle;
    while (u_env.completed < u_env.n_uops && cycle - start < TEST_CYCLES) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  function automatic int count_mismatches(ref logic [255:0] image[64], ref vreg_t want[32],
                                          input string name, input int shown);
    /*verilator no_inline_task*/
    int count = 0;
    for (int r = 0; r < 32; r++) begin
      if ({image[2*r+1], image[2*r]} !== want[r]) begin
        if (shown + count < 8) begin
          $display("ERROR %s: v%0d = %h", name, r, {image[2*r+1], image[2*r]});
          $display("   expected %h", want[r]);
        end
        count++;
      end
    end
    return count;
  endfunction

  function automatic void compare_registers();
    for (int a = 0; a < 64; a++) vrf_image[a] = u_env.vrf[a];
    checks += 32;
    errors += count_mismatches(vrf_image, ref_regs, test_name, errors);
  endfunction

  // Waits for every micro-op, then compares the register file
  task automatic finish_test();
    int start = cycle;
    while (u_env.completed < u_env.n_uops && cycle - start < TEST_CYCLES) @(posedge clk);
    repeat (4) @(posedge clk);
    checks++;
    if (u_env.completed < u_env.n_uops) begin
      error($sformatf("watchdog, %0d of %0d micro-ops completed", u_env.completed, u_env.n_uops));
    end
    compare_registers();
    errors += u_env.errors;
    u_env.errors = 0;
    test_id++;
    $display("%s: %0d micro-ops, %0d answered by the dispatcher, %0d errors", test_name,
             earlier_uops + u_env.n_uops, noops, errors);
    $display("%s: %0d cycles, %0d of them with the write grant withheld", test_name,
             cycle - test_start, wr_withheld);
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL perm/%s (%0d errors)", test_name, errors);
    end
  endtask

  task automatic run_class(input string name, input int seed, input logic [5:0] ops[$],
                           input int count, input bit wide, input int hold_top);
    string only;
    if ($value$plusargs("only=%s", only) && only != name) return;
    start_test(name, seed);
    if (ops[0] >= BV_PERM_FREDUSUM && ops[0] <= BV_PERM_FWREDOSUM) fill_fp_registers(vrf_image);
    if (ops[0] == BV_PERM_RGATHER) fill_index_registers(vrf_image);
    load_registers();
    for (int n = 0; n < count; n++) begin
      insns.push_back(random_insn(ops[$urandom_range(ops.size()-1)], wide));
    end
    load_model();
    if ($test$plusargs("serial")) begin
      // One instruction at a time, the register file checked after each
      release_reset();
      foreach (insns[n]) begin
        push(insns[n]);
        wait_idle();
        for (int a = 0; a < 64; a++) vrf_image[a] = u_env.vrf[a];
        if (count_mismatches(vrf_image, ref_regs, test_name, 0) != 0) begin
          $display("MISMATCH after %s", insn_text(insns[n]));
          $finish;
        end
      end
    end else begin
      foreach (insns[n]) push(insns[n]);
      first_cycle_requests = 0;
      release_reset();
      @(posedge clk);
      #1 checks++;
      if (u_env.n_uops > 0 && first_cycle_requests != 1) begin
        error("no request in the first cycle after reset");
      end
      fork
        vary_grants(test_id, hold_top);
      join_none
    end
    finish_test();
  endtask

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
        u_env.vrf[2*(8+c)][w*32+:32]  = (w < 4) ? vals[c][w] : 32'h0;
        u_env.vrf[2*(16+c)][w*32+:32] = init[c];
      end
    end
    // v0 masks off element 0 of every group of four, so the sNaN of case 4 is inactive
    u_env.vrf[0] = {64{4'b1110}};
    load_model();
    release_reset();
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
          push(in);
          wait_idle();
          if ($test$plusargs("trace")) begin
            $display("case %0d rm %0d op %0d: %h", c, rm, in.op, u_env.vrf[2*in.vd][31:0]);
          end
          if (c < 5) begin
            logic [31:0] want;
            case (c)
              0: want = 32'h8000_0000;
              1: want = (rm == 2) ? 32'h8000_0000 : 32'h0000_0000;
              2, 3: want = 32'h7fc0_0000;
              default: want = 32'h3f80_0000;
            endcase
            checks++;
            if (u_env.vrf[2*in.vd][31:0] !== want) begin
              error($sformatf(
                    "case %0d rm %0d op %0d gives %h, IEEE 754 gives %h",
                    c,
                    rm,
                    in.op,
                    u_env.vrf[2*in.vd][31:0],
                    want
                    ));
            end
          end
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
    fill_fp_registers(vrf_image);
    load_registers();
    u_env.random_delays = 1'b0;
    release_reset();
    for (int o = 0; o < 5; o++) begin
      for (int w = 1; w <= 3; w++) begin
        perm_insn_t in;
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
        rd1_count = 0;
        push(in);
        wait_idle();
        span = rd1_last - rd1_first + 1;
        $display("figure: fred_rate %s e%0d m8: %0d cycles, %0d vs2 slices read over %0d cycles",
                 names[o], 8 << w, u_env.last_cmp_cycle - launch_cycle, rd1_count, span);
        if (ops[o] != BV_PERM_FREDOSUM) checks++;
        if (ops[o] != BV_PERM_FREDOSUM && (rd1_count != 16 || span > 18)) begin
          $display("ERROR fred_rate: %s e%0d reads %0d slices over %0d cycles", names[o], 8 << w,
                   rd1_count, span);
          errors++;
        end
      end
    end
    finish_test();
  endtask

  // Reset in mid-traffic, then a request in the first cycle after reset
  task automatic run_reset(input int seed);
    logic [5:0] ops[$] = '{BV_PERM_REDSUM, BV_PERM_IOTA, BV_PERM_MAND, BV_PERM_CPOP};
    string only;
    if ($value$plusargs("only=%s", only) && only != "reset_mid_traffic") return;
    start_test("reset_mid_traffic", seed);
    for (int n = 0; n < 26; n++) insns.push_back(random_insn(ops[$urandom_range(ops.size()-1)], 0));
    load_model();
    for (int n = 0; n < 6; n++) push(insns[n]);
    release_reset();
    repeat (25) @(posedge clk);
    enter_reset();
    load_model();
    for (int n = 6; n < 26; n++) push(insns[n]);
    first_cycle_requests = 0;
    release_reset();
    @(posedge clk);
    #1 checks++;
    if (first_cycle_requests != 1) error("no request in the first cycle after reset");
    finish_test();
  endtask

  // Resets at random points of random traffic under write back-pressure. After each
  // reset a new group starts with a request in the unit's first cycle and is checked
  // whole before the next cut.
  task automatic run_reset_mid_op(input int seed);
    logic [5:0] ops[$] = '{
        BV_PERM_MAND,
        BV_PERM_MSIF,
        BV_PERM_CPOP,
        BV_PERM_FIRST,
        BV_PERM_IOTA,
        BV_PERM_ID,
        BV_PERM_MV_X_S,
        BV_PERM_MV_S_X,
        BV_PERM_REDSUM,
        BV_PERM_WREDSUM,
        BV_PERM_SLIDEUP,
        BV_PERM_SLIDEDOWN,
        BV_PERM_SLIDE1DOWN,
        BV_PERM_FREDOSUM,
        BV_PERM_FREDUSUM,
        BV_PERM_FREDMAX,
        BV_PERM_RGATHER,
        BV_PERM_RGATHEREI16,
        BV_PERM_COMPRESS
    };
    string only;
    int cut[$];
    if ($value$plusargs("only=%s", only) && only != "reset_mid_op") return;
    start_test("reset_mid_op", seed);
    fill_index_registers(vrf_image);
    load_registers();
    for (int round = 0; round < 16; round++) begin
      for (int n = 0; n < 24; n++) begin
        insns.push_back(random_insn(ops[$urandom_range(ops.size()-1)], 1'b0));
      end
      cut.push_back($urandom_range(120, 2));
    end
    load_model();
    release_reset();
    for (int round = 0; round < 16; round++) begin
      // Traffic that the reset cuts
      for (int n = 0; n < 12; n++) push(insns[round*24+n]);
      u_env.random_delays = 1'b1;
      u_env.wr_hold_max   = (round % 2 == 0) ? 64 : 8;
      repeat (cut[round]) @(posedge clk);
      if ($test$plusargs("trace")) begin
        $display("%0d reset with %0d of %0d micro-ops completed", cycle, u_env.completed,
                 u_env.n_uops);
      end
      enter_reset();

      // A new group from the register file as the cut left it
      load_model();
      for (int n = 12; n < 24; n++) push(insns[round*24+n]);
      first_cycle_requests = 0;
      release_reset();
      @(posedge clk);
      #1 checks++;
      if (u_env.n_uops > 0 && first_cycle_requests != 1) begin
        error("no request in the first cycle after reset");
      end
      wait_idle();
      checks++;
      if (u_env.completed < u_env.n_uops) error($sformatf("round %0d did not finish", round));
      compare_registers();
      errors += u_env.errors;
      u_env.errors = 0;
      enter_reset();
      load_model();
      release_reset();
    end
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
    string run_names[13] = '{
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
        "mixed",
        "vl_vstart",
        "write_backpressure"
    };
    int run_seeds[13] = '{11, 12, 13, 14, 15, 16, 19, 20, 21, 22, 17, 25, 26};
    int run_counts[13] = '{300, 300, 300, 300, 300, 400, 600, 500, 400, 300, 600, 600, 400};
    bit run_wide[13] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 0};
    int run_hold[13] = '{8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 64};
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

    // One call site for every class, because each call of run_class is compiled apart
    for (int k = 0; k < 13; k++) begin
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
      run_class(run_names[k], run_seeds[k], run_ops, run_counts[k], run_wide[k], run_hold[k]);
    end
    if (!$value$plusargs("only=%s", only_name) || only_name == "fp_corner") run_fp_corner();
    run_fred_rate();
    run_reset(18);
    run_reset_mid_op(27);

    $display("perm: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1);
    $finish;
  end

  final $display("perm testbench checks: %0d", checks);

  // Stall monitor
  int last_progress = 0;
  int last_completed = 0;
  always @(posedge clk) begin
    last_completed <= u_env.completed;
    if (!rst_n || u_env.completed != last_completed || u_env.completed >= u_env.n_uops) begin
      last_progress <= cycle;
    end else if (cycle - last_progress > 5000) begin
      error($sformatf(
            "no completion for 5000 cycles, %0d of %0d micro-ops done, rd %b wr %b ready %b",
            u_env.completed,
            u_env.n_uops,
            perm_rd_valid,
            perm_wr_valid,
            perm_ready
            ));
      last_progress <= cycle;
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
