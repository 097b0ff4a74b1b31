// Reserved register-group encodings that the unit answers as illegal

localparam logic [5:0] LEGAL_F6_RGATHEREI16 = 6'b001110;
localparam logic [5:0] LEGAL_F6_VADD = 6'b000000;

int unsigned legal_rejected;

function automatic logic [31:0] enc_gatherei16(int vd, int vs2, int vs1);
  return {LEGAL_F6_RGATHEREI16, 1'b1, 5'(vs2), 5'(vs1), 3'b000, 5'(vd), OPC_OP_V};
endfunction

// One gather, legal or not, then an add that is legal at every vtype used here
function automatic void legal_case(logic [31:0] insn, bit legal);
  item_t item = item_vec(insn);
  item.expect_kind = legal ? 0 : 3;
  u_core.add(item);
  if (!legal) legal_rejected++;
  item = item_vec({LEGAL_F6_VADD, 1'b1, 5'd16, 5'd20, 3'b000, 5'd24, OPC_OP_V});
  item.expect_kind = 0;
  u_core.add(item);
endfunction

// vrgatherei16.vv reads vs1 at EEW 16 and vs2 at SEW. At any SEW but 16, a register in
// both groups is read at two element widths, which RVV 1.0 reserves.
task automatic test_gatherei16_overlap();
  legal_rejected = 0;
  u_core.add_zero_prologue();
  fill_random(BUF_A, 2048);
  u_core.add(item_vec(enc_vlre(8, 8, 0, XA), BUF_A));
  u_core.add(item_vec(enc_vlre(8, 8, 8, XA), BUF_A + 512));
  u_core.add(item_vec(enc_vlre(8, 8, 16, XA), BUF_A + 1024));
  u_core.add(item_vec(enc_vlre(8, 8, 24, XA), BUF_A + 1536));

  // SEW 32, LMUL 1: the index takes half a register
  add_vsetvli(32, 1, 16, 0, 0);
  legal_case(enc_gatherei16(4, 8, 8), 0);
  legal_case(enc_gatherei16(4, 8, 9), 1);

  // SEW 32, LMUL 2: the index is one register inside the data group or beside it
  add_vsetvli(32, 2, 32, 0, 0);
  legal_case(enc_gatherei16(4, 8, 9), 0);
  legal_case(enc_gatherei16(4, 8, 8), 0);
  legal_case(enc_gatherei16(4, 8, 10), 1);
  legal_case(enc_gatherei16(4, 8, 7), 1);

  // SEW 8, LMUL 2: the index group of four holds the data group or touches it
  add_vsetvli(8, 2, 128, 0, 0);
  legal_case(enc_gatherei16(4, 10, 8), 0);
  legal_case(enc_gatherei16(4, 8, 8), 0);
  legal_case(enc_gatherei16(4, 12, 8), 1);
  legal_case(enc_gatherei16(4, 6, 8), 1);

  // SEW 8 at LMUL 1/2, both operands in one register
  add_vsetvli(8, -2, 32, 0, 0);
  legal_case(enc_gatherei16(4, 8, 8), 0);
  legal_case(enc_gatherei16(4, 8, 9), 1);

  // SEW 64, LMUL 4: the index is the last register of the data group
  add_vsetvli(64, 4, 32, 0, 0);
  legal_case(enc_gatherei16(4, 8, 11), 0);
  legal_case(enc_gatherei16(4, 8, 12), 1);

  // SEW 16: one element width, so the groups may coincide
  add_vsetvli(16, 2, 64, 0, 0);
  legal_case(enc_gatherei16(4, 8, 8), 1);
  legal_case(enc_gatherei16(12, 8, 10), 1);

  // Work after the last trap, visible in the dump
  add_vsetvli(32, 1, 16, 0, 0);
  legal_case(enc_gatherei16(5, 9, 10), 1);
  u_core.add(item_vec(enc_vse(32, 5, XB), BUF_C));
  finish_with_dump();
  if (u_core.traps_illegal != legal_rejected)
    tb_error($sformatf("%0d illegal responses for %0d reserved gathers", u_core.traps_illegal,
                       legal_rejected));
  tb_note($sformatf("%0d reserved gathers answered illegal", legal_rejected));
endtask

// Every other instruction whose vector sources have two EEWs: the .wv forms, the narrowing
// shifts and clips, the widening multiply-adds (vd read at 2 x SEW), the widening
// reductions (vs1 at 2 x SEW), vcompress (the mask vs1 at EEW 1) and the indexed stores
// (data at SEW, index at its encoded EEW). The reference ISS accepts the last three kinds
// when the registers meet, so only the model and the rule below check them.
localparam logic [2:0] LEGAL_IVV = 3'b000;
localparam logic [2:0] LEGAL_FVV = 3'b001;
localparam logic [2:0] LEGAL_MVV = 3'b010;
localparam logic [2:0] LEGAL_FVF = 3'b101;
localparam logic [2:0] LEGAL_MVX = 3'b110;

function automatic void legal_store(int nf, int mop, int index_eew, int data, int index,
                                    bit legal);
  item_t item = item_vec(enc_vmem(1, nf, mop, 1, index, index_eew, data, XA), BUF_D);
  item.expect_kind = legal ? 0 : 3;
  u_core.add(item);
  if (!legal) legal_rejected++;
endfunction

task automatic test_src_eew_overlap();
  logic [7:0] offsets[$];
  item_t item;
  legal_rejected = 0;
  u_core.add_zero_prologue();
  fill_fp32(BUF_A, 512, 120, 134);
  u_core.add(item_vec(enc_vlre(8, 8, 0, XA), BUF_A));
  u_core.add(item_vec(enc_vlre(8, 8, 8, XA), BUF_A + 512));
  u_core.add(item_vec(enc_vlre(8, 8, 16, XA), BUF_A + 1024));
  u_core.add(item_vec(enc_vlre(8, 8, 24, XA), BUF_A + 1536));

  // Byte offsets 8 apart in v12, so that the legal stores write distinct words
  for (int i = 0; i < 64; i++) offsets.push_back(8'(8 * (i % 32)));
  u_core.preload_bytes(BUF_C, 64, offsets);
  u_core.add(item_vec(enc_vlre(1, 8, 12, XA), BUF_C));

  // SEW 32, LMUL 1: vwadd.wv, vwsubu.wv, vnsrl.wv and vnclip.wv with vs1 inside vs2
  add_vsetvli(32, 1, 16, 0, 0);
  legal_case(enc_opv(6'h35, LEGAL_MVV, 4, 8, 9), 0);
  legal_case(enc_opv(6'h36, LEGAL_MVV, 4, 8, 8), 0);
  legal_case(enc_opv(6'h35, LEGAL_MVV, 4, 8, 10), 1);
  legal_case(enc_opv(6'h2c, LEGAL_IVV, 4, 8, 9), 0);
  legal_case(enc_opv(6'h2f, LEGAL_IVV, 4, 8, 8), 0);
  legal_case(enc_opv(6'h2e, LEGAL_IVV, 8, 8, 10), 1);

  // vwmacc.vv, vwmaccus.vx, vfwnmacc.vv and vfwmacc.vf with a source in the upper half of
  // vd, which the destination rule alone would allow
  legal_case(enc_opv(6'h3d, LEGAL_MVV, 8, 2, 9), 0);
  legal_case(enc_opv(6'h3e, LEGAL_MVX, 8, 9, XB), 0);
  legal_case(enc_opv(6'h3d, LEGAL_FVV, 8, 9, 2), 0);
  legal_case(enc_opv(6'h3c, LEGAL_FVF, 8, 9, 8), 0);
  legal_case(enc_opv(6'h3c, LEGAL_MVV, 8, 3, 2), 1);
  legal_case(enc_opv(6'h3e, LEGAL_FVV, 8, 3, 2), 1);

  // vfwadd.wv and vfwsub.wv
  legal_case(enc_opv(6'h34, LEGAL_FVV, 4, 8, 9), 0);
  legal_case(enc_opv(6'h36, LEGAL_FVV, 4, 8, 10), 1);

  // Widening reductions with the scalar in vs2, vcompress with its mask in the data
  legal_case(enc_opv(6'h31, LEGAL_IVV, 4, 8, 8), 0);
  legal_case(enc_opv(6'h33, LEGAL_FVV, 4, 8, 8), 0);
  legal_case(enc_opv(6'h30, LEGAL_IVV, 4, 8, 9), 1);
  legal_case(enc_opv(6'h31, LEGAL_FVV, 5, 8, 9), 1);
  legal_case(enc_opv(6'h17, LEGAL_MVV, 4, 8, 8), 0);
  legal_case(enc_opv(6'h17, LEGAL_MVV, 4, 8, 9), 1);

  // Indexed stores: the index in the data, in the second field of a segment, then apart
  legal_store(1, 1, 8, 8, 8, 0);
  legal_store(2, 3, 8, 8, 9, 0);
  legal_store(1, 3, 8, 8, 12, 1);
  legal_store(2, 1, 8, 8, 12, 1);

  // SEW 32, LMUL 2: vcompress, vwredsum and vsuxei16 with a source inside the vs2 group
  add_vsetvli(32, 2, 32, 0, 0);
  legal_case(enc_opv(6'h17, LEGAL_MVV, 4, 8, 9), 0);
  legal_case(enc_opv(6'h17, LEGAL_MVV, 4, 8, 10), 1);
  legal_case(enc_opv(6'h31, LEGAL_IVV, 4, 8, 9), 0);
  legal_store(1, 1, 16, 8, 9, 0);

  // SEW 16, LMUL 2: vnsrl.wv with vs1 in the upper half of a four-register vs2, and
  // vwmacc.vv with vs2 in the upper half of vd
  add_vsetvli(16, 2, 64, 0, 0);
  legal_case(enc_opv(6'h2c, LEGAL_IVV, 4, 8, 10), 0);
  legal_case(enc_opv(6'h2c, LEGAL_IVV, 4, 8, 12), 1);
  legal_case(enc_opv(6'h3d, LEGAL_MVV, 8, 10, 2), 0);
  legal_case(enc_opv(6'h3d, LEGAL_MVV, 8, 2, 4), 1);

  // Work after the last trap, visible in the dump
  add_vsetvli(32, 1, 16, 0, 0);
  legal_case(enc_opv(6'h35, LEGAL_MVV, 20, 8, 11), 1);
  u_core.add(item_vec(enc_vse(32, 20, XB), BUF_B));
  finish_with_dump();
  if (u_core.traps_illegal != legal_rejected)
    tb_error($sformatf("%0d illegal responses for %0d reserved encodings", u_core.traps_illegal,
                       legal_rejected));
  tb_note($sformatf("%0d reserved encodings answered illegal", legal_rejected));
endtask
