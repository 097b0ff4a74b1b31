// Trimmed fault-only-first loads read at once by the permutation unit

// Fault-only-first loads at every SEW and LMUL 1 to 8, trimmed at a random element K by a
// fault on the next page, each followed at once by reductions, a slide and a scalar move
// that must see vl = K. Odd rounds are masked with element K active.
task automatic test_ff_trim_reduce();
  int lmuls[4] = '{1, 2, 4, 8};
  int sews[4] = '{8, 16, 32, 64};
  scramble_pages = 1;
  u_core.add_zero_prologue();
  fill_random(BUF_B, 16 * 512);
  for (int round = 0; round < 16; round++) begin
    int sew = sews[round%4];
    int lmul = lmuls[round/4];
    int vlmax = lmul * 512 / sew;
    int bytes = sew / 8;
    bit vm = round % 2 == 0;
    int k = $urandom_range(1, vlmax - 1);
    int trims_before = u_core.trims;
    longint unsigned page = (MEM_FAR >> 12) + 16 + 4 * round;
    longint unsigned base = (page << 12) - k * bytes;
    longint unsigned table_va = MEM_TABLES + 1024 * round;
    fill_random((base & ~64'h7) - 8, k * bytes + 16);
    fault_load[page] = $urandom_range(1, 2);
    tb_note($sformatf("round %0d: e%0d m%0d, trimmed at %0d of %0d", round, sew, lmul, k, vlmax));

    add_random_registers(table_va);
    if (!vm) add_random_mask(table_va + 512, k);
    add_vsetvli(sew, lmul, vlmax, 0, 0);
    // vmor.mm v0, v0, v0 puts the unit's own write of v0 just ahead of the probe's read
    if (!vm) u_core.add(item_vec(enc_opv(6'h1a, PERM_MVV, 0, 0, 0)));
    u_core.add(item_vec(enc_vleff(sew, MEM_VD, XA, vm), base));
    u_core.add(item_vec(enc_opv(6'h00, PERM_MVV, 4, MEM_VD, 5, vm)));
    u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVV, XT, 4, 0)));
    u_core.add(item_vec(
               enc_opv(PERM_F6_SLIDEDOWN, PERM_IVX, 16, MEM_VD, XN, vm), 64'($urandom_range(0, 3))
               ));
    u_core.add(item_vec(enc_opv(6'h07, PERM_MVV, 5, 16, 4)));
    if (sew < 64) u_core.add(item_vec(enc_opv(PERM_F6_WREDSUM, PERM_IVV, 6, MEM_VD, 5, vm)));
    if (sew > 8) begin
      u_core.add(item_vec(enc_opv(PERM_F6_FREDOSUM, PERM_FVV, 7, MEM_VD, 5, vm)));
      u_core.add(item_vec(enc_opv(PERM_F6_FREDMAX, PERM_FVV, 5, 16, 7)));
    end
    u_core.add(item_vec(enc_opv(PERM_F6_WXUNARY, PERM_MVV, XT, 5, 0)));
    u_core.add(item_csr_read(12'hc20, k));
    u_core.add(item_vec(enc_vse(sew, 16, XB), BUF_B + 512 * round));
    run_part();
    if (u_core.trims != trims_before + 1 || u_core.last_trim_vl != k)
      tb_error($sformatf(
               "round %0d: vle%0dff at LMUL %0d faulting at element %0d: trimmed to %0d (%0d trims)",
               round,
               sew,
               lmul,
               k,
               u_core.last_trim_vl,
               u_core.trims - trims_before
               ));
  end
  finish_with_dump();
endtask
