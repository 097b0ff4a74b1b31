// Top-level tests of decode, fault and back-pressure corners that the other tests leave out

localparam logic [2:0] COV_IVV = 3'b000;
localparam logic [2:0] COV_FVV = 3'b001;
localparam logic [2:0] COV_MVV = 3'b010;
localparam logic [2:0] COV_IVI = 3'b011;
localparam logic [5:0] COV_F6_VADD = 6'b000000;
localparam logic [5:0] COV_F6_VMVNR = 6'b100111;
localparam logic [5:0] COV_F6_WXUNARY0 = 6'b010000;
localparam logic [5:0] COV_F6_MUNARY0 = 6'b010100;
localparam int COV_LUMOP_MASK = 5'b01011;
localparam int COV_LUMOP_WHOLE = 5'b01000;

int unsigned cov_rejected;

// One instruction with the answer RVV 1.0 gives it, then an add that is legal where vtype is
function automatic void cov_case(logic [31:0] insn, bit legal, logic [63:0] op1 = 0);
  item_t item = item_vec(insn, op1);
  item.expect_kind = legal ? 0 : 3;
  u_core.add(item);
  if (!legal) cov_rejected++;
endfunction

function automatic void cov_add_after();
  u_core.add(item_vec(enc_opv(COV_F6_VADD, COV_IVV, 24, 16, 20)));
endfunction

// Reserved memory, custom-2 and unary encodings, register groups past EMUL 8, and whole
// register moves while vtype has vill
task automatic test_cov_illegal_forms();
  cov_rejected = 0;
  u_core.add_zero_prologue();
  fill_random(BUF_A, 4096);
  fill_random(BUF_B, 2048);
  u_core.add(item_vec(enc_vlre(8, 8, 8, XA), BUF_A));
  u_core.add(item_vec(enc_vlre(8, 8, 16, XA), BUF_A + 512));

  // vtype still has vill after reset; vmv<nr>r.v and whole-register loads do not depend on it
  cov_case(enc_opv(COV_F6_VMVNR, COV_IVI, 1, 9, 0), 1);
  cov_case(enc_opv(COV_F6_VMVNR, COV_IVI, 2, 10, 1), 1);
  cov_case(enc_opv(COV_F6_VMVNR, COV_IVI, 4, 12, 3), 1);
  cov_case(enc_opv(COV_F6_VMVNR, COV_IVI, 24, 16, 7), 1);
  cov_case(enc_opv(COV_F6_VMVNR, COV_IVI, 2, 11, 1), 0);
  cov_case(enc_opv(COV_F6_VMVNR, COV_IVI, 4, 12, 2), 0);
  cov_case(enc_opv(COV_F6_VADD, COV_IVV, 3, 9, 10), 0);

  // Unit-stride lumop values that RVV 1.0 reserves
  add_vsetvli(32, 1, 16, 0, 0);
  cov_case(enc_vmem(0, 1, 0, 1, 5'b00001, 32, 4, XA), 0, BUF_A);
  cov_case(enc_vmem(0, 1, 0, 1, 5'b10001, 32, 4, XA), 0, BUF_A);
  cov_case(enc_vmem(1, 1, 0, 1, 5'b00010, 32, 4, XA), 0, BUF_B);
  cov_case(enc_vmem(1, 1, 0, 1, 5'b10000, 32, 4, XA), 0, BUF_B);
  cov_add_after();

  // Whole-register stores only with the EEW 8 width encoding
  cov_case(enc_vmem(1, 1, 0, 1, COV_LUMOP_WHOLE, 32, 8, XA), 0, BUF_B);
  cov_case(enc_vmem(1, 2, 0, 1, COV_LUMOP_WHOLE, 16, 8, XA), 0, BUF_B);
  cov_case(enc_vmem(1, 2, 0, 1, COV_LUMOP_WHOLE, 8, 8, XA), 1, BUF_B);

  // vlm.v and vsm.v: unmasked, one field, EEW 8
  cov_case(enc_vmem(0, 1, 0, 1, COV_LUMOP_MASK, 8, 5, XA), 1, BUF_A + 64);
  cov_case(enc_vmem(0, 1, 0, 0, COV_LUMOP_MASK, 8, 5, XA), 0, BUF_A);
  cov_case(enc_vmem(0, 2, 0, 1, COV_LUMOP_MASK, 8, 6, XA), 0, BUF_A);
  cov_case(enc_vmem(0, 1, 0, 1, COV_LUMOP_MASK, 32, 5, XA), 0, BUF_A);
  cov_case(enc_vmem(1, 1, 0, 1, COV_LUMOP_MASK, 16, 5, XA), 0, BUF_B + 128);
  cov_case(enc_vmem(1, 1, 0, 1, COV_LUMOP_MASK, 8, 5, XA), 1, BUF_B + 192);
  cov_add_after();

  // Custom-2 funct6 and funct3 values without an instruction
  cov_case(enc_custom(6'b000010, 3'b001, 4, 8, 12), 0);
  cov_case(enc_custom(6'b000000, 3'b010, 4, 8, 12), 0);
  cov_case(enc_custom(6'b000001, 3'b000, 4, 8, 12), 0);
  cov_case(enc_custom(6'b100001, 3'b001, 4, 8, 12), 0);

  // vfdot4 at SEW 64 and SEW 8, then at SEW 32 where it is legal
  add_vsetvli(64, 1, 8, 0, 0);
  cov_case(enc_vfdot4(4, 8, 12), 0);
  add_vsetvli(8, 1, 64, 0, 0);
  cov_case(enc_vfdot4(4, 8, 12), 0);
  cov_case(enc_vfdot4bf(4, 8, 12), 0);
  cov_add_after();

  // vfmv.f.s at SEW 8 has no FP format
  cov_case(enc_opv(COV_F6_WXUNARY0, COV_FVV, XT, 8, 0), 0);

  // VWXUNARY0 and VMUNARY0 with reserved vs1 values
  add_vsetvli(32, 1, 16, 0, 0);
  cov_case(enc_opv(COV_F6_WXUNARY0, COV_MVV, XT, 8, 5'b00001), 0);
  cov_case(enc_opv(COV_F6_WXUNARY0, COV_MVV, XT, 8, 5'b10010), 0);
  cov_case(enc_opv(COV_F6_MUNARY0, COV_MVV, 4, 8, 5'b00100), 0);
  cov_case(enc_opv(COV_F6_MUNARY0, COV_MVV, 4, 8, 5'b10011), 0);
  cov_case(enc_opv(COV_F6_MUNARY0, COV_MVV, 4, 8, 5'b10001), 0);
  cov_case(enc_opv(COV_F6_MUNARY0, COV_MVV, 4, 0, 5'b10001), 1);

  // EMUL above 8: EEW 64 at SEW 8 and LMUL 8 or 2, EEW 32 at SEW 8 and LMUL 4
  add_vsetvli(8, 8, 512, 0, 0);
  cov_case(enc_vle(64, 8, XA), 0, BUF_A);
  cov_case(enc_vse(64, 16, XB), 0, BUF_B);
  add_vsetvli(8, 2, 128, 0, 0);
  cov_case(enc_vle(64, 8, XA), 0, BUF_A);
  cov_case(enc_vlse(64, 8, XA, XB), 0, BUF_A);
  add_vsetvli(8, 4, 256, 0, 0);
  cov_case(enc_vle(32, 8, XA), 0, BUF_A);
  cov_case(enc_vle(16, 8, XA), 1, BUF_A);
  cov_add_after();

  // EMUL below 1/8: EEW 8 at SEW 64 and LMUL 1/2, which may itself be a vill vtype
  add_vsetvli(64, -2, 4, 0, 0);
  cov_case(enc_vle(8, 8, XA), 0, BUF_A);

  // vill again from a reserved vtype, then whole-register moves
  u_core.add(item_vec(enc_vsetvl(XT, XN, XA), 20, 64'h0000_0000_0000_0100));
  cov_case(enc_opv(COV_F6_VMVNR, COV_IVI, 6, 18, 1), 1);
  cov_case(enc_opv(COV_F6_VMVNR, COV_IVI, 7, 19, 0), 1);
  cov_case(enc_vle(32, 8, XA), 0, BUF_A);

  // Legal work after the last trap, visible in the dump
  add_vsetvli(32, 1, 16, 0, 0);
  cov_add_after();
  u_core.add(item_vec(enc_vse(32, 24, XB), BUF_C));
  finish_with_dump();
  if (u_core.traps_illegal != cov_rejected)
    tb_error($sformatf(
             "%0d illegal responses for %0d reserved encodings", u_core.traps_illegal, cov_rejected
             ));
  tb_note($sformatf("%0d reserved encodings answered illegal", cov_rejected));
endtask

// One memory instruction that must fault with CAUSE at ELEMENT, tval at its first byte
task automatic cov_expect_fault(string name, item_t item, int unsigned cause, int unsigned element,
                                longint unsigned tval);
  int unsigned faults_before = u_core.traps_fault;
  item.expect_kind = 4;
  u_core.add(item);
  run_part();
  if (u_core.traps_fault != faults_before + 1) begin
    tb_error($sformatf("%s: %0d faults, one expected", name, u_core.traps_fault - faults_before));
  end else if (u_core.last_fault_cause != cause || u_core.last_fault_vstart != element ||
               u_core.last_fault_tval != tval) begin
    tb_error($sformatf(
             "%s: cause %0d vstart %0d tval %h, expected %0d %0d %h",
             name,
             u_core.last_fault_cause,
             u_core.last_fault_vstart,
             u_core.last_fault_tval,
             cause,
             element,
             tval
             ));
  end
endtask

// One memory instruction that must be accepted without a fault
task automatic cov_expect_accept(string name, item_t item);
  int unsigned faults_before = u_core.traps_fault;
  item.expect_kind = 0;
  u_core.add(item);
  run_part();
  if (u_core.traps_fault != faults_before) tb_error($sformatf("%s: fault where none is due", name));
endtask

// Misaligned unit-stride, segment and fault-only-first accesses. Alignment is checked on
// the first active element at or above vstart, so the fault lands there, and a
// fault-only-first load is trimmed instead when that element is not element 0.
task automatic test_cov_misaligned();
  logic [7:0] mask_bytes[$];
  u_core.add_zero_prologue();
  fill_random(BUF_A, 8192);
  fill_random(BUF_B, 4096);
  u_core.add(item_vec(enc_vlre(8, 8, 16, XA), BUF_A + 1024));

  // v0 with elements 3, 4 and from 9 on active, with none, and from 9 on only
  mask_bytes.push_back(8'h18);
  for (int b = 1; b < 64; b++) mask_bytes.push_back(b == 1 ? 8'hfe : 8'hff);
  for (int b = 0; b < 64; b++) mask_bytes.push_back(8'h00);
  for (int b = 0; b < 64; b++) mask_bytes.push_back(b == 0 ? 8'h00 : b == 1 ? 8'hfe : 8'hff);
  u_core.preload_bytes(BUF_C, 192, mask_bytes);
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), BUF_C));
  add_vsetvli(32, 1, 16, 0, 0);
  run_part();

  // Unmasked: every element is misaligned, so the first one at vstart faults
  cov_expect_fault("vle32 +2", item_vec(enc_vle(32, 4, XA), BUF_A + 2), BV_CAUSE_LOAD_MISALIGNED,
                   0, BUF_A + 2);
  cov_expect_fault("vse32 +6", item_vec(enc_vse(32, 16, XB), BUF_B + 6),
                   BV_CAUSE_STORE_MISALIGNED, 0, BUF_B + 6);
  cov_expect_fault("vle32 +1 vstart 5", item_vec(enc_vle(32, 5, XA), BUF_A + 1, 0, 5),
                   BV_CAUSE_LOAD_MISALIGNED, 5, BUF_A + 1 + 20);
  cov_expect_fault("vse16 +1 vstart 9", item_vec(enc_vse(16, 17, XB), BUF_B + 4093, 0, 9),
                   BV_CAUSE_STORE_MISALIGNED, 9, BUF_B + 4093 + 18);
  add_vsetvli(64, 2, 16, 0, 0);
  cov_expect_fault("vle64 +4 m2", item_vec(enc_vle(64, 6, XA), BUF_A + 4092),
                   BV_CAUSE_LOAD_MISALIGNED, 0, BUF_A + 4092);

  // Masked: the first active element faults, or nothing when no element is active
  add_vsetvli(32, 1, 16, 0, 0);
  cov_expect_fault("masked vle32 +2", item_vec(enc_vle(32, 4, XA, 0), BUF_A + 2),
                   BV_CAUSE_LOAD_MISALIGNED, 3, BUF_A + 2 + 12);
  cov_expect_fault("masked vse32 +2 vstart 4", item_vec(enc_vse(32, 16, XB, 0), BUF_B + 2, 0, 4),
                   BV_CAUSE_STORE_MISALIGNED, 4, BUF_B + 2 + 16);
  cov_expect_fault("masked vle32 +2 vstart 5", item_vec(enc_vle(32, 7, XA, 0), BUF_A + 2, 0, 5),
                   BV_CAUSE_LOAD_MISALIGNED, 9, BUF_A + 2 + 36);

  // Segments: field 0 of the first segment faults
  add_vsetvli(32, 1, 8, 0, 0);
  cov_expect_fault("vlseg2e32 +2", item_vec(enc_vmem(0, 2, 0, 1, 0, 32, 10, XA), BUF_A + 2),
                   BV_CAUSE_LOAD_MISALIGNED, 0, BUF_A + 2);
  cov_expect_fault("vsseg3e16 +1 vstart 2",
                   item_vec(enc_vmem(1, 3, 0, 1, 0, 16, 16, XB), BUF_B + 1, 0, 2),
                   BV_CAUSE_STORE_MISALIGNED, 2, BUF_B + 1 + 12);

  // Fault-only-first: element 0 traps, a later first active element trims vl
  add_vsetvli(32, 1, 16, 0, 0);
  cov_expect_fault("vle32ff +2", item_vec(enc_vleff(32, 12, XA), BUF_A + 2),
                   BV_CAUSE_LOAD_MISALIGNED, 0, BUF_A + 2);
  begin
    int unsigned trims_before = u_core.trims;
    u_core.add(item_vec(enc_vleff(32, 13, XA, 0), BUF_A + 2));
    run_part();
    if (u_core.trims != trims_before + 1 || u_core.last_trim_vl != 3)
      tb_error($sformatf(
               "masked vle32ff +2: %0d trims to vl %0d, one to vl 3 expected",
               u_core.trims - trims_before,
               u_core.last_trim_vl
               ));
  end

  // No active element: accepted, nothing is read or written
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), BUF_C + 64));
  add_vsetvli(32, 1, 16, 0, 0);
  run_part();
  cov_expect_accept("vle32 +2 all masked off", item_vec(enc_vle(32, 14, XA, 0), BUF_A + 2));
  cov_expect_accept("vse32 +2 all masked off", item_vec(enc_vse(32, 16, XB, 0), BUF_B + 2));

  // Across a page boundary with every active element on the second page
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), BUF_C + 128));
  add_vsetvli(32, 1, 16, 0, 0);
  run_part();
  cov_expect_fault("masked vle32 +2 second page", item_vec(enc_vle(32, 14, XA, 0), BUF_A + 4082),
                   BV_CAUSE_LOAD_MISALIGNED, 9, BUF_A + 4082 + 36);

  // Aligned again, to see the unit carries on
  u_core.add(item_vec(enc_vle(32, 15, XA), BUF_A + 64));
  u_core.add(item_vec(enc_vse(32, 15, XB), BUF_B + 512));
  finish_with_dump();
endtask

// A full page queue while the micro-TLB hits. The memory takes no read, so an older
// strided load keeps most of its element entries in the page queue, and the younger
// unit-stride loads, each across a boundary of the pages that the strided load has
// translated, fill it.
task automatic test_cov_pageq_hit();
  longint unsigned pages = MEM_FAR + 64'h20_0000;
  bit full;
  u_core.add_zero_prologue();
  for (int p = 0; p < 14; p++) fill_random(pages + 4096 * p, 4096);
  add_vsetvli(32, 1, 16, 0, 0);
  run_part();
  wait_quiet();

  for (int round = 0; round < 3; round++) begin
    ar_ready_pct = 0;
    add_vsetvli(32, 1, 14, 0, 0);
    u_core.add(item_vec(enc_vlse(32, 8, XA, XB), pages + 4 * round, 4096));
    add_vsetvli(32, 1, 16, 0, 0);
    for (int i = 0; i < 10; i++) begin
      longint unsigned va = pages + 4096 * (1 + (i + round) % 12) - 4 * (1 + i % 15);
      u_core.add(item_vec(enc_vle(32, 9 + i, XA), va));
    end
    add_fence();
    fork
      run_part();
    join_none
    wait_page_queue_full(4000, full);
    if (!full) tb_error($sformatf("round %0d: the page queue never held 16 entries", round));
    wait_cycles(40 + 20 * round);
    ar_ready_pct = 80;
    wait fork;
  end
  finish_with_dump();
endtask

// Two failing beats in one read burst are one error, reported with the first beat's code
task automatic test_cov_read_error_beats();
  int unsigned first;
  logic [1:0] codes[2][2] = '{
      '{BV_AXI_RESP_SLVERR, BV_AXI_RESP_DECERR},
      '{BV_AXI_RESP_DECERR, BV_AXI_RESP_SLVERR}
  };
  u_core.add_zero_prologue();
  fill_random(BUF_A, 4096);
  fill_random(BUF_C, 1024);
  u_core.add(item_vec(enc_vlre(8, 64, 8, XA), BUF_C));
  add_fence();
  run_part();
  wait_quiet();
  u_core.buserr_hold = 1;

  for (int round = 0; round < 2; round++) begin
    longint unsigned source = BUF_A + 1024 * round;
    int vd = 8 + 4 * round;
    first = port_errors.size();
    add_vsetvli(32, 4, 64, 0, 0);
    expect_kept(vd, '1);
    expect_kept(vd + 1, '1);
    read_error_beat[va_to_pa(source+32)] = codes[round][0];
    read_error_beat[va_to_pa(source+96)] = codes[round][1];
    u_core.add(item_vec(enc_vle(32, vd, XA), source));
    add_fence();
    run_part();
    if (port_errors.size() != first + 1)
      tb_error($sformatf(
               "round %0d: %0d failing transactions at the ports, one expected",
               round,
               port_errors.size() - first
               ));
    take_bus_error($sformatf("two failing beats, round %0d", round), first);
  end

  u_core.buserr_hold = 0;
  finish_with_dump();
  check_kept_regs();
  if (read_error_beat.size() != 0) tb_error("an injected bus error was never used");
endtask
