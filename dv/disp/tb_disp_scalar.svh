// SCALAR_EN of issued arithmetic micro-ops

  // The scalar (rs1, the immediate or the FP scalar) takes the place of vs1 in the .vx,
  // .vi and .vf forms. vmv<nr>r.v is OPIVI, but its immediate is a register count.
  function automatic bit expected_scalar_en(logic [31:0] insn);
    logic [2:0] funct3;
    logic [5:0] funct6;
    funct3 = insn[14:12];
    funct6 = insn[31:26];
    if (funct3 == 3'd3 && funct6 == 6'b100111) return 1'b0;
    return funct3 == 3'd3 || funct3 == 3'd4 || funct3 == 3'd5 || funct3 == 3'd6;
  endfunction

  task automatic check_scalar_en(req_t r, logic [329:0] u);
    if (r.insn[6:0] != 7'h57 || r.insn[14:12] == 3'd7) return;
    if (u[BV_UOP_SCALAR_EN_BIT] != expected_scalar_en(r.insn))
      fail($sformatf("insn %h: SCALAR_EN %0d, expected %0d", r.insn, u[BV_UOP_SCALAR_EN_BIT],
                     expected_scalar_en(r.insn)));
  endtask

