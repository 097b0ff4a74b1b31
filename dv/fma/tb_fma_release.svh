// Read broadcasts of tb_fma

  // A released slice is one the micro-op still had to read, and every slice it reads is
  // released by the time it completes
  logic [63:0] unreleased[16];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < 16; t++) unreleased[t] <= '0;
    end else begin
      if (fma_rdb_valid) begin
        if ((fma_rdb_slices & ~unreleased[fma_rdb_tag]) != 0) begin
          $display("ERROR %s: read broadcast of slices %h outside the unread set %h of tag %0d",
                   group_name, fma_rdb_slices, unreleased[fma_rdb_tag], fma_rdb_tag);
          group_errors++;
        end
        unreleased[fma_rdb_tag] <= unreleased[fma_rdb_tag] & ~fma_rdb_slices;
      end
      if (fma_cmp_valid) begin
        logic [63:0] held;
        held = unreleased[fma_cmp_tag];
        if (fma_rdb_valid && fma_rdb_tag == fma_cmp_tag) held &= ~fma_rdb_slices;
        if (held != 0) begin
          $display("ERROR %s: tag %0d completed without releasing read slices %h", group_name,
                   fma_cmp_tag, held);
          group_errors++;
        end
      end
      if (seq_fma_valid && fma_ready) unreleased[seq_alu_tag] <= uop_rdset[launched];
    end
  end

