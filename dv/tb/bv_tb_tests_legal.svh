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
