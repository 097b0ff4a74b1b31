// Instructions that a trimmed build removes, each followed by one that it keeps

localparam bit TRIM_FP64 = BV_HAS_FP64 != 0;
localparam bit TRIM_FP16 = BV_HAS_FP16 != 0;
localparam bit TRIM_DOT = BV_HAS_DOT != 0;

// Boxed FP scalars for the .vf forms
localparam logic [63:0] TRIM_F64 = 64'h3ff8_0000_0000_0000;
localparam logic [63:0] TRIM_F32 = 64'hffff_ffff_3fc0_0000;
localparam logic [63:0] TRIM_F16 = 64'hffff_ffff_ffff_3e00;

localparam logic [5:0] F6_VFSUB = 6'b000010;
localparam logic [5:0] F6_VFMIN = 6'b000100;
localparam logic [5:0] F6_VFSGNJ = 6'b001000;
localparam logic [5:0] F6_VFUNARY0 = 6'b010010;
localparam logic [5:0] F6_VFUNARY1 = 6'b010011;
localparam logic [5:0] F6_VFMERGE = 6'b010111;
localparam logic [5:0] F6_VMFEQ = 6'b011000;
localparam logic [5:0] F6_VMFLT = 6'b011011;
localparam logic [5:0] F6_VFDIV = 6'b100000;
localparam logic [5:0] F6_VFWADD = 6'b110000;
localparam logic [5:0] F6_VFWMUL = 6'b111000;
localparam logic [5:0] F6_VFWMACC = 6'b111100;

// vs1 field of the conversions and of VFUNARY1
localparam int CVT_F_XU = 2;
localparam int CVT_F_X = 3;
localparam int CVT_X_F = 1;
localparam int CVT_RTZ_X_F = 7;
localparam int WCVT_X_F = 9;
localparam int WCVT_F_XU = 10;
localparam int WCVT_F_X = 11;
localparam int WCVT_F_F = 12;
localparam int NCVT_XU_F = 16;
localparam int NCVT_X_F = 17;
localparam int NCVT_F_X = 19;
localparam int NCVT_F_F = 20;
localparam int NCVT_ROD_F_F = 21;
localparam int UNARY_SQRT = 0;
localparam int UNARY_CLASS = 16;

int unsigned trim_removed;

function automatic logic [31:0] enc_vadd_vv(int vd, int vs2, int vs1);
  return {6'b000000, 1'b1, 5'(vs2), 5'(vs1), 3'b000, 5'(vd), OPC_OP_V};
endfunction

// One instruction the build keeps or removes, then an integer add that it always keeps
function automatic void trim_case(logic [31:0] insn, bit kept, logic [63:0] scalar = 0);
  item_t item = item_vec(insn, scalar);
  item.expect_kind = kept ? 0 : 3;
  u_core.add(item);
  if (!kept) trim_removed++;
  item = item_vec(enc_vadd_vv(1, 2, 3));
  item.expect_kind = 0;
  u_core.add(item);
endfunction

task automatic test_trim_illegal();
  trim_removed = 0;
  u_core.add_zero_prologue();
  fill_random(BUF_A, 2048);
  fill_fp32(BUF_B, 512, 100, 150);
  u_core.add(item_vec(enc_vlre(8, 64, 8, XA), BUF_A));
  u_core.add(item_vec(enc_vlre(8, 32, 16, XA), BUF_B));
  u_core.add(item_vec(enc_vlre(8, 64, 24, XA), BUF_A + 512));

  // FP64 arithmetic
  add_vsetvli(64, 1, 8, 0, 0);
  trim_case(enc_opfvv(F6_VFADD, 4, 8, 9), TRIM_FP64);
  trim_case(enc_opfvf(F6_VFMUL, 4, 8, 1), TRIM_FP64, TRIM_F64);
  trim_case(enc_opfvv(F6_VFMACC, 4, 8, 9), TRIM_FP64);
  trim_case(enc_opfvv(F6_VFDIV, 4, 8, 9), TRIM_FP64);
  trim_case(enc_opfvv(F6_VFUNARY1, 4, 8, UNARY_SQRT), TRIM_FP64);
  trim_case(enc_opfvv(F6_VFUNARY1, 4, 8, UNARY_CLASS), TRIM_FP64);
  trim_case(enc_opfvv(F6_VMFEQ, 5, 8, 9), TRIM_FP64);
  trim_case(enc_opfvv(F6_VFMIN, 4, 8, 9), TRIM_FP64);
  trim_case(enc_opfvv(F6_VFSGNJ, 4, 8, 9), TRIM_FP64);
  trim_case(enc_opfvf(F6_VFMERGE, 4, 0, 1), TRIM_FP64, TRIM_F64);
  trim_case(enc_opfvf(F6_VFMERGE, 4, 8, 1, 0), TRIM_FP64, TRIM_F64);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 8, CVT_X_F), TRIM_FP64);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 8, CVT_F_X), TRIM_FP64);

  // Widening to FP64 and narrowing from it, and their 64-bit integer sides
  add_vsetvli(32, 1, 16, 0, 0);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 16, WCVT_F_F), TRIM_FP64);
  trim_case(enc_opfvv(F6_VFWADD, 4, 16, 17), TRIM_FP64);
  trim_case(enc_opfvf(F6_VFWMACC, 4, 16, 1), TRIM_FP64, TRIM_F32);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 16, WCVT_X_F), TRIM_FP64);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 16, WCVT_F_X), TRIM_FP64);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 16, WCVT_F_XU), TRIM_FP64);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 24, NCVT_F_F), TRIM_FP64);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 24, NCVT_ROD_F_F), TRIM_FP64);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 24, NCVT_X_F), TRIM_FP64);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 24, NCVT_F_X), TRIM_FP64);

  // FP32 stays in every build
  trim_case(enc_opfvv(F6_VFADD, 6, 16, 17), 1);
  trim_case(enc_opfvv(F6_VFDIV, 7, 16, 17), 1);
  trim_case(enc_opfvv(F6_VFUNARY0, 7, 16, CVT_RTZ_X_F), 1);

  // FP16 arithmetic
  add_vsetvli(16, 1, 32, 0, 0);
  trim_case(enc_opfvv(F6_VFADD, 4, 8, 9), TRIM_FP16);
  trim_case(enc_opfvf(F6_VFMUL, 4, 8, 1), TRIM_FP16, TRIM_F16);
  trim_case(enc_opfvv(F6_VFMACC, 4, 8, 9), TRIM_FP16);
  trim_case(enc_opfvv(F6_VFDIV, 4, 8, 9), TRIM_FP16);
  trim_case(enc_opfvv(F6_VFUNARY1, 4, 8, UNARY_SQRT), TRIM_FP16);
  trim_case(enc_opfvv(F6_VFUNARY1, 4, 8, UNARY_CLASS), TRIM_FP16);
  trim_case(enc_opfvf(F6_VMFLT, 5, 8, 1), TRIM_FP16, TRIM_F16);
  trim_case(enc_opfvf(F6_VFMERGE, 4, 0, 1), TRIM_FP16, TRIM_F16);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 8, CVT_F_XU), TRIM_FP16);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 8, CVT_RTZ_X_F), TRIM_FP16);

  // FP16 sources of widening forms, FP16 results of narrowing ones, 16-bit integer sides
  trim_case(enc_opfvv(F6_VFWADD, 4, 8, 9), TRIM_FP16);
  trim_case(enc_opfvf(F6_VFWMUL, 4, 8, 1), TRIM_FP16, TRIM_F16);
  trim_case(enc_opfvv(F6_VFWMACC, 4, 8, 9), TRIM_FP16);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 8, WCVT_F_F), TRIM_FP16);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 8, WCVT_X_F), TRIM_FP16);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 8, WCVT_F_X), TRIM_FP16);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 16, NCVT_F_F), TRIM_FP16);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 16, NCVT_ROD_F_F), TRIM_FP16);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 16, NCVT_F_X), TRIM_FP16);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 16, NCVT_X_F), TRIM_FP16);

  // FP16 and BF16 dot-product sources
  trim_case(enc_vfdot4(4, 8, 12), TRIM_DOT && TRIM_FP16);
  trim_case(enc_vfdot4bf(4, 8, 12), TRIM_DOT && TRIM_FP16);

  // Conversions between 8-bit integers and FP16
  add_vsetvli(8, 1, 64, 0, 0);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 8, WCVT_F_X), TRIM_FP16);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 8, WCVT_F_XU), TRIM_FP16);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 16, NCVT_X_F), TRIM_FP16);
  trim_case(enc_opfvv(F6_VFUNARY0, 4, 16, NCVT_XU_F), TRIM_FP16);

  // Custom instructions
  add_vsetvli(32, 1, 16, 0, 0);
  trim_case(enc_vfdot4(4, 16, 20), TRIM_DOT);
  trim_case(enc_vftrv4(5, 16, 17), TRIM_DOT);

  // Kept work after the last trap, visible in the dump
  trim_case(enc_opfvv(F6_VFSUB, 6, 16, 18), 1);
  u_core.add(item_vec(enc_vse(32, 6, XB), BUF_C));
  finish_with_dump();
  if (u_core.traps_illegal != trim_removed)
    tb_error(
        $sformatf(
        "%0d illegal responses for %0d removed instructions", u_core.traps_illegal, trim_removed));
  tb_note($sformatf("%0d removed instructions answered illegal", trim_removed));
endtask
