// Directed self-test of the reference model

module tb_ref_model;
  import bv_ref_pkg::*;

  // Pages 0x3000 and 0x5000 fault on loads and stores, 0x6000 is an access fault
  class fault_model extends bv_ref_model;
    int unsigned page_fault[longint unsigned];

    virtual function int unsigned xlate_fault(longint unsigned va, bit is_store);
      if (page_fault.exists(va >> 12)) return page_fault[va>>12];
      return 0;
    endfunction
  endclass

  class ref_test;
    fault_model model;
    bv_ref_rsp rsp;
    int passed;
    int failed;

    // Encoders

    function logic [31:0] opv(int f6, bit vm, int vs2, int vs1, int f3, int vd);
      return {6'(f6), vm, 5'(vs2), 5'(vs1), 3'(f3), 5'(vd), 7'h57};
    endfunction

    function logic [31:0] cust(int f6, bit vm, int vs2, int vs1, int f3, int vd);
      return {6'(f6), vm, 5'(vs2), 5'(vs1), 3'(f3), 5'(vd), 7'h5b};
    endfunction

    function logic [10:0] vt(int sew_log, int lmul_code);
      return {3'b000, 3'(sew_log), 3'(lmul_code)};
    endfunction

    function logic [31:0] vsetvli(int rd, int rs1, logic [10:0] vtypei);
      return {1'b0, vtypei, 5'(rs1), 3'b111, 5'(rd), 7'h57};
    endfunction

    function logic [31:0] vsetivli(int rd, int uimm, logic [10:0] vtypei);
      return {2'b11, vtypei[9:0], 5'(uimm), 3'b111, 5'(rd), 7'h57};
    endfunction

    function logic [31:0] vsetvl(int rd, int rs1, int rs2);
      return {7'b1000000, 5'(rs2), 5'(rs1), 3'b111, 5'(rd), 7'h57};
    endfunction

    function logic [31:0] vmem(bit store, int nf, int mop, bit vm, int umop, int width, int vd);
      return {
        3'(nf - 1), 1'b0, 2'(mop), vm, 5'(umop), 5'd10, 3'(width), 5'(vd), store ? 7'h27 : 7'h07
      };
    endfunction

    // Checks

    function void check(string name, logic [511:0] got, logic [511:0] exp);
      if (got === exp) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL refmodel/%s: got %h expected %h", name, got, exp);
      end
    endfunction

    function void check_rsp(string name, int status, int cause, logic [63:0] tval, int vstart);
      check({name, " status"}, 512'(rsp.status), 512'(status));
      check({name, " cause"}, 512'(rsp.cause), 512'(cause));
      check({name, " tval"}, 512'(rsp.tval), 512'(tval));
      check({name, " vstart"}, 512'(rsp.vstart), 512'(vstart));
    endfunction

    function void run(logic [31:0] insn, logic [63:0] rs1 = 0, logic [63:0] rs2 = 0, int frm = 0,
                      int vxrm = 0, int vstart = 0);
      model.execute(insn, rs1, rs2, 3'(frm), 2'(vxrm), 9'(vstart), rsp);
    endfunction

    function void expect_illegal(string name, logic [31:0] insn, logic [63:0] rs1 = 0, int frm = 0,
                                 int vstart = 0);
      run(insn, rs1, 0, frm, 0, vstart);
      check_rsp(name, 1, 2, {32'd0, insn}, 0);
    endfunction

    function void expect_accept(string name, logic [31:0] insn, logic [63:0] rs1 = 0, int frm = 0,
                                int vstart = 0);
      run(insn, rs1, 0, frm, 0, vstart);
      check({name, " accepted"}, 512'(rsp.status), 512'(0));
    endfunction

    // Set vtype and vl directly through the instruction
    function void setvl(int sew_log, int lmul_code, int avl);
      run(vsetvli(5, 10, vt(sew_log, lmul_code)), 64'(avl));
    endfunction

    function void set_el(int rg, int i, int eb, logic [63:0] v);
      logic [511:0] r;
      r = model.get_vreg(rg);
      for (int b = 0; b < eb; b++) r[8*(i*eb+b)+:8] = v[8*b+:8];
      model.set_vreg(rg, r);
    endfunction

    function logic [63:0] get_el(int rg, int i, int eb);
      logic [511:0] r;
      logic [ 63:0] v;
      r = model.get_vreg(rg);
      v = '0;
      for (int b = 0; b < eb; b++) v[8*b+:8] = r[8*(i*eb+b)+:8];
      return v;
    endfunction

    function logic [511:0] fill32(logic [31:0] w);
      return {16{w}};
    endfunction

    // vsetvl family

    function void test_vset();
      // VLMAX for VLEN 512, rows SEW 8..64, columns mf8, mf4, mf2, m1, m2, m4, m8 (0 = vill)
      int vlmax_table[4][7] = '{
          '{8, 16, 32, 64, 128, 256, 512},
          '{0, 8, 16, 32, 64, 128, 256},
          '{0, 0, 8, 16, 32, 64, 128},
          '{0, 0, 0, 8, 16, 32, 64}
      };
      int lmul_code[7] = '{5, 6, 7, 0, 1, 2, 3};
      int vmax;
      string name;

      model.reset();
      check("reset vl", 512'(model.get_vl()), 0);
      check("reset vtype", 512'(model.get_vtype()), 512'(64'h8000_0000_0000_0000));

      for (int s = 0; s < 4; s++) begin
        for (int l = 0; l < 7; l++) begin
          vmax = vlmax_table[s][l];
          name = $sformatf("vsetvli e%0d lmul code %0d", 8 << s, lmul_code[l]);
          run(vsetvli(5, 10, vt(s, lmul_code[l])), 64'd100000);
          check({name, " avl big"}, 512'(rsp.result), 512'(vmax));
          check({name, " vl_valid"}, 512'(rsp.vl_valid), 1);
          check({name, " vtype"}, 512'(rsp.vtype),
                (vmax == 0) ? 512'(64'h8000_0000_0000_0000) : 512'(vt(s, lmul_code[l])));
          if (vmax != 0) begin
            run(vsetvli(5, 10, vt(s, lmul_code[l])), 64'(vmax - 1));
            check({name, " avl vlmax-1"}, 512'(rsp.result), 512'(vmax - 1));
            run(vsetvli(5, 10, vt(s, lmul_code[l])), 64'(vmax));
            check({name, " avl vlmax"}, 512'(rsp.result), 512'(vmax));
            run(vsetvli(5, 0, vt(s, lmul_code[l])), 64'd3);
            check({name, " rs1 x0"}, 512'(rsp.result), 512'(vmax));
          end
        end
      end

      // AVL of zero and of 2^64-1
      run(vsetvli(5, 10, vt(2, 0)), 64'd0);
      check("vsetvli avl 0", 512'(rsp.result), 0);
      run(vsetvli(5, 10, vt(2, 0)), '1);
      check("vsetvli avl all ones", 512'(rsp.result), 16);

      // rd = rs1 = x0 keeps vl at an unchanged SEW/LMUL ratio
      run(vsetvli(5, 10, vt(2, 1)), 64'd17);
      run(vsetvli(0, 0, vt(1, 0)), 64'd99);
      check("vsetvli x0,x0 keeps vl", 512'(rsp.result), 17);
      check("vsetvli x0,x0 vtype", 512'(model.get_vtype()), 512'(vt(1, 0)));

      // vsetivli
      run(vsetivli(5, 31, vt(0, 0)));
      check("vsetivli 31 e8m1", 512'(rsp.result), 31);
      run(vsetivli(5, 31, vt(3, 0)));
      check("vsetivli 31 e64m1", 512'(rsp.result), 8);
      run(vsetivli(5, 31, {3'b000, 8'b11_011_000}));
      check("vsetivli ta ma", 512'(rsp.vtype), 512'(64'hd8));

      // vsetvl, reserved vtype values set vill
      run(vsetvl(5, 10, 11), 64'd40, 64'h0000_0000_0000_0009);
      check("vsetvl e16m2", 512'(rsp.result), 40);
      check("vsetvl e16m2 vtype", 512'(rsp.vtype), 512'(64'h09));
      run(vsetvl(5, 10, 11), 64'd40, 64'h0000_0000_0000_0011);
      check("vsetvl e32m2", 512'(rsp.result), 32);
      run(vsetvl(5, 10, 11), 64'd40, 64'h0000_0000_0000_0109);
      check("vsetvl bit 8 vill", 512'(rsp.vtype), 512'(64'h8000_0000_0000_0000));
      check("vsetvl bit 8 vl", 512'(rsp.result), 0);
      check("vsetvl bit 8 model vl", 512'(model.get_vl()), 0);
      run(vsetvl(5, 10, 11), 64'd40, 64'h4);
      check("vsetvl lmul 100 vill", 512'(rsp.vtype), 512'(64'h8000_0000_0000_0000));
      run(vsetvl(5, 10, 11), 64'd40, 64'h20);
      check("vsetvl e128 vill", 512'(rsp.vtype), 512'(64'h8000_0000_0000_0000));
      run(vsetvl(5, 10, 11), 64'd40, 64'h8000_0000_0000_0010);
      check("vsetvl vill requested", 512'(rsp.vtype), 512'(64'h8000_0000_0000_0000));
      expect_illegal("vsetvl bits 29:25", vsetvl(5, 10, 11) | 32'h0200_0000);
    endfunction

    // Legality

    function void test_legal();
      model.reset();
      expect_illegal("vadd after reset", opv('h00, 1, 2, 3, 0, 4));
      expect_illegal("vle32 after reset", vmem(0, 1, 0, 1, 0, 6, 4), 64'h1000);
      expect_accept("vl1re32 after reset", vmem(0, 1, 0, 1, 8, 6, 4), 64'h1000);
      expect_accept("vmv1r after reset", opv('h27, 1, 2, 0, 3, 4));
      expect_accept("vs1r after reset", vmem(1, 1, 0, 1, 8, 0, 4), 64'h1000);

      setvl(2, 1, 32);
      expect_illegal("e32m2 misaligned vd", opv('h00, 1, 2, 4, 0, 1));
      expect_illegal("e32m2 misaligned vs2", opv('h00, 1, 3, 4, 0, 2));
      expect_illegal("masked vd v0", opv('h00, 0, 2, 4, 0, 0));
      expect_accept("masked compare into v0", opv('h18, 0, 2, 4, 0, 0));
      expect_illegal("masked vs2 v0", opv('h00, 0, 0, 4, 0, 6));
      expect_illegal("masked vs1 v0", opv('h00, 0, 2, 0, 0, 6));
      expect_illegal("vmerge.vvm vs2 v0", opv('h17, 0, 0, 4, 0, 6));
      expect_illegal("vadc.vvm vs1 v0", opv('h10, 0, 2, 0, 0, 6));
      expect_illegal("vredsum masked vs1 v0", opv('h00, 0, 2, 0, 2, 6));
      expect_accept("vredsum masked vd v0", opv('h00, 0, 2, 4, 2, 0));
      expect_accept("vcpop.m masked of v0", opv('h10, 0, 0, 5'h10, 2, 6));
      expect_accept("unmasked vs2 v0", opv('h00, 1, 0, 4, 0, 6));
      expect_illegal("compare vd inside upper source", opv('h18, 1, 2, 4, 0, 3));
      expect_illegal("vadc vm=1", opv('h10, 1, 2, 4, 0, 6));
      expect_illegal("vmv.v.v vs2 nonzero", opv('h17, 1, 2, 4, 0, 6));
      expect_illegal("vsub.vi", opv('h02, 1, 2, 4, 3, 6));
      expect_illegal("vfrec7", opv('h13, 1, 2, 5'h05, 1, 6));
      expect_illegal("vfrsqrt7", opv('h13, 1, 2, 5'h04, 1, 6));
      expect_illegal("vfadd frm 5", opv('h00, 1, 2, 4, 1, 6), 0, 5);
      expect_illegal("vfadd frm 7", opv('h00, 1, 2, 4, 1, 6), 0, 7);
      expect_illegal("vredsum vstart 1", opv('h00, 1, 2, 4, 2, 6), 0, 0, 1);
      expect_illegal("vfredosum vstart 1", opv('h03, 1, 2, 4, 1, 6), 0, 0, 1);
      expect_illegal("vcpop vstart 1", opv('h10, 1, 2, 'h10, 2, 6), 0, 0, 1);
      expect_illegal("vfirst vstart 1", opv('h10, 1, 2, 'h11, 2, 6), 0, 0, 1);
      expect_illegal("vmsbf vstart 1", opv('h14, 1, 2, 'h01, 2, 6), 0, 0, 1);
      expect_illegal("vmsif vstart 1", opv('h14, 1, 2, 'h03, 2, 6), 0, 0, 1);
      expect_illegal("vmsof vstart 1", opv('h14, 1, 2, 'h02, 2, 6), 0, 0, 1);
      expect_illegal("viota vstart 1", opv('h14, 1, 2, 'h10, 2, 6), 0, 0, 1);
      expect_illegal("vcompress vstart 1", opv('h17, 1, 2, 4, 2, 6), 0, 0, 1);
      expect_accept("vadd vstart 1", opv('h00, 1, 2, 4, 0, 6), 0, 0, 1);
      expect_illegal("vmsbf vd = vs2", opv('h14, 1, 2, 'h01, 2, 2));
      expect_illegal("vslideup vd = vs2", opv('h0e, 1, 2, 0, 4, 2));
      expect_accept("vslidedown vd = vs2", opv('h0f, 1, 2, 0, 4, 2));
      expect_illegal("vrgather vd = vs1", opv('h0c, 1, 2, 4, 0, 4));
      expect_illegal("vcompress masked", opv('h17, 0, 2, 4, 2, 6));
      expect_illegal("vmand masked", opv('h19, 0, 2, 4, 2, 6));

      // Widening and narrowing overlap at e32m1
      setvl(2, 0, 16);
      expect_accept("vwadd vd upper half = vs2", opv('h31, 1, 3, 4, 2, 2));
      expect_illegal("vwadd vd lower half = vs2", opv('h31, 1, 2, 4, 2, 2));
      expect_illegal("vwadd vd odd", opv('h31, 1, 4, 6, 2, 3));
      expect_accept("vnsrl vd = low vs2", opv('h2c, 1, 4, 0, 3, 4));
      expect_illegal("vnsrl vd = high vs2", opv('h2c, 1, 4, 0, 3, 5));
      expect_accept("vzext.vf2 at e32", opv('h12, 1, 4, 6, 2, 8));
      expect_accept("vzext.vf4 at e32", opv('h12, 1, 4, 4, 2, 8));
      expect_illegal("vzext.vf8 at e32", opv('h12, 1, 4, 2, 2, 8));

      // One register read at two EEWs by two sources, at e32m1
      expect_illegal("vwaddu.wv vs1 in vs2", opv('h34, 1, 8, 9, 2, 4));
      expect_illegal("vwadd.wv vs1 in vs2", opv('h35, 1, 8, 9, 2, 4));
      expect_illegal("vwsubu.wv vs1 = vs2", opv('h36, 1, 8, 8, 2, 4));
      expect_illegal("vwsub.wv vs1 in vs2", opv('h37, 1, 8, 9, 2, 4));
      expect_accept("vwadd.wv vs1 beside vs2", opv('h35, 1, 8, 10, 2, 4));
      expect_accept("vwadd.wx vd = vs2", opv('h35, 1, 8, 10, 6, 8));
      expect_illegal("vnsrl.wv vs1 in vs2", opv('h2c, 1, 8, 9, 0, 4));
      expect_illegal("vnsra.wv vs1 = vs2", opv('h2d, 1, 8, 8, 0, 4));
      expect_illegal("vnclipu.wv vs1 in vs2", opv('h2e, 1, 8, 9, 0, 4));
      expect_illegal("vnclip.wv vs1 in vs2", opv('h2f, 1, 8, 9, 0, 4));
      expect_accept("vnsrl.wv vs1 beside vs2", opv('h2c, 1, 8, 10, 0, 4));
      expect_accept("vnsrl.wv vd = low vs2", opv('h2c, 1, 8, 10, 0, 8));
      expect_illegal("vwmaccu.vv vs1 in vd", opv('h3c, 1, 2, 9, 2, 8));
      expect_illegal("vwmacc.vv vs2 in vd", opv('h3d, 1, 9, 2, 2, 8));
      expect_illegal("vwmaccsu.vv vs2 in vd", opv('h3f, 1, 9, 2, 2, 8));
      expect_illegal("vwmaccus.vx vs2 in vd", opv('h3e, 1, 9, 10, 6, 8));
      expect_accept("vwmacc.vv sources beside vd", opv('h3d, 1, 3, 2, 2, 8));
      expect_accept("vwmacc.vx vs2 beside vd", opv('h3d, 1, 10, 1, 6, 8));
      expect_illegal("vwredsumu vs1 = vs2", opv('h30, 1, 8, 8, 0, 4));
      expect_illegal("vwredsum vs1 = vs2", opv('h31, 1, 8, 8, 0, 4));
      expect_accept("vwredsum vs1 beside vs2", opv('h31, 1, 8, 9, 0, 4));
      expect_accept("vredsum vs1 = vs2", opv('h00, 1, 8, 8, 2, 4));
      expect_illegal("vcompress mask = data", opv('h17, 1, 8, 8, 2, 4));
      expect_accept("vcompress mask beside data", opv('h17, 1, 8, 9, 2, 4));
      expect_accept("vmseq vd = vs2", opv('h18, 1, 8, 9, 0, 8));
      expect_accept("vmacc all in one register", opv('h2d, 1, 8, 8, 2, 8));
      expect_illegal("vsuxei8 index = data", vmem(1, 1, 1, 1, 8, 0, 8), 64'h1000);
      expect_illegal("vsoxei16 index = data", vmem(1, 1, 3, 1, 8, 5, 8), 64'h1000);
      expect_accept("vsuxei32 index = data", vmem(1, 1, 1, 1, 8, 6, 8), 64'h1000);
      expect_accept("vsuxei8 index beside data", vmem(1, 1, 1, 1, 9, 0, 8), 64'h1000);
      expect_illegal("vsoxseg2ei8 index in field 1", vmem(1, 2, 3, 1, 9, 0, 8), 64'h1000);
      expect_accept("vsoxseg2ei8 index past the fields", vmem(1, 2, 3, 1, 10, 0, 8), 64'h1000);
      expect_accept("vsuxseg2ei32 index in field 1", vmem(1, 2, 1, 1, 9, 6, 8), 64'h1000);
      expect_accept("vluxei32 vd = index", vmem(0, 1, 1, 1, 8, 6, 8), 64'h1000);
`ifndef BV_NO_FP64
      expect_illegal("vfwadd.wv vs1 in vs2", opv('h34, 1, 8, 9, 1, 4));
      expect_illegal("vfwsub.wv vs1 = vs2", opv('h36, 1, 8, 8, 1, 4));
      expect_accept("vfwadd.wv vs1 beside vs2", opv('h34, 1, 8, 10, 1, 4));
      expect_illegal("vfwmacc.vv vs1 in vd", opv('h3c, 1, 2, 9, 1, 8));
      expect_illegal("vfwnmacc.vv vs2 in vd", opv('h3d, 1, 9, 2, 1, 8));
      expect_illegal("vfwmsac.vf vs2 in vd", opv('h3e, 1, 9, 0, 5, 8));
      expect_illegal("vfwnmsac.vv vs1 in vd", opv('h3f, 1, 2, 9, 1, 8));
      expect_accept("vfwmacc.vv sources beside vd", opv('h3c, 1, 3, 2, 1, 8));
      expect_illegal("vfwredusum vs1 = vs2", opv('h31, 1, 8, 8, 1, 4));
      expect_illegal("vfwredosum vs1 = vs2", opv('h33, 1, 8, 8, 1, 4));
      expect_accept("vfwredosum vs1 beside vs2", opv('h33, 1, 8, 9, 1, 4));
`endif
      setvl(2, 1, 32);
      expect_illegal("vcompress e32m2 mask in data", opv('h17, 1, 8, 9, 2, 4));
      expect_accept("vcompress e32m2 mask beside data", opv('h17, 1, 8, 10, 2, 4));
      expect_illegal("vwredsum e32m2 vs1 in vs2", opv('h31, 1, 8, 9, 0, 4));
      expect_illegal("vsuxei16 e32m2 index in data", vmem(1, 1, 1, 1, 9, 5, 8), 64'h1000);
      expect_accept("vsuxei16 e32m2 index beside data", vmem(1, 1, 1, 1, 10, 5, 8), 64'h1000);
      expect_accept("vrgather e32m2 index = data", opv('h0c, 1, 8, 8, 0, 4));
      setvl(3, 0, 8);
      expect_illegal("vwadd at e64", opv('h31, 1, 4, 6, 2, 8));
      expect_illegal("vwredsum at e64", opv('h31, 1, 4, 6, 0, 8));
      setvl(0, 0, 8);
      expect_illegal("vfadd at e8", opv('h00, 1, 4, 6, 1, 8));
      setvl(2, 3, 8);
      expect_illegal("vwadd at m8", opv('h31, 1, 8, 16, 2, 0));
      expect_illegal("vle64 at e32m8 (emul 16)", vmem(0, 1, 0, 1, 0, 7, 8), 64'h1000);
      setvl(2, 2, 8);
      expect_illegal("vlseg3e32 at m4", vmem(0, 3, 0, 1, 0, 6, 8), 64'h1000);
      setvl(2, 0, 8);
      expect_illegal("vlseg4e32 past v31", vmem(0, 4, 0, 1, 0, 6, 30), 64'h1000);
      expect_illegal("vle32 mew", vmem(0, 1, 0, 1, 0, 6, 8) | 32'h1000_0000, 64'h1000);
      expect_illegal("vle32 lumop 1", vmem(0, 1, 0, 1, 1, 6, 8), 64'h1000);
      expect_illegal("vse32ff", vmem(1, 1, 0, 1, 'h10, 6, 8), 64'h1000);
      expect_illegal("vle32 masked into v0", vmem(0, 1, 0, 0, 0, 6, 0), 64'h1000);
      expect_illegal("vse32 masked from v0", vmem(1, 1, 0, 0, 0, 6, 0), 64'h1000);
      expect_illegal("vlm eew16", vmem(0, 1, 0, 1, 'h0b, 5, 8), 64'h1000);
      expect_illegal("vl3re32", vmem(0, 3, 0, 1, 8, 6, 6), 64'h1000);
      expect_illegal("vl2re32 odd vd", vmem(0, 2, 0, 1, 8, 6, 7), 64'h1000);
      expect_illegal("vs1r eew32", vmem(1, 1, 0, 1, 8, 6, 8), 64'h1000);
      expect_illegal("vluxseg2ei32 vd over index", vmem(0, 2, 1, 1, 4, 6, 3), 64'h1000);
      expect_illegal("vmv2r odd", opv('h27, 1, 2, 1, 3, 5));
      expect_illegal("vmv3r", opv('h27, 1, 3, 2, 3, 6));
      expect_illegal("custom-2 opcode 0", 32'h0000_005b);
      expect_illegal("unknown opcode", 32'h0000_0077);

      // Removed features
`ifdef BV_NO_FP64
      setvl(3, 0, 8);
      expect_illegal("vfadd e64 without FP64", opv('h00, 1, 4, 6, 1, 8));
      setvl(2, 0, 8);
      expect_illegal("vfwadd e32 without FP64", opv('h30, 1, 4, 6, 1, 8));
`else
      setvl(3, 0, 8);
      expect_accept("vfadd e64", opv('h00, 1, 4, 6, 1, 8));
`endif
`ifdef BV_NO_FP16
      setvl(1, 0, 8);
      expect_illegal("vfadd e16 without FP16", opv('h00, 1, 4, 6, 1, 8));
      setvl(0, 0, 8);
      expect_illegal("vfwcvt.f.x.v e8 without FP16", opv('h12, 1, 4, 'h0b, 1, 8));
`else
      setvl(1, 0, 8);
      expect_accept("vfadd e16", opv('h00, 1, 4, 6, 1, 8));
      setvl(0, 0, 8);
      expect_accept("vfwcvt.f.x.v e8", opv('h12, 1, 4, 'h0b, 1, 8));
      expect_illegal("vfwcvt.x.f.v e8", opv('h12, 1, 4, 'h09, 1, 8));
`endif
    endfunction

    // vl = 0, vstart, tail and mask policy

    function void test_policy();
      logic [511:0] saved;

      for (int i = 0; i < 16; i++) begin
        set_el(1, i, 4, 32'(i));
        set_el(2, i, 4, 32'(10 * i));
      end
      model.set_vreg(3, fill32(32'hdead_beef));
      model.set_vreg(0, 512'b10110);

      // Masked add at vl 5: elements 1, 2 and 4 only
      setvl(2, 0, 5);
      run(opv('h00, 0, 2, 1, 0, 3));
      check("masked vadd status", 512'(rsp.status), 0);
      check("masked vadd v3", model.get_vreg(3), {
            {11{32'hdead_beef}}, 32'd44, 32'hdead_beef, 32'd22, 32'd11, 32'hdead_beef});
      check("masked vadd write mask", 512'(model.get_wr_mask(3)), 512'(64'h0000_0000_000f_0ff0));
      check("masked vadd other regs untouched", 512'(model.get_wr_mask(2)), 0);

      // vstart 3 unmasked: elements 3 and 4
      model.set_vreg(3, fill32(32'hdead_beef));
      run(opv('h00, 1, 2, 1, 0, 3), 0, 0, 0, 0, 3);
      check("vstart 3 vadd v3", model.get_vreg(3), {
            {11{32'hdead_beef}}, 32'd44, 32'd33, {3{32'hdead_beef}}});

      // vstart = vl and vl = 0 write nothing
      model.set_vreg(3, fill32(32'hdead_beef));
      run(opv('h00, 1, 2, 1, 0, 3), 0, 0, 0, 0, 5);
      check("vstart = vl status", 512'(rsp.status), 0);
      check("vstart = vl v3", model.get_vreg(3), fill32(32'hdead_beef));
      setvl(2, 0, 0);
      run(opv('h00, 1, 2, 1, 0, 3));
      check("vl 0 v3", model.get_vreg(3), fill32(32'hdead_beef));
      check("vl 0 write mask", 512'(model.get_wr_mask(3)), 0);
      saved = model.get_vreg(3);
      run(vmem(1, 1, 0, 1, 0, 6, 3), 64'h9000);
      check("vl 0 store writes nothing", 512'(model.store_count()), 0);
      run(opv('h00, 1, 2, 4, 2, 3));
      check("vl 0 vredsum v3", model.get_vreg(3), saved);
      run(opv('h10, 1, 2, 'h11, 2, 3));
      check("vl 0 vfirst", 512'(rsp.result), 512'(64'hffff_ffff_ffff_ffff));

      // Mask destination keeps bits past vl: vmseq.vi at e8, vl 10
      setvl(0, 0, 10);
      model.set_vreg(5, '1);
      model.set_vreg(6, '0);
      set_el(6, 1, 1, 8'd7);
      set_el(6, 9, 1, 8'd7);
      set_el(6, 10, 1, 8'd7);
      run(opv('h18, 1, 6, 7, 3, 5));
      check("vmseq.vi v5", model.get_vreg(5), {{500{1'b1}}, 12'b11_10_0000_0010});

      // Masked-off mask bits keep their value too
      model.set_vreg(5, '1);
      model.set_vreg(0, 512'h0000_0201);
      run(opv('h18, 0, 6, 7, 3, 5));
      check("masked vmseq.vi v5", model.get_vreg(5), {{511{1'b1}}, 1'b0});
      model.set_vreg(0, '0);
    endfunction

    // Loads and stores

    function void test_mem();
      logic [63:0] w;

      for (int a = 0; a < 256; a++) model.write_byte(64'h1000 + a, 8'(a));
      model.page_fault[3] = 1;
      model.page_fault[5] = 1;
      model.page_fault[6] = 2;

      // vle32 at e32m1, vl 6, unaligned tail kept
      setvl(2, 0, 6);
      model.set_vreg(8, fill32(32'hcafe_f00d));
      run(vmem(0, 1, 0, 1, 0, 6, 8), 64'h1010);
      check("vle32 status", 512'(rsp.status), 0);
      check("vle32 v8", model.get_vreg(8), {
            {10{32'hcafe_f00d}},
            32'h2726_2524,
            32'h2322_2120,
            32'h1f1e_1d1c,
            32'h1b1a_1918,
            32'h1716_1514,
            32'h1312_1110
            });

      // Masked vle8 at e8: mask 0b0101 over vl 4
      setvl(0, 0, 4);
      model.set_vreg(0, 512'b0101);
      model.set_vreg(9, '0);
      run(vmem(0, 1, 0, 0, 0, 0, 9), 64'h1001);
      check("masked vle8 v9", model.get_vreg(9), 512'h00_03_00_01);
      model.set_vreg(0, '0);

      // vle16 at e16 with vstart 2
      setvl(1, 0, 4);
      model.set_vreg(10, '0);
      run(vmem(0, 1, 0, 1, 0, 5, 10), 64'h1000, 0, 0, 0, 2);
      check("vle16 vstart 2 v10", model.get_vreg(10), 512'h0706_0504_0000_0000);

      // vle64 at e64 m2 across a register boundary: elements 7 and 8
      setvl(3, 1, 9);
      run(vmem(0, 1, 0, 1, 0, 7, 12), 64'h1000);
      check("vle64 el 7", 512'(get_el(12, 7, 8)), 512'(64'h3f3e_3d3c_3b3a_3938));
      check("vle64 el 8 in v13", 512'(get_el(13, 0, 8)), 512'(64'h4746_4544_4342_4140));

      // Strided vlse32, stride -8
      setvl(2, 0, 3);
      model.set_vreg(14, '0);
      run(vmem(0, 1, 2, 1, 0, 6, 14), 64'h1020, 64'hffff_ffff_ffff_fff8);
      check("vlse32 v14", model.get_vreg(14), 512'h13121110_1b1a1918_23222120);

      // Indexed vluxei8 with data e16: offsets 6, 0, 2
      setvl(1, 0, 3);
      model.set_vreg(15, '0);
      set_el(15, 0, 1, 8'd6);
      set_el(15, 1, 1, 8'd0);
      set_el(15, 2, 1, 8'd2);
      model.set_vreg(16, '0);
      run({vmem(0, 1, 1, 1, 0, 0, 16)} | (32'd15 << 20), 64'h1000);
      check("vluxei8 e16 v16", model.get_vreg(16), 512'h0302_0100_0706);

      // Segment vlseg2e16: fields to v17 and v18
      setvl(1, 0, 2);
      model.set_vreg(17, '0);
      model.set_vreg(18, '0);
      run(vmem(0, 2, 0, 1, 0, 5, 17), 64'h1000);
      check("vlseg2e16 field 0", model.get_vreg(17), 512'h0504_0100);
      check("vlseg2e16 field 1", model.get_vreg(18), 512'h0706_0302);

      // Unit-stride store with mask at e32
      setvl(2, 0, 3);
      model.set_vreg(0, 512'b101);
      model.set_vreg(19, {32'h3333_3333, 32'h2222_2222, 32'h1111_1111});
      run(vmem(1, 1, 0, 0, 0, 6, 19), 64'h2000);
      check("masked vse32 bytes stored", 512'(model.store_count()), 8);
      check("masked vse32 word 0", 512'(model.read_dword(64'h2000)), 512'(64'h0000_0000_1111_1111));
      check("masked vse32 word 1", 512'(model.read_dword(64'h2008)), 512'(64'h0000_0000_3333_3333));
      model.set_vreg(0, '0);

      // vlm.v and vsm.v at vl 12: two bytes, the rest of v20 kept
      setvl(0, 0, 12);
      model.set_vreg(20, '1);
      run(vmem(0, 1, 0, 1, 'h0b, 0, 20), 64'h1040);
      check("vlm v20", model.get_vreg(20), {{496{1'b1}}, 16'h4140});
      run(vmem(1, 1, 0, 1, 'h0b, 0, 20), 64'h2100);
      check("vsm bytes", 512'(model.store_count()), 2);
      check("vsm data", 512'(model.read_dword(64'h2100)), 512'(64'h4140));

      // Whole-register load and store ignore vl
      setvl(0, 0, 1);
      run(vmem(0, 2, 0, 1, 8, 7, 22), 64'h1000);
      check("vl2re64 v23 low byte", 512'(get_el(23, 0, 1)), 512'(8'h40));
      check("vl2re64 v22 top", 512'(get_el(22, 7, 8)), 512'(64'h3f3e_3d3c_3b3a_3938));
      run(vmem(1, 2, 0, 1, 8, 0, 22), 64'h2200);
      check("vs2r bytes", 512'(model.store_count()), 128);
      check("vs2r last word", 512'(model.read_dword(64'h2278)), 512'(64'h7f7e_7d7c_7b7a_7978));

      // Whole-register move
      run(opv('h27, 1, 22, 1, 3, 24));
      check("vmv2r v24", model.get_vreg(24), model.get_vreg(22));
      check("vmv2r v25", model.get_vreg(25), model.get_vreg(23));

      // Misaligned vle32
      setvl(2, 0, 4);
      model.set_vreg(26, '0);
      run(vmem(0, 1, 0, 1, 0, 6, 26), 64'h1002);
      check_rsp("misaligned vle32", 2, 4, 64'h1002, 0);
      check("misaligned vle32 v26", model.get_vreg(26), '0);
      run(vmem(1, 1, 2, 1, 0, 6, 26), 64'h2000, 64'd6);
      check_rsp("misaligned vsse32 element 1", 2, 6, 64'h2006, 1);

      // Page fault at element 4 of vle32 from 0x2ff0
      for (int a = 0; a < 16; a++) model.write_byte(64'h2ff0 + a, 8'(8'h80 + a));
      setvl(2, 0, 8);
      model.set_vreg(26, '0);
      run(vmem(0, 1, 0, 1, 0, 6, 26), 64'h2ff0);
      check_rsp("vle32 page fault", 2, 13, 64'h3000, 4);
      check("vle32 page fault v26", model.get_vreg(26), {
            32'h8f8e_8d8c, 32'h8b8a_8988, 32'h8786_8584, 32'h8382_8180});

      // Restart with vstart 4 after the page is mapped
      model.page_fault.delete(3);
      run(vmem(0, 1, 0, 1, 0, 6, 26), 64'h2ff0, 0, 0, 0, 4);
      check("vle32 restart status", 512'(rsp.status), 0);
      check("vle32 restart element 4", 512'(get_el(26, 4, 4)), 512'(32'h0000_0000));
      check("vle32 restart element 3 kept", 512'(get_el(26, 3, 4)), 512'(32'h8f8e_8d8c));
      model.page_fault[3] = 1;

      // A masked-off element never faults
      model.set_vreg(0, 512'b0000_1111);
      run(vmem(0, 1, 0, 0, 0, 6, 26), 64'h2ff0);
      check("masked-off fault element", 512'(rsp.status), 0);
      model.set_vreg(0, '0);

      // Fault-only-first: trimmed at element 4, trap at element 0
      model.set_vreg(27, '0);
      run(vmem(0, 1, 0, 1, 'h10, 6, 27), 64'h2ff0);
      check("vle32ff status", 512'(rsp.status), 0);
      check("vle32ff vl_valid", 512'(rsp.vl_valid), 1);
      check("vle32ff vl", 512'(rsp.vl), 4);
      check("vle32ff model vl", 512'(model.get_vl()), 4);
      check("vle32ff v27", model.get_vreg(27), {
            32'h8f8e_8d8c, 32'h8b8a_8988, 32'h8786_8584, 32'h8382_8180});
      setvl(2, 0, 8);
      run(vmem(0, 1, 0, 1, 'h10, 6, 27), 64'h3000);
      check_rsp("vle32ff element 0", 2, 13, 64'h3000, 0);
      check("vle32ff element 0 vl kept", 512'(model.get_vl()), 8);

      // Store fault: elements below k reach memory, none from k on
      run(vmem(1, 1, 0, 1, 0, 6, 27), 64'h4ff8);
      check_rsp("vse32 page fault", 2, 15, 64'h5000, 2);
      check("vse32 fault bytes stored", 512'(model.store_count()), 8);
      check("vse32 fault memory", 512'(model.read_dword(64'h4ff8)), 512'(64'h8786_8584_8382_8180));
      check("vse32 fault no byte at k", 512'(model.read_byte(64'h5000)), 0);

      // Access fault
      run(vmem(0, 1, 0, 1, 0, 6, 27), 64'h6000);
      check_rsp("vle32 access fault", 2, 5, 64'h6000, 0);
      run(vmem(1, 1, 0, 1, 0, 6, 27), 64'h6000);
      check_rsp("vse32 access fault", 2, 7, 64'h6000, 0);

      // Segment straddling the faulting page: segment 1 fields at 0x2ffc and 0x3000
      setvl(2, 0, 2);
      model.set_vreg(28, '0);
      model.set_vreg(29, '0);
      run(vmem(0, 2, 0, 1, 0, 6, 28), 64'h2ff4);
      check_rsp("vlseg2e32 straddle", 2, 13, 64'h3000, 1);
      check("vlseg2e32 straddle field 0", model.get_vreg(28), 512'h8786_8584);
      check("vlseg2e32 straddle field 1", model.get_vreg(29), 512'h8b8a_8988);
    endfunction

    // Integer, fixed point, mask and permutation

    function void test_int();
      setvl(0, 0, 4);
      model.set_vreg(1, 512'h80_f0_64_c8);
      model.set_vreg(2, 512'h80_20_64_64);

      // vsaddu: 0xc8+0x64 saturates, 0x64+0x64 = 0xc8, 0xf0+0x20 saturates, 0x80+0x80 saturates
      model.set_vreg(3, '0);
      run(opv('h20, 1, 1, 2, 0, 3));
      check("vsaddu e8", model.get_vreg(3), 512'hff_ff_c8_ff);
      check("vsaddu vxsat", 512'(rsp.vxsat), 1);

      // vsadd: -56+100 = 44, 100+100 sat 127, -16+32 = 16, -128-128 sat -128
      run(opv('h21, 1, 1, 2, 0, 3));
      check("vsadd e8", model.get_vreg(3), 512'h80_10_7f_2c);

      // vaaddu rnu: (200+100)/2 = 150, (100+100)/2 = 100, (240+32)/2 = 136, (128+128)/2 = 128
      run(opv('h08, 1, 1, 2, 2, 3));
      check("vaaddu e8", model.get_vreg(3), 512'h80_88_64_96);

      // vaadd.vx with 1 under each vxrm: 0xc8 (-56) + 1 = -55, halved -27.5
      setvl(0, 0, 1);
      run(opv('h09, 1, 1, 0, 6, 3), 64'd1, 0, 0, 0);
      check("vaadd rnu", 512'(get_el(3, 0, 1)), 512'(8'he5));
      run(opv('h09, 1, 1, 0, 6, 3), 64'd1, 0, 0, 1);
      check("vaadd rne", 512'(get_el(3, 0, 1)), 512'(8'he4));
      run(opv('h09, 1, 1, 0, 6, 3), 64'd1, 0, 0, 2);
      check("vaadd rdn", 512'(get_el(3, 0, 1)), 512'(8'he4));
      run(opv('h09, 1, 1, 0, 6, 3), 64'd1, 0, 0, 3);
      check("vaadd rod", 512'(get_el(3, 0, 1)), 512'(8'he5));

      // vsmul: -128 * -128 saturates to 127
      setvl(0, 0, 4);
      run(opv('h27, 1, 1, 2, 0, 3));
      check("vsmul -128*-128", 512'(get_el(3, 3, 1)), 512'(8'h7f));
      check("vsmul vxsat", 512'(rsp.vxsat), 1);
      // 100*100 = 10000, >> 7 = 78.125 -> 78
      check("vsmul 100*100", 512'(get_el(3, 1, 1)), 512'(8'd78));

      // vnclip.wi 4 at e8 from e16: 0x123 saturates to 127, -8 / 16 rounds up to 0
      setvl(0, 0, 2);
      model.set_vreg(4, 512'hfff8_1234);
      run(opv('h2f, 1, 4, 4, 3, 6), 0, 0, 0, 0);
      check("vnclip.wi el 0", 512'(get_el(6, 0, 1)), 512'(8'h7f));
      check("vnclip.wi el 1", 512'(get_el(6, 1, 1)), 512'(8'h00));
      check("vnclip.wi vxsat", 512'(rsp.vxsat), 1);

      // vdiv and vrem corner cases at e8
      setvl(0, 0, 3);
      model.set_vreg(1, 512'h07_80_07);
      model.set_vreg(2, 512'hfe_ff_00);
      run(opv('h21, 1, 1, 2, 2, 3));
      check("vdiv e8, tail kept", model.get_vreg(3), 512'h7f_fd_80_ff);
      run(opv('h23, 1, 1, 2, 2, 3));
      check("vrem e8, tail kept", model.get_vreg(3), 512'h7f_01_00_07);

      // vmulh and vmulhu: 0x80 * 0xff
      setvl(0, 0, 1);
      model.set_vreg(1, 512'h80);
      run(opv('h27, 1, 1, 0, 6, 3), 64'hff);
      check("vmulh -128*-1", 512'(get_el(3, 0, 1)), 512'(8'h00));
      run(opv('h24, 1, 1, 0, 6, 3), 64'hff);
      check("vmulhu 128*255", 512'(get_el(3, 0, 1)), 512'(8'h7f));
      run(opv('h26, 1, 1, 0, 6, 3), 64'hff);
      check("vmulhsu -128*255", 512'(get_el(3, 0, 1)), 512'(8'h80));

      // vwmaccsu at e8: vd (e16) 1000 + (-2) * 200 = 600
      model.set_vreg(1, 512'hc8);
      model.set_vreg(4, 512'd1000);
      run(opv('h3f, 1, 1, 0, 6, 4), 64'hfe);
      check("vwmaccsu.vx", 512'(get_el(4, 0, 2)), 512'(16'd600));

      // vsext.vf4 at e32
      setvl(2, 0, 2);
      model.set_vreg(1, 512'h7f_80);
      run(opv('h12, 1, 1, 5, 2, 5));
      check("vsext.vf4 el 0", 512'(get_el(5, 0, 4)), 512'(32'hffff_ff80));
      check("vsext.vf4 el 1", 512'(get_el(5, 1, 4)), 512'(32'h0000_007f));

      // Reductions: vredsum over masked elements, vredmaxu
      setvl(2, 0, 4);
      model.set_vreg(1, {32'd4, 32'd3, 32'd2, 32'd1});
      model.set_vreg(2, 512'd100);
      model.set_vreg(0, 512'b1010);
      model.set_vreg(3, fill32(32'h5555_5555));
      run(opv('h00, 0, 1, 2, 2, 3));
      check("vredsum masked", model.get_vreg(3), {{15{32'h5555_5555}}, 32'd106});
      model.set_vreg(0, '0);
      run(opv('h06, 1, 1, 2, 2, 3));
      check("vredmaxu", 512'(get_el(3, 0, 4)), 512'(32'd100));

      // Mask logic and population
      setvl(0, 0, 12);
      model.set_vreg(1, 512'hf3c);
      model.set_vreg(2, 512'h0f0);
      run(opv('h19, 1, 1, 2, 2, 3));
      check("vmand low 12 bits", 512'(model.get_vreg(3) & 512'hfff), 512'h030);
      run(opv('h10, 1, 1, 'h10, 2, 5));
      check("vcpop", 512'(rsp.result), 8);
      check("vcpop has_result", 512'(rsp.has_result), 1);
      run(opv('h10, 1, 1, 'h11, 2, 5));
      check("vfirst", 512'(rsp.result), 2);
      model.set_vreg(3, '0);
      run(opv('h14, 1, 1, 'h01, 2, 3));
      check("vmsbf", model.get_vreg(3), 512'h003);
      run(opv('h14, 1, 1, 'h03, 2, 3));
      check("vmsif", model.get_vreg(3), 512'h007);
      run(opv('h14, 1, 1, 'h02, 2, 3));
      check("vmsof", model.get_vreg(3), 512'h004);

      // viota and vid at e8
      setvl(0, 0, 6);
      model.set_vreg(1, 512'b101101);
      run(opv('h14, 1, 1, 'h10, 2, 4));
      check("viota", 512'(model.get_vreg(4) & {464'd0, 48'hffff_ffff_ffff}),
            512'h03_03_02_01_01_00);
      run(opv('h14, 1, 0, 'h11, 2, 4));
      check("vid", 512'(model.get_vreg(4) & {464'd0, 48'hffff_ffff_ffff}), 512'h05_04_03_02_01_00);

      // vmv.x.s sign-extends, vmv.s.x writes element 0 only
      setvl(1, 0, 4);
      model.set_vreg(1, 512'h1234_8001);
      run(opv('h10, 1, 1, 0, 2, 5));
      check("vmv.x.s", 512'(rsp.result), 512'(64'hffff_ffff_ffff_8001));
      model.set_vreg(6, '1);
      run(opv('h10, 1, 0, 10, 6, 6), 64'h5678_abcd);
      check("vmv.s.x", model.get_vreg(6), {{496{1'b1}}, 16'habcd});

      // Slides, gather and compress at e16, vl 4
      model.set_vreg(1, {16'd4, 16'd3, 16'd2, 16'd1});
      model.set_vreg(6, '0);
      run(opv('h0e, 1, 1, 0, 4, 6), 64'd1);
      check("vslideup.vx 1", model.get_vreg(6), {16'd3, 16'd2, 16'd1, 16'd0});
      run(opv('h0f, 1, 1, 2, 3, 6));
      check("vslidedown.vi 2 past vl", model.get_vreg(6), {16'd0, 16'd0, 16'd4, 16'd3});
      run(opv('h0f, 1, 1, 0, 6, 6), 64'd55);
      check("vslide1down.vx", model.get_vreg(6), {16'd55, 16'd4, 16'd3, 16'd2});
      model.set_vreg(2, {16'd0, 16'd200, 16'd3, 16'd1});
      run(opv('h0c, 1, 1, 2, 0, 6));
      check("vrgather.vv", model.get_vreg(6), {16'd1, 16'd0, 16'd4, 16'd2});
      model.set_vreg(6, '0);
      model.set_vreg(3, 512'b1010);
      run(opv('h17, 1, 1, 3, 2, 6));
      check("vcompress", model.get_vreg(6), {16'd4, 16'd2});

      // vadc and vmadc with carry from v0
      setvl(0, 0, 2);
      model.set_vreg(0, 512'b10);
      model.set_vreg(1, 512'hff_ff);
      run(opv('h10, 0, 1, 0, 3, 6));
      check("vadc.vim", 512'(model.get_vreg(6) & 512'hffff), 512'h00_ff);
      model.set_vreg(7, '0);
      run(opv('h11, 0, 1, 0, 3, 7));
      check("vmadc.vim", 512'(model.get_vreg(7)), 512'b10);
      model.set_vreg(0, '0);
    endfunction

    // Floating point

    function void test_fp();
      // vfmacc.vv e32: 1.5 * 2.0 + 0.25 = 3.25, masked element 1 kept
      setvl(2, 0, 2);
      model.set_vreg(1, {32'h4000_0000, 32'h3fc0_0000});
      model.set_vreg(2, {32'h4000_0000, 32'h4000_0000});
      model.set_vreg(3, {32'h3e80_0000, 32'h3e80_0000});
      model.set_vreg(0, 512'b01);
      run(opv('h2c, 0, 2, 1, 1, 3));
      check("vfmacc e32", model.get_vreg(3), {32'h3e80_0000, 32'h4050_0000});
      check("vfmacc e32 flags", 512'(rsp.fflags), 0);
      model.set_vreg(0, '0);

      // vfnmsac.vf e32: -(2.0 * 1.5) + 0.25 = -2.75
      setvl(2, 0, 1);
      model.set_vreg(3, 512'h3e80_0000);
      run(opv('h2f, 1, 2, 1, 5, 3), 64'hffff_ffff_3fc0_0000);
      check("vfnmsac.vf e32", model.get_vreg(3), 512'hc030_0000);

      // vfadd.vf with a scalar that is not NaN-boxed reads the canonical NaN
      run(opv('h00, 1, 2, 1, 5, 3), 64'h0000_0000_3f80_0000);
      check("vfadd.vf unboxed scalar", 512'(get_el(3, 0, 4)), 512'(32'h7fc0_0000));

      // Inexact: 1.0 + 2^-30 in FP32
      model.set_vreg(1, 512'h3f80_0000);
      model.set_vreg(2, 512'h3080_0000);
      run(opv('h00, 1, 2, 1, 1, 3));
      check("vfadd inexact", 512'(get_el(3, 0, 4)), 512'(32'h3f80_0000));
      check("vfadd NX", 512'(rsp.fflags), 1);
      run(opv('h00, 1, 2, 1, 1, 3), 0, 0, 3);
      check("vfadd RUP", 512'(get_el(3, 0, 4)), 512'(32'h3f80_0001));

      // vfmacc.vv e64: 3.0 * 0.5 + 1.0 = 2.5
`ifndef BV_NO_FP64
      setvl(3, 0, 1);
      model.set_vreg(1, 512'h4008_0000_0000_0000);
      model.set_vreg(2, 512'h3fe0_0000_0000_0000);
      model.set_vreg(3, 512'h3ff0_0000_0000_0000);
      run(opv('h2c, 1, 2, 1, 1, 3));
      check("vfmacc e64", 512'(get_el(3, 0, 8)), 512'(64'h4004_0000_0000_0000));
`endif

      // FP16: vfmacc 1.0 * 1.0 + 1.0 = 2.0, vfwmacc into FP32, vfmv.f.s boxes
`ifndef BV_NO_FP16
      setvl(1, 0, 1);
      model.set_vreg(1, 512'h3c00);
      model.set_vreg(2, 512'h3c00);
      model.set_vreg(3, 512'h3c00);
      run(opv('h2c, 1, 2, 1, 1, 3));
      check("vfmacc e16", 512'(get_el(3, 0, 2)), 512'(16'h4000));
      model.set_vreg(4, 512'h4000_0000);
      run(opv('h3c, 1, 2, 1, 1, 4));
      check("vfwmacc e16 to e32", 512'(get_el(4, 0, 4)), 512'(32'h4040_0000));
      run(opv('h10, 1, 3, 0, 1, 0));
      check("vfmv.f.s e16", 512'(rsp.result), 512'(64'hffff_ffff_ffff_4000));
`endif

      // Compares into a mask: 1.0 < 2.0, NaN compare raises NV for vmflt
      setvl(2, 0, 2);
      model.set_vreg(1, {32'h7fc0_0000, 32'h3f80_0000});
      model.set_vreg(5, '0);
      run(opv('h1b, 1, 1, 0, 5, 5), 64'hffff_ffff_4000_0000);
      check("vmflt.vf", 512'(model.get_vreg(5)), 512'b01);
      check("vmflt.vf NV", 512'(rsp.fflags), 512'h10);
      run(opv('h18, 1, 1, 0, 5, 5), 64'hffff_ffff_4000_0000);
      check("vmfeq.vf quiet NaN no flag", 512'(rsp.fflags), 0);

      // Conversions at e32: 2.5 to int rounds to even, rtz truncates, negative to unsigned
      // saturates with NV, and 2.5 rounded down is inexact
      setvl(2, 0, 3);
      model.set_vreg(1, {32'hbf80_0000, 32'hc020_0000, 32'h4020_0000});
      run(opv('h12, 1, 1, 'h01, 1, 6));
      check("vfcvt.x.f.v", model.get_vreg(6), {32'hffff_ffff, 32'hffff_fffe, 32'd2});
      run(opv('h12, 1, 1, 'h07, 1, 6));
      check("vfcvt.rtz.x.f.v", model.get_vreg(6), {32'hffff_ffff, 32'hffff_fffe, 32'd2});
      run(opv('h12, 1, 1, 'h00, 1, 6), 0, 0, 2);
      check("vfcvt.xu.f.v rdn", model.get_vreg(6), {32'd0, 32'd0, 32'd2});
      check("vfcvt.xu.f.v flags", 512'(rsp.fflags), 512'h11);

      // Ordered sum: 0.5 + 1.0 + 2.0 + 4.0 = 7.5
      setvl(2, 0, 3);
      model.set_vreg(1, {32'h4080_0000, 32'h4000_0000, 32'h3f80_0000});
      model.set_vreg(2, 512'h3f00_0000);
      run(opv('h03, 1, 1, 2, 1, 6));
      check("vfredosum", 512'(get_el(6, 0, 4)), 512'(32'h40f0_0000));
    endfunction

    // Strided, indexed and segment accesses, restart and fault-only-first segments
    function void test_mem2();
      setvl(1, 0, 3);
      model.set_vreg(1, {16'h3333, 16'h2222, 16'h1111});
      run(vmem(1, 1, 2, 1, 0, 5, 1), 64'h7000, 64'd6);
      check("vsse16 status", 512'(rsp.status), 0);
      check("vsse16 word 0", 512'(model.read_dword(64'h7000)), 512'(64'h2222_0000_0000_1111));
      check("vsse16 word 1", 512'(model.read_dword(64'h7008)), 512'(64'h0000_3333_0000_0000));

      // Ordered indexed store with a repeated index: the last element wins
      setvl(2, 0, 3);
      model.set_vreg(1, {32'hcccc_cccc, 32'hbbbb_bbbb, 32'haaaa_aaaa});
      model.set_vreg(2, 512'h00_04_00);
      run(vmem(1, 1, 3, 1, 2, 0, 1), 64'h7100);
      check("vsoxei8 repeated index", 512'(model.read_dword(64'h7100)),
            512'(64'hbbbb_bbbb_cccc_cccc));
      check("vsoxei8 modeled", 512'(model.get_unmodeled()), 0);
      run(vmem(1, 1, 1, 1, 2, 0, 1), 64'h7100);
      check("vsuxei8 repeated index unmodeled", 512'(model.get_unmodeled()), 1);
      model.set_vreg(2, 512'h08_04_00);
      run(vmem(1, 1, 1, 1, 2, 0, 1), 64'h7100);
      check("vsuxei8 distinct modeled", 512'(model.get_unmodeled()), 0);

      // Segment store of three fields at e8
      setvl(0, 0, 2);
      model.set_vreg(3, 512'h11_10);
      model.set_vreg(4, 512'h21_20);
      model.set_vreg(5, 512'h31_30);
      run(vmem(1, 3, 0, 1, 0, 0, 3), 64'h7200);
      check("vsseg3e8", 512'(model.read_dword(64'h7200)), 512'(64'h0000_3121_1130_2010));

      // Strided store with stride 0 writes in element order
      setvl(2, 0, 3);
      run(vmem(1, 1, 2, 1, 0, 6, 1), 64'h7300, 64'd0);
      check("vsse32 stride 0 bytes", 512'(model.store_count()), 12);
      check("vsse32 stride 0 last wins", 512'(model.read_dword(64'h7300)), 512'(64'hcccc_cccc));

      // Whole-register load restarted at element 3
      model.set_vreg(6, fill32(32'hdead_beef));
      run(vmem(0, 1, 0, 1, 8, 6, 6), 64'h1000, 0, 0, 0, 3);
      check("vl1re32 vstart 3 el 2 kept", 512'(get_el(6, 2, 4)), 512'(32'hdead_beef));
      check("vl1re32 vstart 3 el 3", 512'(get_el(6, 3, 4)), 512'(32'h0f0e_0d0c));
      check("vl1re32 vstart 3 write mask", 512'(model.get_wr_mask(6)),
            512'(64'hffff_ffff_ffff_f000));

      // Indexed load faulting at element 1 (base + 0x2000 is on page 3)
      setvl(2, 0, 2);
      model.set_vreg(7, '0);
      model.set_vreg(9, {16'h2000, 16'h0004});
      run(vmem(0, 1, 1, 1, 9, 5, 7), 64'h1000);
      check_rsp("vluxei16 fault", 2, 13, 64'h3000, 1);
      check("vluxei16 fault el 0", model.get_vreg(7), 512'h0706_0504);

      // Misaligned index
      model.set_vreg(9, {16'h0002, 16'h0004});
      run(vmem(0, 1, 3, 1, 9, 5, 7), 64'h1000);
      check_rsp("vloxei16 misaligned", 2, 4, 64'h1002, 1);

      // Strided load faulting at element 2
      setvl(3, 0, 4);
      run(vmem(0, 1, 2, 1, 0, 7, 10), 64'h2fe0, 64'd16);
      check_rsp("vlse64 fault", 2, 13, 64'h3000, 2);

      // Strided and indexed segment loads at e16
      setvl(1, 0, 2);
      run(vmem(0, 2, 2, 1, 0, 5, 20), 64'h1000, 64'd8);
      check("vlsseg2e16 field 0", model.get_vreg(20) & 512'hffff_ffff, 512'h0908_0100);
      check("vlsseg2e16 field 1", model.get_vreg(21) & 512'hffff_ffff, 512'h0b0a_0302);
      model.set_vreg(22, 512'h04_10);
      run(vmem(0, 2, 1, 1, 22, 0, 24), 64'h1000);
      check("vluxseg2ei8 field 0", model.get_vreg(24) & 512'hffff_ffff, 512'h0504_1110);
      check("vluxseg2ei8 field 1", model.get_vreg(25) & 512'hffff_ffff, 512'h0706_1312);

      // Fault-only-first segment load trimmed at segment 2
      setvl(2, 0, 4);
      model.set_vreg(12, '0);
      model.set_vreg(13, '0);
      run(vmem(0, 2, 0, 1, 'h10, 6, 12), 64'h2ff0);
      check("vlseg2e32ff status", 512'(rsp.status), 0);
      check("vlseg2e32ff vl", 512'(rsp.vl), 2);
      check("vlseg2e32ff field 0", model.get_vreg(12), {32'h8b8a_8988, 32'h8382_8180});
      check("vlseg2e32ff field 1", model.get_vreg(13), {32'h8f8e_8d8c, 32'h8786_8584});
    endfunction

    // Segment faults, index wrap-around and fault-only-first cases of the interface
    // specification's trap rules
    function void test_mem3();
      for (int a = 0; a < 32; a++) model.write_byte(64'h2fe0 + a, 8'(8'h40 + a));

      // vlseg4e32 whose segment 1 has fields 0 and 1 below page 3: no field of it written
      setvl(2, 0, 4);
      for (int f = 0; f < 4; f++) model.set_vreg(8 + f, '1);
      run(vmem(0, 4, 0, 1, 0, 6, 8), 64'h2fe8);
      check_rsp("vlseg4e32 mid-segment", 2, 13, 64'h3000, 1);
      check("vlseg4e32 mid-segment field 0", model.get_vreg(8), {{480{1'b1}}, 32'h4b4a_4948});
      check("vlseg4e32 mid-segment field 1", model.get_vreg(9), {{480{1'b1}}, 32'h4f4e_4d4c});
      check("vlseg4e32 mid-segment field 2", model.get_vreg(10), {{480{1'b1}}, 32'h5352_5150});
      check("vlseg4e32 mid-segment field 3", model.get_vreg(11), {{480{1'b1}}, 32'h5756_5554});

      // The store form stores segment 0 only
      run(vmem(1, 4, 0, 1, 0, 6, 8), 64'h2fe8);
      check_rsp("vsseg4e32 mid-segment", 2, 15, 64'h3000, 1);
      check("vsseg4e32 mid-segment bytes", 512'(model.store_count()), 16);

      // Strided segment: segment 2 has its field 1 on page 5
      setvl(1, 0, 4);
      run(vmem(0, 2, 2, 1, 0, 5, 12), 64'h4ffe - 2 * 64'h400, 64'h400);
      check_rsp("vlsseg2e16 field 1 faults", 2, 13, 64'h5000, 2);

      // Index EEW 32 is zero-extended, then the address wraps at 2^64
      setvl(2, 0, 2);
      model.set_vreg(14, {32'h8000_0004, 32'h8000_0010});
      run(vmem(0, 1, 1, 1, 14, 6, 15), 64'hffff_ffff_8000_1000);
      check("vluxei32 zero-extended index", 512'(model.get_vreg(15)),
            512'(64'h0706_0504_1312_1110));
      setvl(3, 0, 1);
      model.set_vreg(14, 512'(64'hffff_ffff_ffff_f008));
      run(vmem(0, 1, 3, 1, 14, 7, 15), 64'h2000);
      check("vloxei64 wrapped index", 512'(get_el(15, 0, 8)), 512'(64'h0f0e_0d0c_0b0a_0908));

      // Fault-only-first from vstart 3 faulting at element 3 trims to 3, no trap
      setvl(2, 0, 8);
      run(vmem(0, 1, 0, 1, 'h10, 6, 16), 64'h3000 - 12, 0, 0, 0, 3);
      check("vle32ff vstart 3 status", 512'(rsp.status), 0);
      check("vle32ff vstart 3 vl", 512'({rsp.vl_valid, rsp.vl}), 512'({1'b1, 10'd3}));

      // Element 0 masked off, first active element 2 on the faulting page: trimmed to 2
      setvl(2, 0, 8);
      model.set_vreg(0, 512'b1100);
      run(vmem(0, 1, 0, 0, 'h10, 6, 16), 64'h3000 - 8);
      check("masked vle32ff vl", 512'({rsp.status, rsp.vl_valid, rsp.vl}),
            512'({2'd0, 1'b1, 10'd2}));

      // Misaligned base, element 0 masked off: the first active element ends the load
      setvl(2, 0, 8);
      run(vmem(0, 1, 0, 0, 'h10, 6, 16), 64'h1002);
      check("misaligned masked vle32ff vl", 512'({rsp.status, rsp.vl_valid, rsp.vl}),
            512'({2'd0, 1'b1, 10'd2}));
      model.set_vreg(0, '0);

      // Fault-only-first with vstart >= vl and without a fault leaves vl alone
      setvl(2, 0, 8);
      run(vmem(0, 1, 0, 1, 'h10, 6, 16), 64'h3000, 0, 0, 0, 8);
      check("vle32ff vstart = vl", 512'({rsp.status, rsp.vl_valid}), 0);
      run(vmem(0, 1, 0, 1, 'h10, 6, 16), 64'h1000);
      check("vle32ff no fault", 512'({rsp.status, rsp.vl_valid, model.get_vl()}), 512'(8));

      // Ordered segment store with a repeated index: the later segment wins field by field
      setvl(0, 0, 2);
      model.set_vreg(20, 512'h22_11);
      model.set_vreg(21, 512'h44_33);
      model.set_vreg(22, 512'h00_00);
      run(vmem(1, 2, 3, 1, 22, 0, 20), 64'h7400);
      check("vsoxseg2ei8 repeated", 512'(model.read_dword(64'h7400) & 64'hffff), 512'(16'h4422));
      run(vmem(1, 2, 1, 1, 22, 0, 20), 64'h7400);
      check("vsuxseg2ei8 repeated unmodeled", 512'(model.get_unmodeled()), 1);

      // Zero stride load: every element the same
      setvl(3, 0, 3);
      run(vmem(0, 1, 2, 1, 0, 7, 23), 64'h1008, 0);
      check("vlse64 stride 0", 512'(model.get_vreg(23)) & {320'd0, {192{1'b1}}},
            {320'd0, {3{64'h0f0e_0d0c_0b0a_0908}}});
    endfunction

    // Unordered FP sum tree
    function void test_tree();
      setvl(2, 0, 4);
      model.set_vreg(1, {32'hcb80_0000, 32'h3f80_0000, 32'h3f80_0000, 32'h4b80_0000});
      model.set_vreg(2, 512'h0);
      model.set_vreg(3, fill32(32'h5555_5555));

      // (2^24 + 1) + (1 - 2^24) = 1 in the tree, where the ordered sum gives 0
      run(opv('h01, 1, 1, 2, 1, 3));
      check("vfredusum tree", model.get_vreg(3), {{15{32'h5555_5555}}, 32'h3f80_0000});
      check("vfredusum tree NX", 512'(rsp.fflags), 1);
      check("vfredusum modeled", 512'(model.get_unmodeled()), 0);
      run(opv('h03, 1, 1, 2, 1, 3));
      check("vfredosum same data", 512'(get_el(3, 0, 4)), 512'(32'h0));

      // Element 3 masked off: x2 passes up and 2^24 + 1 rounds to 2^24
      model.set_vreg(0, 512'b0111);
      run(opv('h01, 0, 1, 2, 1, 3));
      check("vfredusum masked", 512'(get_el(3, 0, 4)), 512'(32'h4b80_0000));

      // A single active -0 with vs1[0] = -0 keeps its sign
      setvl(2, 0, 3);
      model.set_vreg(0, 512'b010);
      model.set_vreg(1, {32'h3f80_0000, 32'h8000_0000, 32'h3f80_0000});
      model.set_vreg(2, 512'h8000_0000);
      run(opv('h01, 0, 1, 2, 1, 3));
      check("vfredusum -0", 512'(get_el(3, 0, 4)), 512'(32'h8000_0000));

      // No active element: vs1[0] is copied
      model.set_vreg(0, '0);
      model.set_vreg(2, 512'h7f80_0001);
      run(opv('h01, 0, 1, 2, 1, 3));
      check("vfredusum none active", 512'(get_el(3, 0, 4)), 512'(32'h7f80_0001));
      check("vfredusum none active flags", 512'(rsp.fflags), 0);

`ifndef BV_NO_FP16
      // vfwredusum at e16: 1 + 2 + 3 in FP32 from FP16 elements
      setvl(1, 0, 3);
      model.set_vreg(1, {16'h4200, 16'h4000, 16'h3c00});
      model.set_vreg(2, 512'h3f80_0000);
      run(opv('h31, 1, 1, 2, 1, 4));
      check("vfwredusum e16", 512'(get_el(4, 0, 4)), 512'(32'h40e0_0000));
`endif
    endfunction

    // Slides, gathers, vcompress, reductions and scalar moves, with the examples of the
    // permutation unit's results section
    function void test_perm();
      logic [511:0] source;
      logic [511:0] old;
      for (int i = 0; i < 16; i++) source[32*i+:32] = 32'h1000 + i;
      old = fill32(32'hdead_beef);
      setvl(2, 0, 16);

      // vslidedown.vi v1, v2, 14 gives v2[14], v2[15], then zeros
      model.set_vreg(2, source);
      model.set_vreg(1, old);
      run(opv('h0f, 1, 2, 14, 3, 1));
      check("vslidedown.vi 14", model.get_vreg(1), {448'd0, 32'h100f, 32'h100e});

      // vslideup.vx by 2^63 leaves vd; by 3 keeps the three lowest
      model.set_vreg(1, old);
      run(opv('h0e, 1, 2, 10, 4, 1), 64'h8000_0000_0000_0000);
      check("vslideup.vx 2^63", model.get_vreg(1), old);
      run(opv('h0e, 1, 2, 10, 4, 1), 64'd3);
      check("vslideup.vx 3", model.get_vreg(1), {source[415:0], old[95:0]});
      expect_illegal("vslideup vd = vs2", opv('h0e, 1, 2, 10, 4, 2), 64'd1);

      // vslidedown reads source elements between vl and VLMAX
      setvl(2, 0, 4);
      model.set_vreg(1, old);
      run(opv('h0f, 1, 2, 10, 4, 1), 64'd10);
      check("vslidedown past vl", model.get_vreg(1), {old[511:128], 32'h100d, 32'h100c,
                                                        32'h100b, 32'h100a});
      run(opv('h0f, 1, 2, 10, 4, 1), 64'd16);
      check("vslidedown VLMAX", model.get_vreg(1), {old[511:128], 128'd0});

      // vslide1down puts the scalar at vl - 1, vfslide1up an unboxed scalar as the canonical NaN
      run(opv('h0f, 1, 2, 10, 6, 1), 64'hffff_ffff_8765_4321);
      check("vslide1down", model.get_vreg(1), {old[511:128], 32'h8765_4321, 32'h1003, 32'h1002,
                                                32'h1001});
      run(opv('h0e, 1, 2, 1, 5, 1), 64'h0000_0000_3f80_0000);
      check("vfslide1up unboxed", model.get_vreg(1), {old[511:128], 32'h1002, 32'h1001, 32'h1000,
                                                       32'h7fc0_0000});

      // Gather indices are compared with VLMAX, not vl
      model.set_vreg(3, {32'd0, 32'd16, 32'd9, 32'd5});
      run(opv('h0c, 1, 2, 3, 0, 1));
      check("vrgather.vv", model.get_vreg(1), {old[511:128], 32'h1000, 32'd0, 32'h1009, 32'h1005}
            );
      run(opv('h0c, 1, 2, 10, 4, 1), 64'h1_0000_0002);
      check("vrgather.vx 2^32 + 2", model.get_vreg(1), {old[511:128], 128'd0});
      model.set_vreg(3, {16'd1, 16'hffff, 16'd15, 16'd3});
      run(opv('h0e, 1, 2, 3, 0, 1));
      check("vrgatherei16", model.get_vreg(1), {old[511:128], 32'h1001, 32'd0, 32'h100f,
                                                 32'h1003});
      expect_illegal("vrgather vd = vs1", opv('h0c, 1, 2, 1, 0, 1));

      // vcompress packs the selected elements and keeps the rest
      model.set_vreg(3, 512'b1010);
      run(opv('h17, 1, 2, 3, 2, 1));
      check("vcompress", model.get_vreg(1), {old[511:128], 32'h1001, 32'd0, 32'h1003, 32'h1001});
      expect_illegal("vcompress masked", opv('h17, 0, 2, 3, 2, 1));
      expect_illegal("vcompress vstart", opv('h17, 1, 2, 3, 2, 1), 0, 0, 1);

      // Reductions: nothing active copies vs1[0] bit for bit, vl = 0 writes nothing
      model.set_vreg(0, '0);
      model.set_vreg(4, {32'h1, 32'h7f80_0001});
      model.set_vreg(1, old);
      run(opv('h03, 0, 2, 4, 1, 1));
      check("vfredosum none active", model.get_vreg(1), {old[511:32], 32'h7f80_0001});
      check("vfredosum none active flags", 512'(rsp.fflags), 0);
      run(opv('h03, 1, 2, 4, 1, 1));
      check("vfredosum sNaN vs1", 512'(get_el(1, 0, 4)), 512'(32'h7fc0_0000));
      check("vfredosum sNaN vs1 NV", 512'(rsp.fflags), 512'(5'h10));
      expect_illegal("vredsum vstart", opv('h00, 1, 2, 4, 2, 1), 0, 0, 2);
      setvl(2, 0, 0);
      model.set_vreg(1, old);
      run(opv('h00, 1, 2, 4, 2, 1));
      check("vredsum vl 0", model.get_vreg(1), old);

      // Ordered sums of signed zeros: -0 + -0 = -0, +0 + -0 = +0 except under RDN
      setvl(2, 0, 3);
      model.set_vreg(2, {32'h8000_0000, 32'h8000_0000, 32'h8000_0000});
      model.set_vreg(4, 512'h8000_0000);
      run(opv('h03, 1, 2, 4, 1, 1));
      check("vfredosum -0", 512'(get_el(1, 0, 4)), 512'(32'h8000_0000));
      model.set_vreg(4, 512'h0);
      run(opv('h03, 1, 2, 4, 1, 1));
      check("vfredosum +0 -0 RNE", 512'(get_el(1, 0, 4)), 512'(32'h0));
      run(opv('h03, 1, 2, 4, 1, 1), 0, 0, 2);
      check("vfredosum +0 -0 RDN", 512'(get_el(1, 0, 4)), 512'(32'h8000_0000));

      // An inactive signaling NaN neither joins the sum nor raises NV
      model.set_vreg(2, {32'h3f80_0000, 32'h7f80_0001, 32'h3f80_0000});
      model.set_vreg(0, 512'b101);
      run(opv('h03, 0, 2, 4, 1, 1));
      check("vfredosum inactive sNaN", 512'(get_el(1, 0, 4)), 512'(32'h4000_0000));
      check("vfredosum inactive sNaN flags", 512'(rsp.fflags), 0);
      run(opv('h03, 1, 2, 4, 1, 1));
      check("vfredosum active sNaN", 512'(get_el(1, 0, 4)), 512'(32'h7fc0_0000));
      check("vfredosum active sNaN NV", 512'(rsp.fflags), 512'(5'h10));

      // vfredmin: -0 is below +0
      model.set_vreg(2, {32'h0, 32'h8000_0000, 32'h0});
      run(opv('h05, 1, 2, 4, 1, 1));
      check("vfredmin -0", 512'(get_el(1, 0, 4)), 512'(32'h8000_0000));

      // Widening integer sum at SEW 8: -1 + -1 + 255 sign- and zero-extended
      setvl(0, 0, 3);
      model.set_vreg(2, 512'hff_ff_ff);
      model.set_vreg(4, 512'h0100);
      run(opv('h31, 1, 2, 4, 0, 1));
      check("vwredsum", 512'(get_el(1, 0, 2)), 512'(16'h00fd));
      run(opv('h30, 1, 2, 4, 0, 1));
      check("vwredsumu", 512'(get_el(1, 0, 2)), 512'(16'h03fd));

      // Scalar moves: sign extension, NaN boxing, vl = 0
      setvl(1, 0, 0);
      model.set_vreg(2, 512'h8001);
      run(opv('h10, 1, 2, 0, 2, 5));
      check("vmv.x.s vl 0", rsp.result, 512'(64'hffff_ffff_ffff_8001));
      model.set_vreg(1, old);
      run(opv('h10, 1, 0, 10, 6, 1), 64'h1234);
      check("vmv.s.x vl 0", model.get_vreg(1), old);
`ifndef BV_NO_FP16
      run(opv('h10, 1, 2, 0, 1, 5));
      check("vfmv.f.s", rsp.result, 512'(64'hffff_ffff_ffff_8001));
      setvl(1, 0, 2);
      run(opv('h10, 1, 0, 1, 5, 1), 64'hffff_fffe_ffff_3c00);
      check("vfmv.s.f unboxed", model.get_vreg(1), {old[511:16], 16'h7e00});
`endif
    endfunction

    // vftrv4, vfdot4, vfdot4bf
    function void test_custom();
      logic [511:0] matrix;
      logic [511:0] vertices;
      logic [511:0] result;

      check("vftrv4 encoding", 512'(cust('h00, 1, 8, 12, 1, 4)), 512'(32'h0286_125b));
      check("vfdot4 encoding", 512'(cust('h01, 1, 8, 16, 1, 2)), 512'(32'h0688_115b));

      matrix = {
        32'h3f80_0000,
        32'h0,
        32'h0,
        32'h0,
        32'h40e0_0000,
        32'h3f80_0000,
        32'h0,
        32'h0,
        32'h40c0_0000,
        32'h0,
        32'h3f80_0000,
        32'h0,
        32'h40a0_0000,
        32'h0,
        32'h0,
        32'h3f80_0000
      };
      vertices = {
        {8{32'h0}},
        32'h3f80_0000,
        32'h0,
        32'h0,
        32'h0,
        32'h3f80_0000,
        32'h4040_0000,
        32'h4000_0000,
        32'h3f80_0000
      };
      result = {
        {8{32'hdead_beef}},
        32'h3f80_0000,
        32'h40e0_0000,
        32'h40c0_0000,
        32'h40a0_0000,
        32'h3f80_0000,
        32'h4120_0000,
        32'h4100_0000,
        32'h40c0_0000
      };
      model.set_vreg(12, matrix);
      model.set_vreg(8, vertices);
      model.set_vreg(4, fill32(32'hdead_beef));
      setvl(2, 0, 8);
`ifdef BV_NO_DOT
      expect_illegal("vftrv4 without DOT", cust('h00, 1, 8, 12, 1, 4));
      expect_illegal("vfdot4 without DOT", cust('h01, 1, 8, 16, 1, 2));
`else
      run(cust('h00, 1, 8, 12, 1, 4), 0, 0, 7);
      check("vftrv4 status, frm ignored", 512'(rsp.status), 0);
      check("vftrv4 two vertices", model.get_vreg(4), result);
      check("vftrv4 flags", 512'(rsp.fflags), 0);

      // In place, and restarted at the second vertex
      run(cust('h00, 1, 8, 12, 1, 8));
      check("vftrv4 vd = vs2", model.get_vreg(8), {{8{32'h0}}, result[255:0]});
      model.set_vreg(8, vertices);
      model.set_vreg(4, fill32(32'hdead_beef));
      run(cust('h00, 1, 8, 12, 1, 4), 0, 0, 0, 0, 4);
      check("vftrv4 vstart 4", model.get_vreg(4), {
            {8{32'hdead_beef}}, result[255:128], {4{32'hdead_beef}}});

      expect_illegal("vftrv4 vstart 2", cust('h00, 1, 8, 12, 1, 4), 0, 0, 2);
      expect_illegal("vftrv4 masked", cust('h00, 0, 8, 12, 1, 4));
      expect_illegal("vftrv4 funct3 0", cust('h00, 1, 8, 12, 0, 4));
      expect_illegal("custom funct6 2", cust('h02, 1, 8, 12, 1, 4));
      setvl(2, 0, 6);
      expect_illegal("vftrv4 vl 6", cust('h00, 1, 8, 12, 1, 4));
      setvl(2, 1, 8);
      expect_illegal("vftrv4 vs1 inside vd", cust('h00, 1, 8, 5, 1, 4));
      expect_accept("vftrv4 vs1 inside vs2", cust('h00, 1, 8, 9, 1, 4));
      setvl(1, 0, 8);
      expect_illegal("vftrv4 e16", cust('h00, 1, 8, 12, 1, 4));

      // vfdot4 e32: products 2, -2, 1, 0 give exactly 1, then 1 + 2 + 3 + 4
      setvl(2, 0, 2);
      model.set_vreg(8, {
                     32'h4080_0000,
                     32'h4040_0000,
                     32'h4000_0000,
                     32'h3f80_0000,
                     32'h0,
                     32'h3f80_0000,
                     32'hc000_0000,
                     32'h4000_0000
                     });
      model.set_vreg(16, fill32(32'h3f80_0000));
      model.set_vreg(2, fill32(32'hdead_beef));
      run(cust('h01, 1, 8, 16, 1, 2), 0, 0, 5);
      check("vfdot4 e32", model.get_vreg(2), {{14{32'hdead_beef}}, 32'h4120_0000, 32'h3f80_0000});
      check("vfdot4 e32 flags", 512'(rsp.fflags), 0);
      run(cust('h01, 1, 8, 16, 1, 2), 0, 0, 0, 0, 1);
      check("vfdot4 vstart 1", 512'(rsp.status), 0);
      expect_illegal("vfdot4 vd over vs2", cust('h01, 1, 8, 16, 1, 8));
      expect_illegal("vfdot4 vs2 misaligned", cust('h01, 1, 6, 16, 1, 2));
      expect_illegal("vfdot4bf e32", cust('h01, 1, 8, 16, 2, 2));
      setvl(2, 2, 8);
      expect_illegal("vfdot4 e32 m4", cust('h01, 1, 8, 16, 1, 2));
      setvl(0, 0, 8);
      expect_illegal("vfdot4 e8", cust('h01, 1, 8, 16, 1, 2));

      // FP16 and BF16 sources at e16
      setvl(1, 0, 1);
      model.set_vreg(8, {16'h4400, 16'h4200, 16'h4000, 16'h3c00});
      model.set_vreg(16, {4{16'h3c00}});
      model.set_vreg(2, '0);
`ifdef BV_NO_FP16
      expect_illegal("vfdot4 e16 without FP16", cust('h01, 1, 8, 16, 1, 2));
      expect_illegal("vfdot4bf without FP16", cust('h01, 1, 8, 16, 2, 2));
`else
      run(cust('h01, 1, 8, 16, 1, 2));
      check("vfdot4 e16", model.get_vreg(2), 512'h4120_0000);
      model.set_vreg(8, {16'h4080, 16'h4040, 16'h4000, 16'h3f80});
      model.set_vreg(16, {4{16'h3f00}});
      run(cust('h01, 1, 8, 16, 2, 2));
      check("vfdot4bf", model.get_vreg(2), 512'h40a0_0000);
`endif
`endif
    endfunction

    // Replay of a reference ISS run, checked against its final state
    function void replay(string path);
      int fd;
      string line;
      string kw;
      string name;
      int n;
      logic [63:0] seq;
      logic [63:0] pc;
      logic [63:0] insn;
      logic [63:0] op1;
      logic [63:0] op2;
      logic [63:0] frm;
      logic [63:0] vxrm;
      logic [63:0] vstart;
      logic [63:0] kind;
      logic [63:0] result;
      logic [63:0] addr;
      logic [63:0] data;
      logic [63:0] csr;
      logic [511:0] vreg;
      logic [4:0] fflags;
      bit vxsat;

      fd = $fopen(path, "r");
      if (fd == 0) begin
        failed++;
        $display("FAIL refmodel/replay: cannot open %s", path);
        return;
      end
      model.clear_state();
      fflags = '0;
      vxsat  = 0;
      while ($fgets(
          line, fd
      ) > 0) begin
        if (line.len() < 2 || line[0] == "#") continue;
        void'($sscanf(line, "%s", kw));
        case (kw)
          "MI": begin
            void'($sscanf(line, "MI %h %h", addr, data));
            model.load_image(addr, data);
          end
          "S": begin
            void'($sscanf(line, "S %h %h %h %h", seq, addr, n, data));
            for (int b = 0; b < n; b++) model.write_byte(addr + b, data[8*b+:8]);
          end
          "C": begin
            void'($sscanf(line, "C %h %h %h %h", seq, csr, op1, op2));
            name = $sformatf("%s seq %0h csr %0h", path, seq, csr);
            case (csr)
              'h001, 'h003: begin
                check({name, " fflags"}, 512'(op1[4:0]), 512'(fflags));
                fflags = op2[4:0];
              end
              'h009, 'h00f: begin
                check({name, " vxsat"}, 512'(op1[0]), 512'(vxsat));
                vxsat = op2[0];
              end
              'hc20:   check({name, " vl"}, 512'(op1), 512'(model.get_vl()));
              'hc21:   check({name, " vtype"}, 512'(op1), 512'(model.get_vtype()));
              default: ;
            endcase
          end
          "V": begin
            void'($sscanf(
                line,
                "V %h %h %h %h %h %h %h %h %h %h",
                seq,
                pc,
                insn,
                op1,
                op2,
                frm,
                vxrm,
                vstart,
                kind,
                result
            ));
            model.execute(insn[31:0], op1, op2, frm[2:0], vxrm[1:0], vstart[8:0], rsp);
            name = $sformatf("%s seq %0h insn %h", path, seq, insn[31:0]);
            fflags |= rsp.fflags;
            vxsat |= rsp.vxsat;
            if (kind <= 2) check({name, " accepted"}, 512'(rsp.status), 0);
            if (kind == 1 || kind == 2) check({name, " result"}, 512'(rsp.result), 512'(result));
          end
          "FVL": begin
            void'($sscanf(line, "FVL %h", data));
            check({path, " final vl"}, 512'(model.get_vl()), 512'(data));
          end
          "FVTYPE": begin
            void'($sscanf(line, "FVTYPE %h", data));
            check({path, " final vtype"}, 512'(model.get_vtype()), 512'(data));
          end
          "FFLAGS": begin
            void'($sscanf(line, "FFLAGS %h", data));
            check({path, " final fflags"}, 512'(fflags), 512'(data[4:0]));
          end
          "FVXSAT": begin
            void'($sscanf(line, "FVXSAT %h", data));
            check({path, " final vxsat"}, 512'(vxsat), 512'(data[0]));
          end
          "FVREG": begin
            void'($sscanf(line, "FVREG %h %h", n, vreg));
            check($sformatf("%s final v%0d", path, n), model.get_vreg(n), vreg);
          end
          "FMEM": begin
            void'($sscanf(line, "FMEM %h %h", addr, data));
            check($sformatf("%s final mem %h", path, addr), 512'(model.read_dword(addr)),
                  512'(data));
          end
          default: ;
        endcase
      end
      $fclose(fd);
    endfunction
  endclass

  initial begin
    string   stim;
    ref_test t;
    t = new();
    t.passed = 0;
    t.failed = 0;
    t.model = new();
    if ($value$plusargs("stim=%s", stim)) begin
      t.replay(stim);
    end else begin
      t.test_vset();
      t.test_legal();
      t.test_policy();
      t.test_mem();
      t.test_mem2();
      t.test_mem3();
      t.test_int();
      t.test_fp();
      t.test_tree();
      t.test_perm();
      t.test_custom();
    end
    $display("refmodel: %0d passed, %0d failed", t.passed, t.failed);
    if (t.failed != 0) $fatal(1, "refmodel self-test failed");
    $finish;
  end
endmodule
