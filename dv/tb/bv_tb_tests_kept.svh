// The kept beat of a unit-stride load whose last read a bus reset took away

function automatic bit only_read_left_at(longint unsigned beat_pa);
  int unsigned count = 0;
  bit covers = 0;
  for (int i = 0; i < 32; i++) begin
    foreach (u_mem.reads_by_id[i][k]) begin
      longint unsigned first = u_mem.reads_by_id[i][k].addr & ~64'h1f;
      count++;
      if (beat_pa >= first && beat_pa < first + 32 * u_mem.reads_by_id[i][k].beats) covers = 1;
    end
  end
  return count == 1 && covers && !axi_arvalid && u_mem.writes_addr.size() == 0 &&
      u_mem.bresp_queue.size() == 0;
endfunction

// An unaligned vle8.v at e8 LMUL 8 (vl 40 to 190, starting 8 to 23 bytes into a beat)
// gets every read answered but the one that holds its last beat. While that read is the
// only transaction outstanding, axi_rst_n is low for three cycles, the shortest pulse the
// interface allows. The read fails whole, so the bytes of v8 that it covers keep their
// old values, and one bus error is reported. Once the error is taken and the unit is
// idle, twenty cycles later and with no fence, vle8.v v16 at vl 40 starts at the byte
// after the first load's last byte, inside that beat. The bus reset dropped the kept
// beat, so this load reads memory again, and every byte of v16 holds memory's bytes.
// Each round starts from freshly loaded v8 to v23, and odd rounds take vl from 120 up,
// so that the load needs more than one read.
task automatic test_reset_bus_kept_drop(int unsigned rounds);
  bus_reset_prologue();
  for (int round = 0; round < rounds; round++) begin
    int unsigned offset = $urandom_range(8, 23);
    int unsigned vl;
    longint unsigned first;
    longint unsigned second;
    longint unsigned last_beat_pa;
    longint unsigned lost_first = 0;
    longint unsigned lost_end = 0;
    longint unsigned reset_cycle;
    int unsigned lost_reads = 0;
    int unsigned waited = 0;
    int unsigned lost_bytes = 0;
    bit beat_read = 0;
    logic [511:0] v8_old[8];
    do vl = $urandom_range(round % 2 == 0 ? 40 : 120, 190); while ((offset + vl) % 32 == 0);
    first = BUF_A + 4096 * (round % 4) + 32 * $urandom_range(0, 120) + offset;
    second = first + vl;
    last_beat_pa = va_to_pa(first + vl - 1) & ~64'h1f;
    tb_note($sformatf(
            "round %0d: vle8.v v8 at %h vl %0d, vle8.v v16 at %h, %0d bytes in the beat",
            round,
            first,
            vl,
            second,
            32 - second % 32
            ));

    // Fresh registers, and a fence that drops any kept beat
    u_core.add(item_vec(enc_vlre(8, 64, 8, XA), BUF_D + 512 * (round % 8)));
    u_core.add(item_vec(enc_vlre(8, 64, 16, XA), BUF_D + 512 * ((round + 3) % 8)));
    add_fence();
    run_part();
    wait_quiet();
    start_phase();
    for (int r = 0; r < 8; r++) v8_old[r] = u_core.model.get_vreg(8 + r);

    // The first load, its last read held back
    u_mem.hold_read_at[last_beat_pa] = 1;
    add_vsetvli(8, 8, vl, 0, 0);
    u_core.add(item_vec(enc_vle(8, 8, XA), first));
    run_part();
    while (!only_read_left_at(
        last_beat_pa
    ) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (!only_read_left_at(last_beat_pa)) begin
      tb_error($sformatf(
               "round %0d: the read of the last beat is not the only one outstanding", round));
      u_mem.hold_read_at.delete();
      break;
    end
    wait_cycles($urandom_range(0, 20));
    reset_cycle = cycle;
    bus_reset_now(3);
    u_mem.hold_read_at.delete();

    // The reset took exactly that read, and its bytes of v8 keep their old values
    for (int n = phase_lost; n < u_mem.lost.size(); n++) begin
      lost_reads++;
      lost_first = u_mem.lost[n].addr & ~64'h1f;
      lost_end   = lost_first + 32 * u_mem.lost[n].beats;
      if (u_mem.lost[n].write) tb_error($sformatf("round %0d: the bus reset took a write", round));
    end
    if (lost_reads != 1)
      tb_error($sformatf(
               "round %0d: %0d transactions lost, expected the held read", round, lost_reads));
    for (int unsigned b = 0; b < vl; b++) begin
      longint unsigned pa = va_to_pa(first + b);
      if (pa >= lost_first && pa < lost_end) begin
        u_core.excuse_vreg(8 + b / 64, 64'd1 << (b % 64));
        lost_bytes++;
      end
    end

    // The error is taken and the unit goes idle, then twenty cycles pass
    waited = 0;
    while (!(bv_idle && u_mem.quiet() && u_core.bus_errors.size() > phase_reports) &&
           waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (!bv_idle || u_core.bus_errors.size() == phase_reports)
      tb_error($sformatf("round %0d: no bus error taken or the unit not idle after the reset", round
               ));
    wait_cycles(20);

    // The second load, with no fence, and the dump
    add_vsetvli(8, 8, 40, 0, 0);
    u_core.add(item_vec(enc_vle(8, 16, XA), second));
    u_core.add_dump_epilogue();
    run_part();
    wait_quiet();
    check_reset_reports();
    final_check(0);

    // v8 where the lost read was, v16 from memory, and the beat read again
    for (int unsigned b = 0; b < vl; b++) begin
      longint unsigned pa = va_to_pa(first + b);
      logic [7:0] seen = u_core.dumped_vreg(8 + b / 64) [8*(b%64)+:8];
      logic [7:0] old = v8_old[b/64][8*(b%64)+:8];
      if (pa >= lost_first && pa < lost_end && seen != old)
        tb_error($sformatf(
                 "round %0d: v8 byte %0d (va %h) of the lost read: %h, old %h",
                 round,
                 b,
                 first + b,
                 seen,
                 old
                 ));
    end
    for (int unsigned b = 0; b < 40; b++) begin
      logic [7:0] seen = u_core.dumped_vreg(16 + b / 64) [8*(b%64)+:8];
      if (seen != vmem_read(second + b))
        tb_error($sformatf(
                 "round %0d: v16 byte %0d (va %h): %h, memory %h",
                 round,
                 b,
                 second + b,
                 seen,
                 vmem_read(
                     second + b
                 )
                 ));
    end
    foreach (port_reads[n])
    if (n >= phase_reads && port_reads[n].valid_cycle > reset_cycle && port_txn_covers(
            port_reads[n], last_beat_pa
        ))
      beat_read = 1;
    if (!beat_read)
      tb_error(
          $sformatf(
          "round %0d: the beat at %h was not read again after the bus reset", round, last_beat_pa));
    tb_note($sformatf(
            "round %0d: %0d bytes of v8 lost with the read at %h, %0d beats",
            round,
            lost_bytes,
            lost_first,
            (lost_end - lost_first) / 32
            ));
    u_core.clear_vreg_excuses();
  end
endtask
