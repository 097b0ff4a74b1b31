// Top-level edge tests: corner generator flavours, high-element traps, overlaps, resets

localparam longint unsigned EDGE_FAR = 64'h0600_0000;

// Page and access faults on random pages that the corner generator's loads, stores and
// index tables touch. The handler repairs each page after its trap.
function automatic void edge_corner_faults(int unsigned count);
  longint unsigned load_page = (CORNER_LOAD + CORNER_LOAD_BYTES / 2 - 16384) >> 12;
  longint unsigned store_page = (CORNER_STORE + CORNER_LOAD_BYTES / 2 - 16384) >> 12;
  for (int i = 0; i < count; i++) begin
    int unsigned kind = $urandom_range(1, 2);
    int unsigned pick = $urandom_range(0, 9);
    longint unsigned vpn;
    // The first four pages of each window are the ones that accesses of every EEW reach
    if (pick < 5) begin
      vpn = load_page + $urandom_range(0, pick < 4 ? 3 : 9);
      fault_load[vpn] = kind;
    end else if (pick < 9) begin
      vpn = store_page + $urandom_range(0, pick < 8 ? 3 : 9);
      fault_store[vpn] = kind;
    end else begin
      vpn = (CORNER_TABLE >> 12) + $urandom_range(0, 3);
      fault_load[vpn] = kind;
    end
    tb_note($sformatf("fault injected: page %h %s", vpn << 12, kind == 1 ? "page" : "access"));
  end
  // Two pages whose table entry turns to a page fault once it has been answered, so only
  // a later translation of the page sees the fault
  for (int i = 0; i < 2; i++) begin
    longint unsigned vpn = (i == 0 ? load_page : store_page) + $urandom_range(0, 3);
    flip_after_answer[vpn] = 1;
    tb_note($sformatf("page %h turns to a page fault after its first answer", vpn << 12));
  end
endfunction

// Quick ports: the shortest latencies and no backpressure anywhere
function automatic void set_fast_knobs();
  xlt_lat_min = 1;
  xlt_lat_max = 1;
  xlt_ready_pct = 100;
  axi_lat_min = 0;
  axi_lat_max = 1;
  ar_ready_pct = 100;
  aw_ready_pct = 100;
  w_ready_pct = 100;
  r_stall_pct = 0;
  b_stall_pct = 0;
  b_lat_min = 0;
  b_lat_max = 1;
  rsp_ready_pct = 100;
  req_gap_pct = 0;
endfunction

// Far ports: every answer takes hundreds of cycles, so the load buffer, the write table
// and the page queue fill and stay full
function automatic void set_far_knobs();
  xlt_lat_min = 20;
  xlt_lat_max = 80;
  axi_lat_min = 200;
  axi_lat_max = 400;
  r_stall_pct = 30;
  b_lat_min = 200;
  b_lat_max = 600;
  b_stall_pct = 30;
endfunction

// The corner generator in one of its flavours:
//   fault  faults on the pages it touches, scrambled physical pages
//   slow   backpressure and long latencies on every port
//   fast   no backpressure and the shortest latencies
//   far    latencies of hundreds of cycles on the translation and AXI ports
//   special  FP data and scalars mostly of zeros, infinities, NaNs, subnormals, the
//          largest finite values and values next to 1, in all three formats
//   chain  each instruction mostly reads or overwrites the last destination, at
//          whatever group size, with vtype changes between dependent instructions
task automatic test_edge_random(string flavour, int unsigned count);
  int unsigned faults_before;
  case (flavour)
    "fault": begin
      scramble_pages = 1;
      edge_corner_faults(8);
    end
    "slow": set_slow_knobs();
    "fast": set_fast_knobs();
    "far": set_far_knobs();
    "special": corner_special_data = 1;
    default: begin
      corner_chain_pct = 60;
      corner_vtype_pct = 35;
    end
  endcase
  faults_before = u_core.traps_fault;
  test_corner_random(count);
  if (flavour == "fault" && u_core.traps_fault == faults_before)
    tb_error("no fault was taken, the injection missed the program");
  tb_note($sformatf("%0d faults, %0d trims", u_core.traps_fault, u_core.trims));
endtask

// Faults at high elements of every form: vl up to VLMAX, the faulting element mostly in
// the last quarter or the last one, and sometimes a restart from vstart > 0 below it
task automatic test_fault_forms_long(int unsigned rounds);
  int expected_traps = 0;
  scramble_pages = 1;
  u_core.add_zero_prologue();
  for (int round = 0; round < rounds; round++) begin
    mem_form_t form;
    int choice = round % 12;
    int k;
    int field = 0;
    int kind = $urandom_range(1, 2);
    logic [8:0] vstart = 0;
    longint unsigned page = (EDGE_FAR >> 12) + 1280 * round + 640;
    longint unsigned base;
    longint unsigned stride;
    longint unsigned index[$];
    longint unsigned table_va = MEM_TABLES + 1024 * round;
    case (choice)
      0: form = random_mem_form(0, 0, 0, 0, 512);
      1: form = random_mem_form(0, 1, 0, 0, 512);
      2: form = random_mem_form(0, 0, 0, 1, 512);
      3: form = random_mem_form(0, 1, 0, 1, 512);
      4: form = random_mem_form(2, 0, 0, 0, 512);
      5: form = random_mem_form(2, 1, 0, 0, 512);
      6: form = random_mem_form(1 + 2 * $urandom_range(0, 1), 0, 0, 0, 512);
      7: form = random_mem_form(1 + 2 * $urandom_range(0, 1), 1, 0, 0, 512);
      8: form = random_mem_form(1 + 2 * $urandom_range(0, 1), 0, 0, 1, 512);
      9: form = random_mem_form(2, 0, 0, 1, 512);
      10: form = random_mem_form(0, 0, 1, 0, 512);
      default: form = random_mem_form(0, 0, 1, 1, 512);
    endcase
    // Lengths near VLMAX most of the time
    if ($urandom_range(0, 2) != 0) form.vl = mem_form_vlmax(form) - $urandom_range(0, 1);
    if (form.vl < 1) form.vl = 1;
    case ($urandom_range(0, 3))
      0: k = form.vl - 1;
      1: k = $urandom_range(0, form.vl - 1);
      default: k = $urandom_range(form.vl * 3 / 4, form.vl - 1);
    endcase
    if (form.mop == 0 && form.nf > 1) field = $urandom_range(0, form.nf - 1);
    if (k > 0 && $urandom_range(0, 2) == 0) vstart = 9'($urandom_range(0, k));
    mem_layout(form, k, field, page, base, stride, index);
    if (form.store) fault_store[page] = kind;
    else fault_load[page] = kind;
    if (!form.ff || k == 0) expected_traps++;
    tb_note($sformatf(
            "round %0d: %s, element %0d field %0d vstart %0d, %s",
            round,
            mem_form_text(
                form
            ),
            k,
            field,
            vstart,
            kind == 1 ? "page fault" : "access fault"
            ));

    add_random_registers(table_va + 512 * 1024);
    if (!form.vm) add_random_mask(table_va + 512, k);
    add_mem_vtype(form);
    if (form.mop == 1 || form.mop == 3) add_index_group(table_va, form.eew, index);
    u_core.add(mem_form_item(form, base, stride, vstart));
  end
  finish_with_dump();
  if (u_core.traps_fault < expected_traps)
    tb_error($sformatf("%0d faults taken, at least %0d expected", u_core.traps_fault, expected_traps
             ));
  tb_note($sformatf(
          "%0d faults, %0d trimmed fault-only-first loads", u_core.traps_fault, u_core.trims));
endtask

// Fault-only-first loads at LMUL 8 and VLMAX whose first element on a faulting page is K,
// for every K at EEW 64 and 32 and for a sample of K at EEW 16 and 8, masked or not. K = 0
// traps and is restarted; every other K trims vl to K.
task automatic test_edge_ff_every();
  int rounds = 0;
  int trims_wanted = 0;
  scramble_pages = 1;
  u_core.add_zero_prologue();
  for (int width = 0; width < 4; width++) begin
    int eews[4] = '{64, 32, 16, 8};
    int eew = eews[width];
    int vlmax = 512 / eew * 8;
    int ks[$];
    if (eew >= 32) for (int k = 0; k < vlmax; k++) ks.push_back(k);
    else begin
      ks.push_back(0);
      ks.push_back(1);
      ks.push_back(vlmax - 1);
      for (int i = 0; i < 40; i++) ks.push_back($urandom_range(2, vlmax - 2));
    end
    foreach (ks[i]) begin
      int k = ks[i];
      bit vm = $urandom_range(0, 3) != 0;
      longint unsigned page = (EDGE_FAR >> 12) + 2 * rounds + 1;
      longint unsigned base = (page << 12) - longint'(k * eew / 8);
      longint unsigned table_va = MEM_TABLES + 2048 * rounds;
      fill_random((base & ~64'h7) - 64, vlmax * eew / 8 + 128);
      fault_load[page] = $urandom_range(1, 2);
      add_random_registers(table_va);
      if (!vm) add_random_mask(table_va + 1024, k);
      add_vsetvli(eew, 8, vlmax, $urandom_range(0, 1), $urandom_range(0, 1));
      u_core.add(item_vec(enc_vmem(0, 1, 0, vm, 5'h10, eew, MEM_VD, XA), base));
      if (k > 0) trims_wanted++;
      rounds++;
    end
  end
  finish_with_dump();
  if (u_core.trims != trims_wanted)
    tb_error($sformatf("%0d trims, %0d expected", u_core.trims, trims_wanted));
  tb_note($sformatf("%0d rounds, %0d faults, %0d trims", rounds, u_core.traps_fault, u_core.trims));
endtask

// Operations whose destination may legally share registers with a source of another EEW
typedef enum {
  OVL_NARROW,
  OVL_FNARROW,
  OVL_WIDEN,
  OVL_FWIDEN,
  OVL_WIDE_W,
  OVL_EXTEND,
  OVL_COMPARE,
  OVL_SLIDEDOWN,
  OVL_REDUCE,
  OVL_MASK_V0
} overlap_kind_e;

// Random data in every register: FP32 values of moderate range in half of them, random
// bits in the rest
task automatic overlap_registers(longint unsigned va);
  fill_fp32(va, 1024, 100, 150);
  fill_random(va + 4096, 4096);
  for (int r = 0; r < 32; r += 8)
  u_core.add(item_vec(enc_vlre(8, 32, r, XA), va + (r < 16 ? 0 : 4096) + 64 * (r % 16)));
endtask

// Group of REGS registers at or above register LOW, clear of another group
function automatic int overlap_clear(int regs, int low, int avoid, int avoid_regs);
  int group;
  do group = regs * $urandom_range(low / regs, 32 / regs - 1);
  while (groups_overlap(group, regs, avoid, avoid_regs));
  return group;
endfunction

// One instruction of KIND at the current vtype, with the legal overlap of its destination
// and a source. SEW_LOG and LMUL_LOG are log2 of bytes and of registers.
function automatic void overlap_op(overlap_kind_e kind, int sew_log, int lmul_log, int vl);
  int narrow_regs = lmul_log > 0 ? 1 << lmul_log : 1;
  int wide_regs = lmul_log + 1 > 0 ? 1 << (lmul_log + 1) : 1;
  bit vm = $urandom_range(0, 3) != 0;
  int low = vm ? 0 : 8;
  logic [8:0] vstart = $urandom_range(0, 4) == 0 && vl > 1 ? 9'($urandom_range(1, vl - 1)) : 9'd0;
  logic [2:0] frm = 3'($urandom_range(0, 4));
  logic [63:0] scalar = {$urandom, $urandom};
  item_t item;
  int wide = wide_regs * $urandom_range(low / wide_regs, 32 / wide_regs - 1);
  // Upper part of the wide group, where a narrow source may sit
  int upper = wide + wide_regs - narrow_regs;
  int other = narrow_regs * $urandom_range(low / narrow_regs, 32 / narrow_regs - 1);
  case (kind)
    OVL_NARROW: begin
      logic [5:0] ops[4] = '{6'h2c, 6'h2d, 6'h2e, 6'h2f};
      logic [2:0] f3s[3] = '{C_IVV, C_IVX, C_IVI};
      logic [2:0] f3 = f3s[$urandom_range(0, 2)];
      // vs1 of the .wv form is read at SEW, so it must stay clear of the wide source
      int vs1 = f3 == C_IVV ? overlap_clear(narrow_regs, low, wide, wide_regs) :
          f3 == C_IVI ? $urandom_range(0, 31) : XA;
      scalar = 64'($urandom_range(0, 2 << sew_log + 3));
      item = item_vec(enc_opv(ops[$urandom_range(0, 3)], f3, wide, wide, vs1, vm), scalar);
    end
    OVL_FNARROW: begin
      // f.f.w, rod.f.f.w, x.f.w, xu.f.w, f.x.w, f.xu.w, rtz.x.f.w
      int codes[7] = '{20, 21, 17, 16, 19, 18, 23};
      item = item_vec(enc_opv(6'h12, C_FVV, wide, wide, codes[$urandom_range(0, 6)], vm));
    end
    OVL_WIDEN: begin
      // vwaddu, vwadd, vwsubu, vwsub, vwmulu, vwmul, vwmulsu
      logic [5:0] ops[7] = '{6'h30, 6'h31, 6'h32, 6'h33, 6'h38, 6'h3b, 6'h3a};
      bit vx = $urandom_range(0, 2) == 0;
      int vs1 = vx ? XA : $urandom_range(0, 1) ? upper : other;
      if (!vx && groups_overlap(vs1, narrow_regs, wide, wide_regs)) vs1 = upper;
      item = item_vec(enc_opv(ops[$urandom_range(0, 6)], vx ? C_MVX : C_MVV, wide, upper, vs1, vm),
                      scalar);
    end
    OVL_FWIDEN: begin
      // vfwadd, vfwsub, vfwmul, and the widening conversions
      logic [5:0] ops[3] = '{6'h30, 6'h32, 6'h38};
      int codes[5] = '{12, 9, 11, 8, 15};
      int pick = $urandom_range(0, 3);
      if (pick == 3) begin
        item = item_vec(enc_opv(6'h12, C_FVV, wide, upper, codes[$urandom_range(0, 4)], vm), 0, 0,
                        0, frm);
      end else begin
        bit vf = $urandom_range(0, 2) == 0;
        int vs1 = vf ? XA : $urandom_range(0, 1) ? upper : other;
        if (!vf && groups_overlap(vs1, narrow_regs, wide, wide_regs)) vs1 = upper;
        scalar = sew_log == 1 ? {48'hffff_ffff_ffff, 16'h3c00 ^ 16'($urandom_range(0, 1023))} :
            {32'hffff_ffff, random_fp32(110, 140)};
        item = item_vec(enc_opv(ops[pick], vf ? C_FVF : C_FVV, wide, upper, vs1, vm), scalar, 0, 0,
                        frm);
      end
    end
    OVL_WIDE_W: begin
      // vwaddu.wv, vwadd.wv, vwsubu.wv, vwsub.wv, or vfwadd.wv and vfwsub.wv on FP widths,
      // written over the wide source. A widening multiply-add may not do this, because its
      // accumulator would read the narrow source's register at two widths.
      bit fp = sew_log >= 1 && $urandom_range(0, 1);
      logic [5:0] iops[4] = '{6'h34, 6'h35, 6'h36, 6'h37};
      logic [5:0] fops[2] = '{6'h34, 6'h36};
      int vs1 = overlap_clear(narrow_regs, low, wide, wide_regs);
      item = item_vec(enc_opv(fp ? fops[$urandom_range(0, 1)] : iops[$urandom_range(0, 3)],
                              fp ? C_FVV : C_MVV, wide, wide, vs1, vm), 0, 0, 0, frm);
    end
    OVL_EXTEND: begin
      // vzext and vsext by 2, 4 or 8, the source at the top of the destination group
      int factor_log = $urandom_range(1, 3);
      int src_emul = lmul_log - factor_log;
      int src_regs = src_emul > 0 ? 1 << src_emul : 1;
      int dest_regs = narrow_regs;
      int dest = dest_regs * $urandom_range(low / dest_regs, 32 / dest_regs - 1);
      int codes[3] = '{6, 4, 2};
      int source;
      if (sew_log < factor_log || src_emul < -3) factor_log = 1;
      src_emul = lmul_log - factor_log;
      src_regs = src_emul > 0 ? 1 << src_emul : 1;
      // A fractional source may not overlap the destination at all
      source = src_emul >= 0 ? dest + dest_regs - src_regs : overlap_clear(1, low, dest, dest_regs);
      item = item_vec(enc_opv(6'h12, C_MVV, dest, source,
                              codes[factor_log-1] + $urandom_range(0, 1), vm));
    end
    OVL_COMPARE: begin
      // vmseq, vmsne, vmsltu, vmsle into the first register of a source, or vmflt, vmfle
      bit fp = sew_log >= 1 && $urandom_range(0, 1);
      logic [5:0] iops[4] = '{6'h18, 6'h19, 6'h1a, 6'h1d};
      logic [5:0] fops[2] = '{6'h1b, 6'h19};
      int group = narrow_regs * $urandom_range(low / narrow_regs + 1, 32 / narrow_regs - 1);
      int second = narrow_regs * $urandom_range(low / narrow_regs, 32 / narrow_regs - 1);
      bit dest_first = $urandom_range(0, 1);
      item = item_vec(enc_opv(fp ? fops[$urandom_range(0, 1)] : iops[$urandom_range(0, 3)],
                              fp ? C_FVV : C_IVV, group, dest_first ? group : second,
                              dest_first ? second : group, vm));
    end
    OVL_SLIDEDOWN: begin
      int group = narrow_regs * $urandom_range(low / narrow_regs, 32 / narrow_regs - 1);
      int pick = $urandom_range(0, 3);
      scalar = 64'($urandom_range(0, vl + 2));
      case (pick)
        0: item = item_vec(enc_opv(6'h0f, C_IVX, group, group, XA, vm), scalar);
        1: item = item_vec(enc_opv(6'h0f, C_IVI, group, group, $urandom_range(0, 31), vm));
        2: item = item_vec(enc_opv(6'h0f, C_MVX, group, group, XA, vm), scalar);
        default:
        item = item_vec(enc_opv(6'h0f, C_FVF, group, group, XA, vm), {
                        32'hffff_ffff, random_fp32(110, 140)});
      endcase
      if (pick == 3 && sew_log == 0) item.insn[14:12] = C_MVX;
    end
    OVL_MASK_V0: begin
      // A mask result written over v0, the mask it is computed under: masked compares,
      // vmadc and vmsbc with carry in, and a masked reduction. A masked vadd that uses the
      // new v0 follows at once.
      int group = overlap_clear(narrow_regs, 8, 0, 1);
      int second = overlap_clear(narrow_regs, 8, 0, 1);
      int pick = $urandom_range(0, 4);
      logic [5:0] iops[3] = '{6'h18, 6'h1b, 6'h1d};
      vstart = 0;
      case (pick)
        0: item = item_vec(enc_opv(iops[$urandom_range(0, 2)], C_IVV, 0, group, second, 0));
        1: item = item_vec(enc_opv(iops[$urandom_range(0, 2)], C_IVX, 0, group, XA, 0), scalar);
        2:
        item = item_vec(enc_opv($urandom_range(0, 1) ? 6'h11 : 6'h13, C_IVV, 0, group, second, 0));
        3: begin
          bit fp = sew_log >= 1;
          item = item_vec(enc_opv(fp ? 6'h1b : 6'h1a, fp ? C_FVV : C_IVV, 0, group, second, 0));
        end
        default: item = item_vec(enc_opv(6'h00, C_MVV, 0, group, second, 0));
      endcase
      u_core.add(item);
      item = item_vec(enc_opv(6'h00, C_IVV, overlap_clear(narrow_regs, 8, 0, 1), group, second, 0));
    end
    default: begin
      // vredsum, vredmaxu, vfredosum, vfredusum into the first register of vs2 or onto vs1
      int group = narrow_regs * $urandom_range(low / narrow_regs, 32 / narrow_regs - 1);
      bit fp = sew_log >= 1 && $urandom_range(0, 1);
      logic [5:0] iops[2] = '{6'h00, 6'h06};
      logic [5:0] fops[2] = '{6'h03, 6'h01};
      bit onto_vs1 = $urandom_range(0, 1);
      int vs1 = onto_vs1 ? group : group + $urandom_range(0, narrow_regs - 1);
      if (!vm && vs1 == 0) vs1 = 8;
      vstart = 0;
      item = item_vec(enc_opv(fp ? fops[$urandom_range(0, 1)] : iops[$urandom_range(0, 1)],
                              fp ? C_FVV : C_MVV, onto_vs1 ? vs1 : group, group, vs1, vm), 0, 0,
                      0, frm);
    end
  endcase
  if (!vm && $urandom_range(0, 3) == 0)
    u_core.add(item_vec(enc_vlre(1, 8, 0, XA), CORNER_LOAD + 64 * $urandom_range(0, 1000)));
  if (item.vstart == 0) item.vstart = vstart;
  if (item.frm == 0) item.frm = frm;
  u_core.add(item);
endfunction

// Widening, narrowing, extensions, compares, slides and reductions whose destination shares
// registers with a source, as RVV 1.0 allows, each often followed by a consumer of the
// result in another unit
task automatic test_overlap_legal(int unsigned rounds);
  u_core.add_zero_prologue();
  fill_random(CORNER_LOAD, 65536);
  fill_random(CORNER_STORE, 65536);
  overlap_registers(CORNER_TABLE);
  u_core.add(item_vec(enc_vlre(1, 8, 0, XA), CORNER_LOAD));
  for (int round = 0; round < rounds; round++) begin
    overlap_kind_e kind = overlap_kind_e'($urandom_range(0, 9));
    int sew_log;
    int lmul_log;
    int vlmax;
    int vl;
    int lmuls[7] = '{-8, -4, -2, 1, 2, 4, 8};
    bit narrow_fp = kind == OVL_FNARROW || kind == OVL_FWIDEN;
    // Widening and narrowing need 2 x SEW <= 64 and LMUL <= 4; FP needs SEW 16 or 32
    do begin
      sew_log = $urandom_range(narrow_fp || kind == OVL_EXTEND ? 1 : 0,
                               kind inside {OVL_EXTEND, OVL_COMPARE, OVL_SLIDEDOWN, OVL_REDUCE,
                                            OVL_MASK_V0} ? 3 : 2);
      if (narrow_fp && sew_log > 2) sew_log = 2;
      lmul_log = $urandom_range(0, 6) - 3;
      if (kind == OVL_EXTEND && $urandom_range(0, 1)) lmul_log = 3;
      if (kind inside {OVL_SLIDEDOWN, OVL_REDUCE} && $urandom_range(0, 1)) lmul_log = 3;
    end while (lmul_log < sew_log - 3 ||
               (kind inside {OVL_NARROW, OVL_FNARROW, OVL_WIDEN, OVL_FWIDEN, OVL_WIDE_W} &&
                lmul_log > 2));
    vlmax = 1 << (lmul_log + 6 - sew_log);
    vl = $urandom_range(0, 2) != 0 ? vlmax : $urandom_range(1, vlmax);
    add_vsetvli(8 << sew_log, lmuls[lmul_log+3], vl, $urandom_range(0, 1), $urandom_range(0, 1));
    overlap_op(kind, sew_log, lmul_log, vl);
    // A consumer right behind: a store of the whole register file region, an FP add or a
    // register reload
    case ($urandom_range(0, 3))
      0:
      u_core.add(item_vec(enc_vsr(8, 8 * $urandom_range(0, 3), XA), CORNER_STORE +
                          512 * $urandom_range(0, 100)));
      1: begin
        add_vsetvli(32, 8, 128);
        u_core.add(item_vec(enc_opfvv(F6_VFADD, 8 * $urandom_range(1, 3), 8 * $urandom_range(0, 3),
                                      8 * $urandom_range(0, 3))));
      end
      2:
      u_core.add(item_vec(enc_vlre(8, 32, 8 * $urandom_range(1, 3), XA), CORNER_TABLE +
                          64 * $urandom_range(0, 100)));
      default: ;
    endcase
  end
  finish_with_dump();
  tb_note($sformatf("%0d responses, %0d illegal, %0d completions", u_core.responses,
                    u_core.traps_illegal, u_core.cmpl_count));
  // A trimmed build refuses the forms of its missing formats as well
  if (BV_HAS_FP64 != 0 && BV_HAS_FP16 != 0 && u_core.traps_illegal > rounds / 4)
    tb_error($sformatf("%0d of the overlapping forms were illegal", u_core.traps_illegal));
endtask

// A unit reset, alone or with the bus reset, at a random cycle of a corner_random program,
// so that it meets every kind of work in flight: segment, strided and indexed accesses,
// probes and trap windows, fences, reductions and FP micro-ops. A program that needs no
// old state follows in the first cycle after the reset.
task automatic test_edge_reset_random(bit bus);
  int unsigned delay = $urandom_range(20, 2500);
  corner_program(400);
  fork
    run_part();
  join_none
  wait_cycles(delay);
  if (!u_core.running) tb_error($sformatf("program finished within %0d cycles, before the reset",
                                          delay));
  tb_note($sformatf("reset %0d cycles into the program", delay));
  fork
    pulse_resets(1, bus, $urandom_range(2, 8));
  join_none
  wait (!rst_n);
  wait (!u_core.running);

  // Strided stores reach about 80 KB on either side of the middle of the store region
  restart_after_unit_reset(CORNER_STORE - 20480, 180224);
endtask
