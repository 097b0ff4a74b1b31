// bv_disp testbench: random instruction streams checked against the reference model

module tb_disp;
  import bv_ref_pkg::*;

  `include "bv_defs.vh"
  `include "bv_uop.vh"

  localparam int NUM_INSNS = 100000;
  localparam int TIMEOUT = 1200000;

  // Units present in bv_top, set by disp.mk to match the decoder's own flags.
  // BV_DISP_ALL_UNITS enables every unit in the testbench and in the decoder.
`ifdef BV_DISP_ALL_UNITS
  localparam bit ALL_UNITS = 1'b1;
`else
  localparam bit ALL_UNITS = 1'b0;
`endif
`ifdef BV_TB_HAS_IALU
  localparam bit HAS_IALU = 1'b1;
`else
  localparam bit HAS_IALU = ALL_UNITS;
`endif
`ifdef BV_TB_HAS_IMUL
  localparam bit HAS_IMUL = 1'b1;
`else
  localparam bit HAS_IMUL = ALL_UNITS;
`endif
`ifdef BV_TB_HAS_FMA
  localparam bit HAS_FMA = 1'b1;
`else
  localparam bit HAS_FMA = ALL_UNITS;
`endif
`ifdef BV_TB_HAS_FDIV
  localparam bit HAS_FDIV = 1'b1;
`else
  localparam bit HAS_FDIV = ALL_UNITS;
`endif
`ifdef BV_TB_HAS_DOT
  localparam bit HAS_DOT = 1'b1;
`else
  localparam bit HAS_DOT = ALL_UNITS;
`endif
`ifdef BV_TB_HAS_PERM
  localparam bit HAS_PERM = 1'b1;
`else
  localparam bit HAS_PERM = ALL_UNITS;
`endif
`ifdef BV_TB_HAS_PERM_SLIDE
  localparam bit HAS_PERM_SLIDE = 1'b1;
`else
  localparam bit HAS_PERM_SLIDE = ALL_UNITS;
`endif
`ifdef BV_TB_HAS_PERM_GATHER
  localparam bit HAS_PERM_GATHER = 1'b1;
`else
  localparam bit HAS_PERM_GATHER = ALL_UNITS;
`endif
`ifdef BV_TB_HAS_PERM_COMPRESS
  localparam bit HAS_PERM_COMPRESS = 1'b1;
`else
  localparam bit HAS_PERM_COMPRESS = ALL_UNITS;
`endif
`ifdef BV_TB_HAS_PERM_FRED
  localparam bit HAS_PERM_FRED = 1'b1;
`else
  localparam bit HAS_PERM_FRED = ALL_UNITS;
`endif
`ifdef BV_TB_HAS_LSU
  localparam bit HAS_LSU = 1'b1;
`else
  localparam bit HAS_LSU = ALL_UNITS;
`endif
`ifdef BV_TB_HAS_LSU_STRIDE
  localparam bit HAS_LSU_STRIDE = 1'b1;
`else
  localparam bit HAS_LSU_STRIDE = ALL_UNITS;
`endif
`ifdef BV_TB_HAS_LSU_INDEX
  localparam bit HAS_LSU_INDEX = 1'b1;
`else
  localparam bit HAS_LSU_INDEX = ALL_UNITS;
`endif
`ifdef BV_TB_HAS_LSU_SEGMENT
  localparam bit HAS_LSU_SEGMENT = 1'b1;
`else
  localparam bit HAS_LSU_SEGMENT = ALL_UNITS;
`endif
`ifdef BV_TB_HAS_LSU_FF
  localparam bit HAS_LSU_FF = 1'b1;
`else
  localparam bit HAS_LSU_FF = ALL_UNITS;
`endif

  // Executing units. The memory forms are separate entries because bv_lsu gains them
  // one at a time, and one access can need several of them.
  typedef enum int {
    UNIT_IALU,
    UNIT_IMUL,
    UNIT_FMA,
    UNIT_FDIV,
    UNIT_DOT,
    UNIT_PERM,
    UNIT_LSU,
    UNIT_LSU_STRIDE,
    UNIT_LSU_INDEX,
    UNIT_LSU_SEGMENT,
    UNIT_LSU_FF,
    UNIT_PERM_SLIDE,
    UNIT_PERM_GATHER,
    UNIT_PERM_FRED,
    UNIT_PERM_COMPRESS,
    NUM_UNITS
  } unit_e;
  typedef logic [NUM_UNITS-1:0] unit_set_t;

  localparam unit_set_t UNIT_PRESENT = {
    HAS_PERM_COMPRESS,
    HAS_PERM_FRED,
    HAS_PERM_GATHER,
    HAS_PERM_SLIDE,
    HAS_LSU_FF,
    HAS_LSU_SEGMENT,
    HAS_LSU_INDEX,
    HAS_LSU_STRIDE,
    HAS_LSU,
    HAS_PERM,
    HAS_DOT,
    HAS_FDIV,
    HAS_FMA,
    HAS_IMUL,
    HAS_IALU
  };

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  always #5 clk = !clk;

  // DUT ports
  logic         disp_req_valid;
  logic         disp_req_ready;
  logic [ 31:0] disp_req_insn;
  logic [ 63:0] disp_req_rs1;
  logic [ 63:0] disp_req_rs2;
  logic [  2:0] disp_req_frm;
  logic [  1:0] disp_req_vxrm;
  logic [  8:0] disp_req_vstart;
  logic         disp_rsp_valid;
  logic         disp_rsp_ready;
  logic [  1:0] disp_rsp_status;
  logic [  4:0] disp_rsp_cause;
  logic [ 63:0] disp_rsp_tval;
  logic [  8:0] disp_rsp_vstart;
  logic [ 63:0] disp_rsp_result;
  logic         disp_rsp_vl_valid;
  logic [  9:0] disp_rsp_vl;
  logic [ 63:0] disp_rsp_vtype;
  logic         disp_trap_ack;
  logic         disp_iss_valid;
  logic         seq_iss_ready;
  logic [329:0] disp_iss_uop;
  logic [  3:0] seq_iss_tag;
  logic         disp_prb_valid;
  logic         lsu_prb_ready;
  logic [329:0] disp_prb_uop;
  logic [  3:0] disp_prb_tag;
  logic         lsu_ans_valid;
  logic         lsu_ans_fault;
  logic [  4:0] lsu_ans_cause;
  logic [ 63:0] lsu_ans_tval;
  logic [  8:0] lsu_ans_vstart;
  logic         lsu_ans_trim;
  logic         xres_valid;
  logic [ 63:0] xres_data;
  logic         disp_idle;

  bv_disp u_dut (.*);

  // Stimulus record
  typedef struct {
    logic [31:0] insn;
    logic [63:0] rs1;
    logic [63:0] rs2;
    logic [2:0]  frm;
    logic [1:0]  vxrm;
    logic [8:0]  vstart;
    bit          absent;
    bit          custom;
    int          verdict;
  } req_t;

  // Verdicts that directed requests must get, besides the model's
  localparam int EXPECT_ANY = 0;
  localparam int EXPECT_ILLEGAL = 1;
  localparam int EXPECT_LEGAL = 2;

  bv_ref_model model;
  req_t sent[$];
  logic [329:0] issued[$];
  int errors;
  int checked;
  int n_sent;
  int n_gen;
  int n_illegal;
  int n_accept;
  int n_fault;
  int n_issue;
  int n_vset;
  int injected_faults;
  int n_trim;
  int n_custom;
  int n_absent;
  int n_unit_accept[NUM_UNITS];
  int n_resets;
  int n_xres;
  req_t directed[$];
  int n_directed;
  int n_directed_checked;
  logic [9:0] trim_expect[$];
  logic [63:0] xres_expect[$];
  int got_faults;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, msg);
  endtask

  // Register numbers biased toward aligned groups
  function automatic logic [4:0] rand_reg();
    case ($urandom_range(
        3
    ))
      0: return 5'($urandom_range(3) * 8);
      1: return 5'($urandom_range(7) * 4);
      2: return 5'($urandom_range(15) * 2);
      default: return 5'($urandom_range(31));
    endcase
  endfunction

  function automatic logic [31:0] opv(int f6, bit vm, logic [4:0] vs2, logic [4:0] vs1, int f3,
                                      logic [4:0] vd);
    return {6'(f6), vm, vs2, vs1, 3'(f3), vd, 7'h57};
  endfunction

  // Instructions of bv_fma, with their allowed operand forms (bit 0 V, bit 1 F)
  int fma_f6[$] = '{
      'h00,
      'h02,
      'h04,
      'h06,
      'h08,
      'h09,
      'h0a,
      'h12,
      'h13,
      'h17,
      'h18,
      'h19,
      'h1b,
      'h1c,
      'h1d,
      'h1f,
      'h24,
      'h27,
      'h28,
      'h29,
      'h2a,
      'h2b,
      'h2c,
      'h2d,
      'h2e,
      'h2f,
      'h30,
      'h32,
      'h34,
      'h36,
      'h38,
      'h3c,
      'h3d,
      'h3e,
      'h3f
  };
  int cvt_codes[$] = '{0, 1, 2, 3, 6, 7, 8, 9, 10, 11, 12, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23};

  // Integer instructions of bv_ialu and bv_imul in the OPI and OPM tables
  int int_opi_f6[$] = '{
      'h00,
      'h02,
      'h03,
      'h04,
      'h05,
      'h06,
      'h07,
      'h09,
      'h0a,
      'h0b,
      'h10,
      'h11,
      'h12,
      'h13,
      'h17,
      'h18,
      'h19,
      'h1a,
      'h1b,
      'h1c,
      'h1d,
      'h1e,
      'h1f,
      'h20,
      'h21,
      'h22,
      'h23,
      'h25,
      'h27,
      'h28,
      'h29,
      'h2a,
      'h2b,
      'h2c,
      'h2d,
      'h2e,
      'h2f
  };
  int int_opm_f6[$] = '{
      'h08,
      'h09,
      'h0a,
      'h0b,
      'h12,
      'h20,
      'h21,
      'h22,
      'h23,
      'h24,
      'h25,
      'h26,
      'h27,
      'h29,
      'h2b,
      'h2d,
      'h2f,
      'h30,
      'h31,
      'h32,
      'h33,
      'h34,
      'h35,
      'h36,
      'h37,
      'h38,
      'h3a,
      'h3b,
      'h3c,
      'h3d,
      'h3e,
      'h3f
  };

  // OPFVV/OPFVF instructions outside bv_fma: reductions, slides, moves, divide, sqrt
  int fp_other_f6[$] = '{'h01, 'h03, 'h05, 'h07, 'h0e, 'h0f, 'h10, 'h13, 'h20, 'h21, 'h31, 'h33};

  // Units an instruction needs, from the RVV 1.0 opcode tables. Reserved encodings get
  // the unit of their neighbours or none, which is harmless because they are illegal
  // either way. Configuration and unknown opcodes need no unit.
  function automatic unit_set_t insn_units(logic [31:0] insn);
    unit_set_t needed;
    int f6;
    int f3;
    int vs1;
    f6 = int'(insn[31:26]);
    f3 = int'(insn[14:12]);
    vs1 = int'(insn[19:15]);
    needed = '0;
    case (insn[6:0])
      7'h57: begin
        case (f3)
          // OPIVV, OPIVI, OPIVX
          0, 3, 4: begin
            if (f6 inside {['h0c : 'h0f], 'h30, 'h31}) needed[UNIT_PERM] = 1'b1;
            else if (f6 == 'h27 && f3 != 3) needed[UNIT_IMUL] = 1'b1;
            else needed[UNIT_IALU] = 1'b1;
            if (f6 == 'h0c || (f6 == 'h0e && f3 == 0)) needed[UNIT_PERM_GATHER] = 1'b1;
            if ((f6 == 'h0e && f3 != 0) || f6 == 'h0f) needed[UNIT_PERM_SLIDE] = 1'b1;
          end
          // OPMVV, OPMVX
          2, 6: begin
            if (f6 inside {['h00 : 'h07], 'h0e, 'h0f, 'h10, 'h14, ['h17 : 'h1f]})
              needed[UNIT_PERM] = 1'b1;
            else if (f6 inside {['h20 : 'h2f], ['h38 : 'h3f]}) needed[UNIT_IMUL] = 1'b1;
            else needed[UNIT_IALU] = 1'b1;
            if (f6 inside {'h0e, 'h0f}) needed[UNIT_PERM_SLIDE] = 1'b1;
            if (f6 == 'h17) needed[UNIT_PERM_COMPRESS] = 1'b1;
          end
          // OPFVV, OPFVF
          1, 5: begin
            if (f6 inside {'h01, 'h03, 'h05, 'h07, 'h0e, 'h0f, 'h10, 'h31, 'h33})
              needed[UNIT_PERM] = 1'b1;
            else if (f6 inside {'h20, 'h21} || (f6 == 'h13 && vs1 == 0)) needed[UNIT_FDIV] = 1'b1;
            else if (!(f6 == 'h13 && vs1 inside {4, 5})) needed[UNIT_FMA] = 1'b1;
            if (f6 inside {'h01, 'h03, 'h05, 'h07, 'h31, 'h33}) needed[UNIT_PERM_FRED] = 1'b1;
            if (f6 inside {'h0e, 'h0f}) needed[UNIT_PERM_SLIDE] = 1'b1;
          end
          default: ;
        endcase
      end
      7'h07, 7'h27: begin
        if (insn[14:12] inside {3'b000, 3'b101, 3'b110, 3'b111}) begin
          needed[UNIT_LSU] = 1'b1;
          case (insn[27:26])
            2'b00: begin
              if (insn[24:20] == 5'h10 && insn[6:0] == 7'h07) needed[UNIT_LSU_FF] = 1'b1;
              if (insn[24:20] != 5'h08 && insn[31:29] != 3'd0) needed[UNIT_LSU_SEGMENT] = 1'b1;
            end
            2'b10: begin
              needed[UNIT_LSU_STRIDE] = 1'b1;
              if (insn[31:29] != 3'd0) needed[UNIT_LSU_SEGMENT] = 1'b1;
            end
            default: begin
              needed[UNIT_LSU_INDEX] = 1'b1;
              if (insn[31:29] != 3'd0) needed[UNIT_LSU_SEGMENT] = 1'b1;
            end
          endcase
        end
      end
      7'h5b:   needed[UNIT_DOT] = 1'b1;
      default: ;
    endcase
    return needed;
  endfunction

  function automatic bit absent_unit(logic [31:0] insn);
    return (insn_units(insn) & ~UNIT_PRESENT) != '0;
  endfunction

  // Unit code the micro-op must carry
  function automatic logic [2:0] uop_unit(logic [31:0] insn);
    unit_set_t needed;
    needed = insn_units(insn);
    if (insn[6:0] == 7'h07) return BV_UNIT_LD;
    if (insn[6:0] == 7'h27) return BV_UNIT_ST;
    if (needed[UNIT_IMUL]) return BV_UNIT_IMUL;
    if (needed[UNIT_FMA]) return BV_UNIT_FMA;
    if (needed[UNIT_FDIV]) return BV_UNIT_FDIV;
    if (needed[UNIT_DOT]) return BV_UNIT_DOT;
    if (needed[UNIT_PERM]) return BV_UNIT_PERM;
    return BV_UNIT_IALU;
  endfunction

  // v0 read as data while it is the mask, at e32 m1 with vl = 16 and each request
  // answered before the next is sent
  function automatic req_t directed_req(logic [31:0] insn, int verdict);
    req_t r;
    r.insn = insn;
    r.rs1 = 64'h10000;
    r.rs2 = '0;
    r.frm = '0;
    r.vxrm = '0;
    r.vstart = '0;
    r.custom = 0;
    r.absent = absent_unit(insn);
    r.verdict = r.absent ? EXPECT_ILLEGAL : verdict;
    return r;
  endfunction

  task automatic make_directed();
    req_t r;
    r = directed_req({1'b0, 11'h010, 5'd5, 3'b111, 5'd1, 7'h57}, EXPECT_LEGAL);
    r.rs1 = 64'd16;
    directed.push_back(r);

    // vadd.vv with vs2 or vs1 at v0, then with neither
    directed.push_back(directed_req(opv('h00, 1'b0, 5'd0, 5'd4, 0, 5'd8), EXPECT_ILLEGAL));
    directed.push_back(directed_req(opv('h00, 1'b0, 5'd4, 5'd0, 0, 5'd8), EXPECT_ILLEGAL));
    directed.push_back(directed_req(opv('h00, 1'b0, 5'd4, 5'd2, 0, 5'd8), EXPECT_LEGAL));
    directed.push_back(directed_req(opv('h00, 1'b1, 5'd0, 5'd4, 0, 5'd8), EXPECT_LEGAL));

    // vmerge.vvm and vadc.vvm count as masked
    directed.push_back(directed_req(opv('h17, 1'b0, 5'd0, 5'd4, 0, 5'd8), EXPECT_ILLEGAL));
    directed.push_back(directed_req(opv('h10, 1'b0, 5'd4, 5'd0, 0, 5'd8), EXPECT_ILLEGAL));

    // A mask destination or a mask source at v0 is fine: vmseq.vv, vcpop.m
    directed.push_back(directed_req(opv('h18, 1'b0, 5'd4, 5'd8, 0, 5'd0), EXPECT_LEGAL));
    directed.push_back(directed_req(opv('h10, 1'b0, 5'd0, 5'd16, 2, 5'd3), EXPECT_LEGAL));

    // bv_fma sources: vfadd.vv vs2, vfmacc.vv vs1, vfmerge.vfm vs2
    directed.push_back(directed_req(opv('h00, 1'b0, 5'd0, 5'd4, 1, 5'd8), EXPECT_ILLEGAL));
    directed.push_back(directed_req(opv('h2c, 1'b0, 5'd4, 5'd0, 1, 5'd8), EXPECT_ILLEGAL));
    directed.push_back(directed_req(opv('h17, 1'b0, 5'd0, 5'd1, 5, 5'd8), EXPECT_ILLEGAL));

    // vredsum.vs with its scalar at v0
    directed.push_back(directed_req(opv('h00, 1'b0, 5'd4, 5'd0, 2, 5'd8), EXPECT_ILLEGAL));

    // vse32.v of v0 under the mask, then of v8
    directed.push_back(directed_req({3'd0, 1'b0, 2'd0, 1'b0, 5'd0, 5'd10, 3'b110, 5'd0, 7'h27},
                                    EXPECT_ILLEGAL));
    directed.push_back(directed_req({3'd0, 1'b0, 2'd0, 1'b0, 5'd0, 5'd10, 3'b110, 5'd8, 7'h27},
                                    EXPECT_LEGAL));

    // One register read at two EEWs: vwadd.wv and vnsrl.wv with vs1 inside the wide vs2
    directed.push_back(directed_req(opv('h35, 1'b1, 5'd8, 5'd9, 2, 5'd4), EXPECT_ILLEGAL));
    directed.push_back(directed_req(opv('h35, 1'b1, 5'd8, 5'd10, 2, 5'd4), EXPECT_LEGAL));
    directed.push_back(directed_req(opv('h2c, 1'b1, 5'd8, 5'd8, 0, 5'd4), EXPECT_ILLEGAL));
    directed.push_back(directed_req(opv('h2c, 1'b1, 5'd8, 5'd10, 0, 5'd8), EXPECT_LEGAL));

    // vwmacc.vv and vfwmacc.vf with a source in the upper half of the vd they read
    directed.push_back(directed_req(opv('h3d, 1'b1, 5'd2, 5'd9, 2, 5'd8), EXPECT_ILLEGAL));
    directed.push_back(directed_req(opv('h3c, 1'b1, 5'd9, 5'd0, 5, 5'd8), EXPECT_ILLEGAL));
    directed.push_back(directed_req(opv('h3d, 1'b1, 5'd2, 5'd3, 2, 5'd8), EXPECT_LEGAL));

    // vwredsum.vs and vfwredosum.vs with the wide scalar in vs2, vcompress with its mask
    // in the data, then the same with separate registers
    directed.push_back(directed_req(opv('h31, 1'b1, 5'd8, 5'd8, 0, 5'd4), EXPECT_ILLEGAL));
    directed.push_back(directed_req(opv('h33, 1'b1, 5'd8, 5'd8, 1, 5'd4), EXPECT_ILLEGAL));
    directed.push_back(directed_req(opv('h17, 1'b1, 5'd8, 5'd8, 2, 5'd4), EXPECT_ILLEGAL));
    directed.push_back(directed_req(opv('h31, 1'b1, 5'd8, 5'd9, 0, 5'd4), EXPECT_LEGAL));
    directed.push_back(directed_req(opv('h17, 1'b1, 5'd8, 5'd9, 2, 5'd4), EXPECT_LEGAL));

    // vsuxei8.v with the index in the data, vsoxseg2ei8.v with it in field 1, and
    // vsuxei32.v where both have EEW 32
    directed.push_back(directed_req({3'd0, 1'b0, 2'd1, 1'b1, 5'd8, 5'd10, 3'b000, 5'd8, 7'h27},
                                    EXPECT_ILLEGAL));
    directed.push_back(directed_req({3'd1, 1'b0, 2'd3, 1'b1, 5'd9, 5'd10, 3'b000, 5'd8, 7'h27},
                                    EXPECT_ILLEGAL));
    directed.push_back(directed_req({3'd0, 1'b0, 2'd1, 1'b1, 5'd8, 5'd10, 3'b110, 5'd8, 7'h27},
                                    EXPECT_LEGAL));
    n_directed = directed.size();
  endtask

  function automatic req_t gen_req();
    req_t r;
    int pick;
    int f6;
    int f3;
    logic [4:0] vs1;
    logic [10:0] vtypei;
    r.absent = 0;
    r.custom = 0;
    r.verdict = EXPECT_ANY;
    r.frm = ($urandom_range(19) == 0) ? 3'($urandom_range(5, 7)) : 3'($urandom_range(4));
    r.vxrm = 2'($urandom);
    r.vstart = ($urandom_range(7) == 0) ? 9'($urandom_range(70)) : 9'd0;
    r.rs1 = {$urandom, $urandom};
    r.rs2 = {$urandom, $urandom};
    pick = $urandom_range(99);
    if (pick < 18) begin
      // vsetvl family
      vtypei = {3'b000, 1'($urandom), 1'($urandom), 3'($urandom_range(3)), 3'($urandom)};
      if ($urandom_range(9) == 0) vtypei = 11'($urandom);
      r.rs1 = ($urandom_range(3) == 0) ? {$urandom, $urandom} : 64'($urandom_range(600));
      r.vstart = 9'd0;
      case ($urandom_range(
          2
      ))
        0: r.insn = {1'b0, vtypei, rand_reg(), 3'b111, rand_reg(), 7'h57};
        1: r.insn = {2'b11, vtypei[9:0], 5'($urandom), 3'b111, rand_reg(), 7'h57};
        default: begin
          r.insn = {7'b1000000, 5'($urandom), rand_reg(), 3'b111, rand_reg(), 7'h57};
          if ($urandom_range(9) == 0) r.insn[29:25] = 5'($urandom);
          r.rs2 = {56'd0, vtypei[7:0]};
          if ($urandom_range(9) == 0) r.rs2 = {$urandom, $urandom};
        end
      endcase
    end else if (pick < 50) begin
      // bv_fma instructions, mostly well formed
      f6  = fma_f6[$urandom_range(fma_f6.size()-1)];
      f3  = $urandom_range(1) ? 1 : 5;
      vs1 = rand_reg();
      if (f6 == 'h12) begin
        f3  = 1;
        vs1 = 5'(cvt_codes[$urandom_range(cvt_codes.size()-1)]);
      end else if (f6 == 'h13) begin
        f3  = 1;
        vs1 = $urandom_range(3) ? 5'b10000 : 5'($urandom_range(4, 5));
      end else if (f6 == 'h17 || f6 == 'h1d || f6 == 'h1f || f6 == 'h27) begin
        f3 = 5;
      end
      if ($urandom_range(19) == 0) f3 = 5 - f3 + 1;
      r.insn = opv(f6, 1'($urandom), rand_reg(), vs1, f3, rand_reg());
      if (f6 == 'h17 && r.insn[25]) r.insn[24:20] = 5'd0;
      r.rs1 = 64'hffff_ffff_3f80_0000;
    end else if (pick < 74) begin
      // Unit-stride, whole-register and mask accesses on aligned addresses
      logic [2:0] width;
      logic [2:0] nf;
      logic [4:0] umop;
      logic store;
      bit lsu_more;
      width = 3'($urandom_range(3) == 0 ? 0 : $urandom_range(5, 7));
      if ($urandom_range(29) == 0) width = 3'($urandom);
      store = 1'($urandom);
      nf = 3'd0;
      umop = 5'd0;
      case ($urandom_range(
          5
      ))
        0: begin
          umop = 5'h08;
          nf   = 3'($urandom_range(3) == 0 ? $urandom : (1 << $urandom_range(3)) - 1);
          if (store && $urandom_range(3)) width = 3'd0;
        end
        1: begin
          umop  = 5'h0b;
          width = $urandom_range(5) ? 3'd0 : width;
        end
        default: ;
      endcase
      r.insn = {
        nf,
        1'b0,
        2'b00,
        1'($urandom_range(3) != 0),
        umop,
        5'($urandom),
        width,
        rand_reg(),
        store ? 7'h27 : 7'h07
      };
      if (umop != 5'h0 && $urandom_range(3)) r.insn[25] = 1'b1;
      r.rs1 = 64'h10000 + 64'($urandom_range(255)) * 64;
      r.rs2 = 64'($urandom_range(64)) * 8;

      // Strided, indexed, segment and fault-only-first forms, often while bv_lsu has them
      lsu_more = HAS_LSU_STRIDE || HAS_LSU_INDEX || HAS_LSU_SEGMENT || HAS_LSU_FF;
      if ($urandom_range(lsu_more ? 1 : 7) == 0) begin
        r.insn[27:26] = 2'($urandom);
        r.insn[31:29] = $urandom_range(1) ? 3'd0 : 3'($urandom);
        if (r.insn[27:26] == 2'b00) r.insn[24:20] = $urandom_range(1) ? 5'h10 : 5'h00;
        else r.insn[24:20] = rand_reg();
      end
    end else if (pick < 94) begin
      // Integer, multiply, permutation, reduction, divide and the other memory forms
      case ($urandom_range(
          5
      ))
        0: begin
          f6 = fp_other_f6[$urandom_range(fp_other_f6.size()-1)];
          f3 = $urandom_range(1) ? 1 : 5;
          r.insn = opv(f6, 1'($urandom), rand_reg(), rand_reg(), f3, rand_reg());
          if (f6 == 'h10 && f3 == 1 || f6 == 'h13) r.insn[19:15] = 5'd0;
          r.rs1 = 64'hffff_ffff_3f80_0000;
        end
        1, 2: begin
          f3 = $urandom_range(2);
          f3 = (f3 == 2) ? 4 : f3 * 3;
          f6 = $urandom_range(1) ? int_opi_f6[$urandom_range(int_opi_f6.size()-1)] :
              $urandom_range(63);
          r.insn = opv(f6, 1'($urandom), rand_reg(), rand_reg(), f3, rand_reg());
          if (f6 == 'h17 && r.insn[25]) r.insn[24:20] = 5'd0;
          // Whole-register moves, with a valid register count most of the time
          if (f3 == 3 && $urandom_range(7) == 0) begin
            r.insn[31:25] = {6'h27, 1'b1};
            r.insn[19:15] = $urandom_range(3) ? 5'((1 << $urandom_range(3)) - 1) : 5'($urandom);
          end
        end
        3: begin
          f3 = $urandom_range(1) ? 2 : 6;
          f6 = $urandom_range(1) ? int_opm_f6[$urandom_range(int_opm_f6.size()-1)] :
              $urandom_range(63);
          r.insn = opv(f6, 1'($urandom), rand_reg(), rand_reg(), f3, rand_reg());
          // Integer extension, with a valid source fraction most of the time
          if (f3 == 2 && $urandom_range(7) == 0) begin
            r.insn[31:26] = 6'h12;
            r.insn[19:15] = $urandom_range(3) ? 5'($urandom_range(2, 7)) : 5'($urandom);
          end
        end
        4: begin
          r.insn = {
            3'($urandom),
            1'b0,
            2'($urandom_range(1, 3)),
            1'($urandom),
            rand_reg(),
            5'($urandom),
            3'b110,
            rand_reg(),
            7'h07
          };
          r.rs1 = 64'h10000 + 64'($urandom_range(255)) * 64;
          r.rs2 = 64'($urandom_range(64)) * 8;
        end
        default: begin
          // Scalar results: vmv.x.s, vcpop.m, vfirst.m, vfmv.f.s
          case ($urandom_range(
              3
          ))
            0: r.insn = opv('h10, 1'b1, rand_reg(), 5'd0, 2, rand_reg());
            1: r.insn = opv('h10, 1'($urandom), rand_reg(), 5'd16, 2, rand_reg());
            2: r.insn = opv('h10, 1'($urandom), rand_reg(), 5'd17, 2, rand_reg());
            default: r.insn = opv('h10, 1'b1, rand_reg(), 5'd0, 1, rand_reg());
          endcase
        end
      endcase
    end else begin
      // Custom-2, well formed or random, and unknown major opcodes
      r.insn = {$urandom} | 32'h3;
      if ($urandom_range(1)) r.insn[6:0] = 7'h5b;
      else if (r.insn[6:0] == 7'h57 || r.insn[6:0] == 7'h07 || r.insn[6:0] == 7'h27
               || r.insn[6:0] == 7'h5b)
        r.insn[6:0] = 7'h0b;
      if ($urandom_range(4) != 0) begin
        r.insn = {
          $urandom_range(7) == 0 ? 6'($urandom_range(2)) : 6'($urandom_range(1)),
          1'($urandom_range(7) != 0),
          rand_reg(),
          rand_reg(),
          $urandom_range(7) == 0 ? 3'($urandom) : 3'($urandom_range(1, 2)),
          rand_reg(),
          7'h5b
        };
        if ($urandom_range(1)) r.vstart = 9'($urandom_range(3) * 4);
      end
      r.custom = (r.insn[6:0] == 7'h5b);
    end
    r.absent = absent_unit(r.insn);
    return r;
  endfunction

  // Slices of the bytes the model wrote
  function automatic logic [63:0] written_slices();
    logic [63:0] s;
    logic [63:0] m;
    s = '0;
    for (int rg = 0; rg < 32; rg++) begin
      m = model.get_wr_mask(rg);
      if (|m[31:0]) s[2*rg] = 1'b1;
      if (|m[63:32]) s[2*rg+1] = 1'b1;
    end
    return s;
  endfunction

  // The vstart field tells apart two identical instructions when the younger one issues
  // before the response of the older one is taken. Scalar moves act on element 0 alone.
  function automatic bit uop_matches(logic [329:0] u, req_t r);
    logic [8:0] vstart;
    vstart = r.vstart;
    if (r.insn[6:0] == 7'h57 && r.insn[31:26] == 6'h10 && r.insn[14:12] inside {1, 2, 5, 6})
      vstart = 9'd0;
    return u[BV_UOP_VD_LSB+:5] == r.insn[11:7] && u[BV_UOP_VS1_LSB+:5] == r.insn[19:15]
        && u[BV_UOP_VS2_LSB+:5] == r.insn[24:20] && u[BV_UOP_VM_BIT] == r.insn[25]
        && u[BV_UOP_VSTART_LSB+:9] == vstart;
  endfunction

  // Expected slices of elements [first, last) of width bytes in the group at reg
  function automatic logic [63:0] elem_slices(int rg, int first, int last, int bytes);
    logic [63:0] m;
    m = '0;
    for (int i = first; i < last; i++) m[2*rg+(i*bytes)/32] = 1'b1;
    return m;
  endfunction

  // Slices holding mask bits [first, last) of register rg
  function automatic logic [63:0] bit_slices(int rg, int first, int last);
    logic [63:0] m;
    m = '0;
    for (int i = first; i < last; i++) m[2*rg+i/256] = 1'b1;
    return m;
  endfunction

  // Read set of bv_fma instructions and of unit-stride, whole-register and mask accesses,
  // from RVV 1.0 operand widths; returns 0 where the class is not covered
  function automatic bit expected_rdset(req_t r, output logic [63:0] rd);
    int vl;
    int sb;
    int f6;
    int vd;
    int vs1;
    int vs2;
    int eb;
    int len;
    int w2;
    int w1;
    int wd;
    bit vv;
    vl  = int'(model.get_vl());
    sb  = 1 << int'(model.get_vtype() >> 3 & 3);
    f6  = int'(r.insn[31:26]);
    vd  = int'(r.insn[11:7]);
    vs1 = int'(r.insn[19:15]);
    vs2 = int'(r.insn[24:20]);
    rd  = '0;
    if (r.insn[6:0] == 7'h07 || r.insn[6:0] == 7'h27) begin
      if (r.insn[27:26] != 2'b00 || (r.insn[31:29] != 3'd0 && r.insn[24:20] != 5'h08)) return 0;
      case (r.insn[14:12])
        3'b000:  eb = 1;
        3'b101:  eb = 2;
        3'b110:  eb = 4;
        default: eb = 8;
      endcase
      if (r.insn[24:20] == 5'h08) len = (int'(r.insn[31:29]) + 1) * 64 / eb;
      else if (r.insn[24:20] == 5'h0b) len = (vl + 7) / 8;
      else len = vl;
      if (r.insn[6:0] == 7'h27) rd |= elem_slices(vd, r.vstart, len, eb);
      if (!r.insn[25]) rd |= bit_slices(0, r.vstart, vl);
      return 1;
    end
    if (r.insn[6:0] != 7'h57 || !(r.insn[14:12] == 3'd1 || r.insn[14:12] == 3'd5)) return 0;
    if (!(f6 inside {fma_f6})) return 0;
    vv = (r.insn[14:12] == 3'd1);
    w2 = sb;
    w1 = sb;
    wd = 0;
    case (f6)
      'h12: begin
        vv = 0;
        if (vs1 >= 16) w2 = 2 * sb;
      end
      'h13: vv = 0;
      'h17: if (r.insn[25]) w2 = 0;
      'h18, 'h19, 'h1b, 'h1c, 'h1d, 'h1f: wd = -1;
      'h28, 'h29, 'h2a, 'h2b, 'h2c, 'h2d, 'h2e, 'h2f: wd = sb;
      'h34, 'h36: w2 = 2 * sb;
      'h3c, 'h3d, 'h3e, 'h3f: wd = 2 * sb;
      default: ;
    endcase
    if (w2 != 0) rd |= elem_slices(vs2, r.vstart, vl, w2);
    if (vv) rd |= elem_slices(vs1, r.vstart, vl, w1);
    if (wd > 0) rd |= elem_slices(vd, r.vstart, vl, wd);
    if (wd < 0) rd |= bit_slices(vd, r.vstart, vl);
    if (!r.insn[25]) rd |= bit_slices(0, r.vstart, vl);
    return 1;
  endfunction

  // Legality and slice sets of vftrv4 and vfdot4 as the custom-instruction page gives them
  task automatic check_custom(req_t r);
    logic [63:0] vt;
    int vl;
    int sew_log;
    int lmul_log;
    int vd;
    int vs1;
    int vs2;
    int f6;
    int f3;
    bit legal;
    int d_emul;
    int s_emul;
    int d_regs;
    int s_regs;
    logic [63:0] exp_wr;
    logic [63:0] exp_rd;
    logic [329:0] u;
    bv_ref_rsp exp;
    n_custom++;
    vt = model.get_vtype();
    vl = int'(model.get_vl());
    sew_log = int'(vt[5:3]);
    lmul_log = int'($signed(vt[2:0]));
    vd = int'(r.insn[11:7]);
    vs1 = int'(r.insn[19:15]);
    vs2 = int'(r.insn[24:20]);
    f6 = int'(r.insn[31:26]);
    f3 = int'(r.insn[14:12]);
    legal = r.insn[25] && !vt[63] && BV_HAS_DOT != 0;
    exp_wr = '0;
    exp_rd = '0;
    if (f6 == 0 && f3 == 1) begin
      d_emul = lmul_log;
      d_regs = (d_emul > 0) ? (1 << d_emul) : 1;
      if (sew_log != 2 || vl % 4 != 0 || r.vstart % 4 != 0) legal = 0;
      if (vd % d_regs != 0 || vs2 % d_regs != 0) legal = 0;
      if (vs1 >= vd && vs1 < vd + d_regs) legal = 0;
      exp_wr = elem_slices(vd, r.vstart, vl, 4);
      exp_rd = elem_slices(vs2, r.vstart, vl, 4) | elem_slices(vs1, 0, 16, 4);
    end else if (f6 == 1 && (f3 == 1 || f3 == 2)) begin
      if (!(sew_log == 2 && f3 == 1) && sew_log != 1) legal = 0;
      if (sew_log == 1 && BV_HAS_FP16 == 0) legal = 0;
      s_emul = lmul_log + 2;
      d_emul = lmul_log + 2 - sew_log;
      s_regs = (s_emul > 0) ? (1 << s_emul) : 1;
      d_regs = (d_emul > 0) ? (1 << d_emul) : 1;
      if (s_emul > 3 || d_emul < -3 || d_emul > 3) legal = 0;
      if (vd % d_regs != 0 || vs1 % s_regs != 0 || vs2 % s_regs != 0) legal = 0;
      if ((vd < vs1 + s_regs && vs1 < vd + d_regs) || (vd < vs2 + s_regs && vs2 < vd + d_regs))
        legal = 0;
      exp_wr = elem_slices(vd, r.vstart, vl, 4);
      exp_rd = elem_slices(vs2, 4 * r.vstart, 4 * vl, 1 << sew_log) |
          elem_slices(vs1, 4 * r.vstart, 4 * vl, 1 << sew_log);
    end else begin
      legal = 0;
    end
    if (legal != (disp_rsp_status == BV_RSP_ACCEPT))
      fail($sformatf(
           "custom %h vtype %h vl %0d vstart %0d: legal %0d, status %0d",
           r.insn,
           vt,
           vl,
           r.vstart,
           legal,
           disp_rsp_status
           ));
    if (legal && disp_rsp_status == BV_RSP_ACCEPT) n_unit_accept[UNIT_DOT]++;
    model.execute(r.insn, r.rs1, r.rs2, r.frm, r.vxrm, r.vstart, exp);
    if (exp.status != disp_rsp_status || exp.cause != disp_rsp_cause || exp.tval != disp_rsp_tval)
      fail($sformatf(
           "custom %h vtype %h vl %0d vstart %0d: model status %0d cause %0d, got %0d cause %0d",
           r.insn,
           vt,
           vl,
           r.vstart,
           exp.status,
           exp.cause,
           disp_rsp_status,
           disp_rsp_cause
           ));
    if (issued.size() != 0 && uop_matches(issued[0], r)) begin
      u = issued.pop_front();
      if (u[BV_UOP_UNIT_LSB+:3] != BV_UNIT_DOT)
        fail($sformatf("custom %h issued to unit %0d", r.insn, u[BV_UOP_UNIT_LSB+:3]));
      if (u[BV_UOP_WRSET_LSB+:64] != exp_wr || u[BV_UOP_RDSET_LSB+:64] != exp_rd)
        fail($sformatf(
             "custom %h vl %0d vstart %0d: WRSET %h RDSET %h, expected %h %h",
             r.insn,
             vl,
             r.vstart,
             u[BV_UOP_WRSET_LSB+:64],
             u[BV_UOP_RDSET_LSB+:64],
             exp_wr,
             exp_rd
             ));
    end else if (legal && r.vstart < vl) begin
      fail($sformatf("custom %h: accepted but not issued", r.insn));
    end
  endtask

  // Check one response against the model
  `include "tb_disp_scalar.svh"

  task automatic check_response();
    req_t r;
    logic [63:0] exp_rd;
    bit rd_known;
    bv_ref_rsp exp;
    logic [63:0] wr;
    logic [329:0] u;
    bit did_issue;
    if (sent.size() == 0) begin
      fail("response without a request");
      return;
    end
    r = sent.pop_front();
    checked++;

    // Directed verdicts
    if (r.verdict != EXPECT_ANY) begin
      n_directed_checked++;
      if ((r.verdict == EXPECT_ILLEGAL) != (disp_rsp_status == BV_RSP_ILLEGAL))
        fail($sformatf(
             "directed insn %h answered status %0d, expected %s",
             r.insn,
             disp_rsp_status,
             r.verdict == EXPECT_ILLEGAL ? "illegal" : "legal"
             ));
    end

    // Classes whose unit the build does not have
    if (r.absent) begin
      n_illegal++;
      n_absent++;
      if (disp_rsp_status != BV_RSP_ILLEGAL || disp_rsp_cause != BV_CAUSE_ILLEGAL_INSN
          || disp_rsp_tval != {32'd0, r.insn})
        fail($sformatf(
             "insn %h of an absent unit answered status %0d cause %0d tval %h",
             r.insn,
             disp_rsp_status,
             disp_rsp_cause,
             disp_rsp_tval
             ));

      // Stay in step with the design after a wrong answer
      if (disp_rsp_status == BV_RSP_FAULT) got_faults++;
      if (disp_rsp_status == BV_RSP_ACCEPT && disp_rsp_vl_valid) begin
        model.set_vl_vtype(disp_rsp_vl, disp_rsp_vtype);
        if (trim_expect.size() != 0) void'(trim_expect.pop_front());
      end
      if (issued.size() != 0 && uop_matches(issued[0], r)) void'(issued.pop_front());
      return;
    end

    if (disp_rsp_status == BV_RSP_FAULT) begin
      got_faults++;
      n_fault++;
      if (!(r.insn[6:0] == 7'h07 || r.insn[6:0] == 7'h27))
        fail("fault on a non-memory instruction");
      if (disp_rsp_cause != 5'd13 || disp_rsp_tval != 64'hdead_0000 + 64'(disp_rsp_vstart))
        fail($sformatf(
             "fault fields cause %0d tval %h vstart %0d",
             disp_rsp_cause,
             disp_rsp_tval,
             disp_rsp_vstart
             ));
      if (issued.size() == 0 || !uop_matches(issued[0], r)) fail("faulting op not issued");
      else void'(issued.pop_front());
      return;
    end

    if (disp_rsp_status == BV_RSP_ACCEPT && disp_rsp_vl_valid && r.insn[6:0] == 7'h07) begin
      // Trimmed fault-only-first load: the model runs it whole, then takes the new vl
      n_trim++;
      if (trim_expect.size() == 0 || trim_expect[0] != disp_rsp_vl) fail("unexpected trim");
      if (trim_expect.size() != 0) void'(trim_expect.pop_front());
      if (disp_rsp_vtype != model.get_vtype()) fail("trim changed vtype");
      model.execute(r.insn, r.rs1, r.rs2, r.frm, r.vxrm, r.vstart, exp);
      model.set_vl_vtype(disp_rsp_vl, disp_rsp_vtype);
      if (issued.size() == 0 || !uop_matches(issued[0], r)) fail("trimmed op not issued");
      else void'(issued.pop_front());
      return;
    end

    if (r.custom) begin
      check_custom(r);
      return;
    end

    model.execute(r.insn, r.rs1, r.rs2, r.frm, r.vxrm, r.vstart, exp);
    if (model.get_unmodeled()) begin
      if (issued.size() != 0 && uop_matches(issued[0], r)) void'(issued.pop_front());
      return;
    end

    // Addresses from indices or strides may fault in the model; the probe model never faults
    if (exp.status == BV_RSP_FAULT && disp_rsp_status == BV_RSP_ACCEPT) begin
      if (issued.size() != 0 && uop_matches(issued[0], r)) void'(issued.pop_front());
      return;
    end

    if (exp.status != disp_rsp_status || exp.cause != disp_rsp_cause || exp.tval != disp_rsp_tval
        || exp.vl_valid != disp_rsp_vl_valid
        || (exp.vl_valid && (exp.vl != disp_rsp_vl || exp.vtype != disp_rsp_vtype
                             || exp.result != disp_rsp_result))) begin
      fail($sformatf(
           "insn %h vstart %0d frm %0d: expected status %0d vl %0d/%0d vtype %h, got status %0d vl %0d/%0d vtype %h result %0d",
           r.insn,
           r.vstart,
           r.frm,
           exp.status,
           exp.vl_valid,
           exp.vl,
           exp.vtype,
           disp_rsp_status,
           disp_rsp_vl_valid,
           disp_rsp_vl,
           disp_rsp_vtype,
           disp_rsp_result
           ));
      // Keep the model on the design's vl and vtype so one mismatch does not cascade
      if (disp_rsp_status == BV_RSP_ACCEPT && disp_rsp_vl_valid)
        model.set_vl_vtype(disp_rsp_vl, disp_rsp_vtype);
      if (issued.size() != 0 && uop_matches(issued[0], r)) void'(issued.pop_front());
      return;
    end

    if (exp.status == BV_RSP_ILLEGAL) begin
      n_illegal++;
      return;
    end
    n_accept++;
    if (exp.vl_valid) n_vset++;
    foreach (n_unit_accept[k]) if (insn_units(r.insn) [k]) n_unit_accept[k]++;

    // The micro-op of this instruction, if it issued
    wr = written_slices();
    rd_known = expected_rdset(r, exp_rd);
    did_issue = (issued.size() != 0) && uop_matches(issued[0], r) &&
        !(r.insn[6:0] == 7'h57 && r.insn[14:12] == 3'b111);
    if (did_issue) begin
      u = issued.pop_front();
      check_scalar_en(r, u);
      if (u[BV_UOP_UNIT_LSB+:3] != uop_unit(r.insn))
        fail($sformatf(
             "insn %h issued to unit %0d, expected %0d",
             r.insn,
             u[BV_UOP_UNIT_LSB+:3],
             uop_unit(
                 r.insn
             )
             ));
      if (rd_known && u[BV_UOP_RDSET_LSB+:64] != exp_rd)
        fail($sformatf(
             "insn %h vstart %0d vl %0d vtype %h: RDSET %h, expected %h",
             r.insn,
             r.vstart,
             model.get_vl(),
             model.get_vtype(),
             u[BV_UOP_RDSET_LSB+:64],
             exp_rd
             ));
      if ((wr & ~u[BV_UOP_WRSET_LSB+:64]) != 64'd0)
        fail($sformatf(
             "insn %h: written slices %h outside WRSET %h", r.insn, wr, u[BV_UOP_WRSET_LSB+:64]));
      // vcompress writes only as many elements as the mask selects, vslideup none below
      // its offset
      if (r.insn[25] && r.insn[6:0] != 7'h27 && wr != u[BV_UOP_WRSET_LSB+:64]
          && !(r.insn[6:0] == 7'h57 && r.insn[14:12] == 3'd2 && r.insn[31:26] == 6'h17)
          && !(r.insn[6:0] == 7'h57 && r.insn[14:12] != 3'd0 && r.insn[31:26] == 6'h0e))
        fail($sformatf(
             "insn %h vstart %0d vl %0d: written slices %h, WRSET %h",
             r.insn,
             r.vstart,
             model.get_vl(),
             wr,
             u[BV_UOP_WRSET_LSB+:64]
             ));
      if (r.insn[6:0] == 7'h27 && model.store_count() == 0 && r.insn[25])
        fail($sformatf("insn %h: issued store that stores nothing", r.insn));
      if (u[BV_UOP_XD_BIT]) begin
        n_xres++;
        if (xres_expect.size() == 0 || xres_expect[0] != disp_rsp_result)
          fail($sformatf("insn %h: scalar result %h", r.insn, disp_rsp_result));
        if (xres_expect.size() != 0) void'(xres_expect.pop_front());
      end else if (exp.has_result && !exp.vl_valid) begin
        fail($sformatf("insn %h: scalar result expected from an issued op", r.insn));
      end
    end else if (wr != 64'd0 || model.store_count() != 0) begin
      fail($sformatf("insn %h vstart %0d: accepted with effects but not issued", r.insn, r.vstart));
    end else if (exp.has_result && !exp.vl_valid && exp.result != disp_rsp_result) begin
      fail($sformatf("insn %h: result %h, expected %h", r.insn, disp_rsp_result, exp.result));
    end
  endtask

  // Core model
  req_t cur;
  int gap;
  int ack_delay;
  bit trap_wait;
  int cycle;

  // Sequencer and probe models
  int ans_delay[$];
  bit ans_fault_q[$];
  logic [8:0] ans_k_q[$];
  int ans_timer;
  bit ans_trim_q[$];
  int xres_delay[$];
  int xres_timer;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      disp_req_valid <= 1'b0;
      disp_rsp_ready <= 1'b0;
      disp_trap_ack <= 1'b0;
      seq_iss_ready <= 1'b0;
      seq_iss_tag <= '0;
      lsu_prb_ready <= 1'b0;
      lsu_ans_valid <= 1'b0;
      xres_valid <= 1'b0;

      // A reset abandons everything in flight, in the environment as in the unit
      sent.delete();
      issued.delete();
      ans_delay.delete();
      ans_fault_q.delete();
      ans_trim_q.delete();
      ans_k_q.delete();
      xres_delay.delete();
      xres_expect.delete();
      trim_expect.delete();
      injected_faults = got_faults;
      trap_wait = 0;
      gap = 0;
      ans_timer  <= 0;
      xres_timer <= 0;
      model.reset();
    end else begin
      // Requests, back to back unless a gap is drawn; a request stays up across a trap
      if (disp_req_valid && disp_req_ready) begin
        sent.push_back(cur);
        n_sent++;
        gap = ($urandom_range(3) == 0) ? $urandom_range(3) : 0;
        if (cur.verdict != EXPECT_ANY) gap = 40;
      end
      if ((disp_req_valid && disp_req_ready) || !disp_req_valid) begin
        if (gap == 0 && n_gen < NUM_INSNS) begin
          cur = (directed.size() != 0) ? directed.pop_front() : gen_req();
          n_gen++;
          disp_req_valid <= 1'b1;
          disp_req_insn <= cur.insn;
          disp_req_rs1 <= cur.rs1;
          disp_req_rs2 <= cur.rs2;
          disp_req_frm <= cur.frm;
          disp_req_vxrm <= cur.vxrm;
          disp_req_vstart <= cur.vstart;
        end else begin
          disp_req_valid <= 1'b0;
          if (gap > 0) gap--;
        end
      end

      // Responses
      disp_rsp_ready <= ($urandom_range(4) != 0);
      disp_trap_ack  <= 1'b0;
      if (disp_rsp_valid && disp_rsp_ready) begin
        check_response();
        if (disp_rsp_status != BV_RSP_ACCEPT) begin
          sent.delete();
          trap_wait = 1;
          ack_delay = $urandom_range(1, 6);
        end
      end else if (trap_wait) begin
        if (ack_delay == 0) begin
          disp_trap_ack <= 1'b1;
          trap_wait = 0;
        end else ack_delay--;
      end

      // Sequencer
      seq_iss_ready <= ($urandom_range(3) != 0);
      xres_valid <= 1'b0;
      if (disp_iss_valid && seq_iss_ready && disp_iss_uop[BV_UOP_XD_BIT])
        xres_delay.push_back($urandom_range(1, 6));
      if (xres_delay.size() != 0) begin
        if (xres_timer >= xres_delay[0]) begin
          logic [63:0] data;
          data = {$urandom, $urandom};
          xres_valid <= 1'b1;
          xres_data  <= data;
          xres_expect.push_back(data);
          void'(xres_delay.pop_front());
          xres_timer <= 0;
        end else xres_timer <= xres_timer + 1;
      end
      if (disp_iss_valid && seq_iss_ready) begin
        issued.push_back(disp_iss_uop);
        seq_iss_tag <= seq_iss_tag + 1'b1;
        n_issue++;
      end

      // Probe: one answer per probe after a few cycles, sometimes a fault
      lsu_prb_ready <= ($urandom_range(3) != 0);
      lsu_ans_valid <= 1'b0;
      if (disp_prb_valid && lsu_prb_ready) begin
        if (disp_prb_uop != disp_iss_uop || disp_prb_tag != seq_iss_tag)
          fail("probe and issue differ");
        ans_delay.push_back($urandom_range(1, 8));
        begin
          int first;
          int len;
          bit ff;
          first = int'(disp_prb_uop[BV_UOP_VSTART_LSB+:9]);
          len = int'(disp_prb_uop[BV_UOP_VL_LSB+:10]);
          ff = disp_prb_uop[BV_UOP_UNIT_LSB+:3] == BV_UNIT_LD
              && disp_prb_uop[BV_UOP_MOP_LSB+:2] == 2'b00
              && disp_prb_uop[BV_UOP_UMOP_LSB+:5] == 5'h10;
          if (ff && len - first > 1 && $urandom_range(2) == 0) begin
            ans_fault_q.push_back(1'b0);
            ans_trim_q.push_back(1'b1);
            ans_k_q.push_back(9'($urandom_range(first + 1, len - 1)));
            trim_expect.push_back(10'(ans_k_q[$]));
          end else begin
            ans_fault_q.push_back(!ff && $urandom_range(14) == 0);
            ans_trim_q.push_back(1'b0);
            ans_k_q.push_back(9'(first));
          end
        end
      end
      if (ans_delay.size() != 0) begin
        if (ans_timer >= ans_delay[0]) begin
          lsu_ans_valid  <= 1'b1;
          lsu_ans_fault  <= ans_fault_q[0];
          lsu_ans_cause  <= 5'd13;
          lsu_ans_vstart <= ans_k_q[0];
          lsu_ans_tval   <= 64'hdead_0000 + 64'(ans_k_q[0]);
          lsu_ans_trim   <= ans_trim_q[0];
          if (ans_fault_q[0]) injected_faults++;
          void'(ans_trim_q.pop_front());
          void'(ans_delay.pop_front());
          void'(ans_fault_q.pop_front());
          void'(ans_k_q.pop_front());
          ans_timer <= 0;
        end else ans_timer <= ans_timer + 1;
      end
    end
  end

  initial begin
    model = new();
    make_directed();
    errors = 0;
    cycle = 0;
    gap = 0;
    trap_wait = 0;
    ans_timer = 0;
    xres_timer = 0;
    xres_data = '0;
    lsu_ans_fault = 1'b0;
    lsu_ans_cause = '0;
    lsu_ans_tval = '0;
    lsu_ans_vstart = '0;
    lsu_ans_trim = 1'b0;
    disp_req_insn = '0;
    disp_req_rs1 = '0;
    disp_req_rs2 = '0;
    disp_req_frm = '0;
    disp_req_vxrm = '0;
    disp_req_vstart = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    fork
      begin
        for (int k = 1; k <= 3; k++) begin
          while (n_gen < k * NUM_INSNS / 4) @(posedge clk);
          repeat ($urandom_range(40)) @(posedge clk);
          #3 rst_n = 1'b0;
          n_resets++;
          repeat ($urandom_range(1, 3)) @(posedge clk);
          #3 rst_n = 1'b1;
        end
      end
    join_none
    while ((n_gen < NUM_INSNS || !disp_idle || sent.size() != 0 || disp_req_valid)
           && cycle < TIMEOUT)
    @(posedge clk);
    repeat (20) @(posedge clk);
    if (cycle >= TIMEOUT) fail("timeout");
    if (issued.size() != 0)
      fail($sformatf("%0d issued micro-ops without an instruction", issued.size()));
    if (got_faults != injected_faults)
      fail($sformatf("%0d faults injected, %0d reported", injected_faults, got_faults));
    if (trim_expect.size() != 0) fail("trims not reported");
    if (n_directed_checked != n_directed)
      fail($sformatf("%0d of %0d directed requests answered", n_directed_checked, n_directed));
    $display(
        "disp: %0d trims, %0d scalar results from units, %0d custom, %0d absent, %0d resets, %0d directed",
        n_trim, n_xres, n_custom, n_absent, n_resets, n_directed_checked);
    $display(
        "disp: accepted by unit: ialu %0d imul %0d fma %0d fdiv %0d dot %0d perm %0d lsu %0d/%0d/%0d/%0d/%0d",
        n_unit_accept[UNIT_IALU], n_unit_accept[UNIT_IMUL], n_unit_accept[UNIT_FMA],
        n_unit_accept[UNIT_FDIV], n_unit_accept[UNIT_DOT], n_unit_accept[UNIT_PERM],
        n_unit_accept[UNIT_LSU], n_unit_accept[UNIT_LSU_STRIDE], n_unit_accept[UNIT_LSU_INDEX],
        n_unit_accept[UNIT_LSU_SEGMENT], n_unit_accept[UNIT_LSU_FF]);
    $display(
        "disp: %0d responses checked, %0d accepted (%0d vset), %0d illegal, %0d faults, %0d issued, %0d cycles",
        checked, n_accept, n_vset, n_illegal, n_fault, n_issue, cycle);
    if (errors == 0) $display("disp: 1 passed, 0 failed");
    else begin
      $display("FAIL disp/random");
      $display("disp: 0 passed, 1 failed");
    end
    $finish;
  end

endmodule
