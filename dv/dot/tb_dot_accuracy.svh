// vfdot4 accuracy run of tb_dot: many groups through the unit, each against the model

  localparam int ACC_MAX_GROUPS = 64;

  logic [127:0] acc_a[ACC_MAX_GROUPS];
  logic [127:0] acc_b[ACC_MAX_GROUPS];
  logic [31:0] acc_model[ACC_MAX_GROUPS];

  function automatic void acc_put(int reg_index, int index, int nbytes, logic [31:0] value);
    int at;
    at = reg_index * 64 + index * nbytes;
    for (int k = 0; k < nbytes; k++) begin
      init_vrf[(at+k)/32][((at+k)%32)*8+:8] = value[8*k+:8];
      expect_vrf[(at+k)/32][((at+k)%32)*8+:8] = value[8*k+:8];
    end
  endfunction

  function automatic logic [31:0] acc_get(int reg_index, int index);
    int at;
    at = reg_index * 64 + index * 4;
    return u_env.vrf[at/32][(at%32)*8+:32];
  endfunction

  function automatic logic [63:0] acc_slices(int reg_index, int first_byte, int last_byte);
    logic [63:0] set;
    set = '0;
    for (int s = first_byte / 32; s <= last_byte / 32; s++) set[2*reg_index+s] = 1'b1;
    return set;
  endfunction

  // One micro-op: vd = v0, vs2 = v8, vs1 = v16, vl = count, vstart = 0
  task automatic acc_batch(input int fmt, input int count, input int out_fd, inout int errors);
    localparam int VD = 0;
    localparam int VS2 = 8;
    localparam int VS1 = 16;
    int nbytes;
    logic [4:0] flags;
    logic [4:0] all_flags;
    logic [BV_UOP_W-1:0] u;

    nbytes = (fmt == 0) ? 4 : 2;
    for (int s = 0; s < 64; s++) init_vrf[s] = {8{$urandom}};
    for (int s = 0; s < 64; s++) expect_vrf[s] = init_vrf[s];
    all_flags = '0;
    for (int g = 0; g < count; g++) begin
      for (int i = 0; i < 4; i++) begin
        acc_put(VS2, 4 * g + i, nbytes, acc_a[g][nbytes*8*i+:32] & ~(32'hffff_ffff << nbytes * 8));
        acc_put(VS1, 4 * g + i, nbytes, acc_b[g][nbytes*8*i+:32] & ~(32'hffff_ffff << nbytes * 8));
      end
      acc_model[g] = bv_ref_fp_pkg::bv_fp_dot4_fp32(2'(fmt), acc_a[g], acc_b[g], flags);
      all_flags |= flags;
    end
    for (int g = 0; g < count; g++) begin
      for (int k = 0; k < 4; k++) expect_vrf[(VD*64+4*g)/32][((VD*64+4*g)%32)*8+8*k+:8] =
          acc_model[g][8*k+:8];
    end

    u = '0;
    u[BV_UOP_UNIT_LSB+:BV_UNIT_W] = BV_UNIT_DOT;
    u[BV_UOP_OP_LSB+:BV_UOP_OP_W] = (fmt == 2) ? 6'd2 : 6'd1;
    u[BV_UOP_SEW_LSB+:BV_SEW_W] = (fmt == 0) ? BV_SEW_32 : BV_SEW_16;
    u[BV_UOP_VD_LSB+:5] = 5'(VD);
    u[BV_UOP_VS1_LSB+:5] = 5'(VS1);
    u[BV_UOP_VS2_LSB+:5] = 5'(VS2);
    u[BV_UOP_VM_BIT] = 1'b1;
    u[BV_UOP_VS1_EN_BIT] = 1'b1;
    u[BV_UOP_VS2_EN_BIT] = 1'b1;
    u[BV_UOP_VD_WR_BIT] = 1'b1;
    u[BV_UOP_VL_LSB+:BV_VL_W] = BV_VL_W'(count);
    u[BV_UOP_FRM_LSB+:BV_RM_W] = 3'($urandom);
    uop_rdset[0] = acc_slices(VS2, 0, 4 * nbytes * count - 1) |
        acc_slices(VS1, 0, 4 * nbytes * count - 1);
    uop_wrset[0] = acc_slices(VD, 0, 4 * count - 1);
    u[BV_UOP_RDSET_LSB+:64] = uop_rdset[0];
    u[BV_UOP_WRSET_LSB+:64] = uop_wrset[0];
    uops[0] = u;
    uop_flags[0] = all_flags;
    uop_text[0] = $sformatf("vfdot4 source format %0d, %0d groups", fmt, count);
    n_uops = 1;
    perf = 1'b0;

    run_group(1'b0);

    for (int g = 0; g < count; g++) begin
      logic [31:0] got;
      got = acc_get(VD, g);
      if (got !== acc_model[g]) begin
        if (errors < 20)
          $display("ERROR %s: group %0d a %h b %h gave %h, model %h", group_name, g, acc_a[g],
                   acc_b[g], got, acc_model[g]);
        errors++;
      end
      $fdisplay(out_fd, "%h %h", got, acc_model[g]);
    end
  endtask

  task automatic run_accuracy(input string path, input string out_path);
    int in_fd;
    int out_fd;
    int fmt;
    int count;
    int bounded;
    int batches;
    int groups;
    int errors;
    string text;

    in_fd  = $fopen(path, "r");
    out_fd = $fopen(out_path, "w");
    if (in_fd == 0 || out_fd == 0) begin
      $display("FAIL dot/accuracy cannot open %s or %s", path, out_path);
      return;
    end
    batches = 0;
    groups  = 0;
    errors  = 0;
    while ($fgets(text, in_fd) != 0) begin
      if (text.len() < 1 || text[0] != "B") continue;
      if ($sscanf(text, "B %d %d", fmt, count) != 2 || count < 1 || count > ACC_MAX_GROUPS) begin
        $display("FAIL dot/accuracy unreadable batch line %s", text);
        errors++;
        break;
      end
      for (int g = 0; g < count; g++) begin
        if ($fgets(text, in_fd) == 0 ||
            $sscanf(text, "A %d %h %h", bounded, acc_a[g], acc_b[g]) != 3) begin
          $display("FAIL dot/accuracy unreadable group line %s", text);
          errors++;
          break;
        end
      end
      if (errors != 0) break;
      group_name = $sformatf("accuracy_%0d", batches);
      acc_batch(fmt, count, out_fd, errors);
      batches++;
      groups += count;
    end
    $fclose(in_fd);
    $fclose(out_fd);
    if (errors != 0) $display("FAIL dot/accuracy %0d results differ from the model", errors);
    if (failed == 0 && errors == 0)
      $display("dot accuracy: run complete, %0d groups in %0d micro-ops", groups, batches);
  endtask
