// Illegal forms of the instructions that return a scalar, and their responses

localparam logic [5:0] ILLEGAL_F6_WXUNARY = 6'b010000;
localparam logic [4:0] ILLEGAL_VS1_CPOP = 5'h10;
localparam logic [4:0] ILLEGAL_VS1_FIRST = 5'h11;

// What the interface gives for a response: illegal, or accepted with a known result
typedef struct {
  bit illegal;
  bit known_result;
  logic [63:0] result;
  logic [31:0] insn;
} illegal_want_t;

illegal_want_t illegal_wants[int unsigned];

function automatic void illegal_add(item_t item, bit illegal, bit known_result = 0,
                                    logic [63:0] result = 0);
  illegal_wants[u_core.program_items.size()] = '{illegal, known_result, result, item.insn};
  u_core.add(item);
endfunction

function automatic logic [31:0] enc_scalar_out(logic [2:0] funct3, logic [4:0] vs1, int vs2,
                                               bit vm = 1);
  return enc_opv(ILLEGAL_F6_WXUNARY, funct3, XT, vs2, vs1, vm);
endfunction

// vcpop.m, vfirst.m, vmv.x.s and vfmv.f.s of v2
function automatic logic [31:0] enc_vcpop(bit vm = 1);
  return enc_scalar_out(3'b010, ILLEGAL_VS1_CPOP, 2, vm);
endfunction

function automatic logic [31:0] enc_vfirst(bit vm = 1);
  return enc_scalar_out(3'b010, ILLEGAL_VS1_FIRST, 2, vm);
endfunction

function automatic logic [31:0] enc_vmv_x_s(bit vm = 1);
  return enc_scalar_out(3'b010, 5'h00, 2, vm);
endfunction

function automatic logic [31:0] enc_vfmv_f_s(bit vm = 1);
  return enc_scalar_out(3'b001, 5'h00, 2, vm);
endfunction

// Illegal forms of the vsetvl family and of the instructions that return a scalar:
// vill after reset and after an unsupported vsetvl, reserved vsetvl encodings, nonzero
// vstart (also vstart >= vl and vl = 0), vm = 0 on the scalar moves, reserved frm, FP at
// SEW 8 and reserved vs1 values. Each is answered with status 1, cause 2, tval = the
// instruction, vstart 0, result 0 and vl_valid 0, and leaves vl and vtype as they were,
// which the legal instructions after it show. The testbench's response check holds every
// test to the same rule; this one also checks each response against the interface alone.
task automatic test_illegal_result();
  logic [63:0] e16_m1 = {56'd0, vtype_imm(16, 1, 0, 0)};
  logic [31:0] vsetvl_reserved = enc_vsetvl(XT, 6, 7) | 32'h0200_0000;
  int unsigned seen = 0;
  u_core.rsp_log.delete();
  u_core.rsp_log_on = 1;
  illegal_wants.delete();

  // Straight after reset: vl 0 and vill
  illegal_add(item_vec(enc_vfirst()), 1);
  illegal_add(item_vec(enc_vcpop()), 1);
  illegal_add(item_vec(enc_vmv_x_s()), 1);
  illegal_add(item_vec(enc_vfmv_f_s()), 1);
  illegal_add(item_vec(enc_vfirst(), 0, 0, 9'd3), 1);
  illegal_add(item_vec(vsetvl_reserved, 3, e16_m1), 1);

  // Known registers, v2 and v0 random
  u_core.add_zero_prologue();
  fill_random(BUF_A, 1024);
  u_core.add(item_vec(enc_vlre(1, 8, 2, XA), BUF_A));
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), BUF_A + 64));

  // vsetvl with a reserved encoding after vl 8 at e32 m1, then vl read back as 8 and
  // element 0 read at SEW 32
  illegal_add(item_vec(enc_vsetvli(XT, XT, vtype_imm(32, 1, 0, 0)), 8), 0, 1, 8);
  illegal_add(item_vec(vsetvl_reserved, 3, e16_m1), 1);
  illegal_add(item_vec(enc_vsetvli(0, 0, vtype_imm(32, 1, 0, 0))), 0, 1, 8);
  illegal_add(item_vec(enc_vmv_x_s()), 0);
  for (int bits = 1; bits < 32; bits = bits * 2 + 1)
    illegal_add(item_vec(enc_vsetvl(XT, 6, 7) | (32'(bits) << 25), $urandom_range(1, 600), e16_m1),
                1);
  illegal_add(item_vec(enc_vsetvli(0, 0, vtype_imm(32, 1, 0, 0))), 0, 1, 8);

  // Nonzero vstart, below and at or above vl
  illegal_add(item_vec(enc_vcpop(), 0, 0, 9'd1), 1);
  illegal_add(item_vec(enc_vfirst(), 0, 0, 9'd1), 1);
  illegal_add(item_vec(enc_vfirst(0), 0, 0, 9'd5), 1);
  illegal_add(item_vec(enc_vfirst(), 0, 0, 9'd8), 1);
  illegal_add(item_vec(enc_vcpop(), 0, 0, 9'd10), 1);
  illegal_add(item_vec(enc_vfirst(), 0, 0, 9'($urandom_range(9, 511))), 1);

  // vm = 0 on the scalar moves, reserved frm, reserved vs1 of the scalar forms
  illegal_add(item_vec(enc_vmv_x_s(0)), 1);
  illegal_add(item_vec(enc_vfmv_f_s(0)), 1);
  for (int frm = 5; frm < 8; frm++) illegal_add(item_vec(enc_vfmv_f_s(), 0, 0, 0, 3'(frm)), 1);
  illegal_add(item_vec(enc_scalar_out(3'b010, 5'h01, 2)), 1);
  illegal_add(item_vec(enc_scalar_out(3'b010, 5'h12, 2)), 1);
  illegal_add(item_vec(enc_scalar_out(3'b001, 5'h01, 2)), 1);

  // The legal forms at the same vtype, with results from the model
  illegal_add(item_vec(enc_vcpop()), 0);
  illegal_add(item_vec(enc_vcpop(0)), 0);
  illegal_add(item_vec(enc_vfirst()), 0);
  illegal_add(item_vec(enc_vfirst(0)), 0);
  illegal_add(item_vec(enc_vfmv_f_s()), 0);
  illegal_add(item_vec(enc_vmv_x_s(), 0, 0, 9'd7), 0);

  // FP at SEW 8
  illegal_add(item_vec(enc_vsetvli(XT, XT, vtype_imm(8, 1, 0, 0)), 8), 0, 1, 8);
  illegal_add(item_vec(enc_vfmv_f_s()), 1);
  illegal_add(item_vec(enc_vmv_x_s()), 0);

  // vl = 0: vfirst.m answers -1 at vstart 0 and is illegal at vstart 1
  illegal_add(item_vec(enc_vsetvli(XT, XT, vtype_imm(32, 1, 0, 0)), 0), 0, 1, 0);
  illegal_add(item_vec(enc_vfirst()), 0, 1, '1);
  illegal_add(item_vec(enc_vcpop()), 0, 1, 0);
  illegal_add(item_vec(enc_vfirst(), 0, 0, 9'd1), 1);
  illegal_add(item_vec(enc_vcpop(), 0, 0, 9'd1), 1);
  illegal_add(item_vec(vsetvl_reserved, 3, e16_m1), 1);
  illegal_add(item_vec(enc_vsetvli(0, 0, vtype_imm(32, 1, 0, 0))), 0, 1, 0);

  // vill again, from an unsupported vtype that a legal vsetvl sets
  illegal_add(item_vec(enc_vsetvl(XT, 6, 7), 20, 64'h100), 0, 1, 0);
  illegal_add(item_vec(enc_vfirst()), 1);
  illegal_add(item_vec(enc_vcpop()), 1);
  illegal_add(item_vec(enc_vmv_x_s()), 1);
  illegal_add(item_vec(enc_vfmv_f_s()), 1);
  illegal_add(item_vec(vsetvl_reserved, 3, e16_m1), 1);
  illegal_add(item_vec(enc_vsetvli(XT, XT, vtype_imm(32, 2, 0, 0)), 20), 0, 1, 20);
  illegal_add(item_vec(enc_vfirst()), 0);
  finish_with_dump();

  // Each response against the interface alone
  foreach (u_core.rsp_log[n]) begin
    automatic int unsigned index = u_core.rsp_log[n].index;
    illegal_want_t want;
    string where;
    if (!illegal_wants.exists(index)) continue;
    want  = illegal_wants[index];
    where = $sformatf("#%0d insn %h", index, want.insn);
    seen++;
    if (want.illegal) begin
      if (u_core.rsp_log[n].status != BV_RSP_ILLEGAL || u_core.rsp_log[n].cause != 5'd2 ||
          u_core.rsp_log[n].tval != 64'(want.insn) || u_core.rsp_log[n].vstart != 0 ||
          u_core.rsp_log[n].result != 0 || u_core.rsp_log[n].vl_valid)
        tb_error($sformatf(
                 "%s: status %0d cause %0d tval %h vstart %0d result %h vl_valid %0d, expected an illegal response with result 0",
                 where,
                 u_core.rsp_log[n].status,
                 u_core.rsp_log[n].cause,
                 u_core.rsp_log[n].tval,
                 u_core.rsp_log[n].vstart,
                 u_core.rsp_log[n].result,
                 u_core.rsp_log[n].vl_valid
                 ));
    end else begin
      if (u_core.rsp_log[n].status != BV_RSP_ACCEPT)
        tb_error($sformatf("%s: status %0d, expected accept", where, u_core.rsp_log[n].status));
      else if (want.known_result && u_core.rsp_log[n].result != want.result)
        tb_error($sformatf(
                 "%s: result %h, expected %h", where, u_core.rsp_log[n].result, want.result));
    end
  end
  if (seen != illegal_wants.size())
    tb_error($sformatf("%0d of %0d checked instructions answered", seen, illegal_wants.size()));
  u_core.rsp_log_on = 0;
  tb_note($sformatf("%0d responses checked, %0d illegal", seen, u_core.traps_illegal));
endtask
