// bv_lsu testbench: behavioural dispatch, sequencer permissions, register file
// and translation port around the unit, an AXI memory model, and a reference
// model that applies every memory instruction in program order at its answer

module tb_lsu;

  `include "bv_defs.vh"
  `include "bv_uop.vh"

  localparam int UOP_W = BV_UOP_W;
  localparam int WATCHDOG = 20000;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic             rst_n;
  logic             axi_rst_n;
  // The TLB and the unit's record of an owed answer reset only with both sides
  logic             xlt_rst_n;
  assign xlt_rst_n = rst_n || axi_rst_n;

  // ---------------------------------------------------------------------------
  // DUT ports

  logic             disp_prb_valid;
  logic             lsu_prb_ready;
  logic [UOP_W-1:0] disp_prb_uop;
  logic [BV_TAG_W-1:0] disp_prb_tag;
  logic             lsu_ans_valid;
  logic             lsu_ans_fault;
  logic [      4:0] lsu_ans_cause;
  logic [     63:0] lsu_ans_tval;
  logic [      8:0] lsu_ans_vstart;
  logic             lsu_ans_trim;
  logic             seq_ld_valid;
  logic             seq_st_valid;
  logic             lsu_ld_ready;
  logic             lsu_st_ready;
  logic [UOP_W-1:0] seq_mem_uop;
  logic [BV_TAG_W-1:0] seq_mem_tag;
  logic [3*BV_TAG_W-1:0] lsu_rdp_tag;
  logic [    191:0] seq_rdp_ok;
  logic [BV_TAG_W-1:0] lsu_wrp_tag;
  logic [     63:0] seq_wrp_ok;
  logic [      2:0] lsu_rd_valid;
  logic [      2:0] lsu_rd_mask_en;
  logic [     17:0] lsu_rd_slice;
  logic [3*BV_TAG_W-1:0] lsu_rd_tag;
  logic [     26:0] lsu_rd_mask_idx;
  logic [      2:0] vrf_rd_grant;
  logic [      2:0] vrf_rd_valid;
  logic [    767:0] vrf_rd_data;
  logic [     95:0] vrf_rd_mask;
  logic             lsu_wr_valid;
  logic [      5:0] lsu_wr_slice;
  logic [BV_TAG_W-1:0] lsu_wr_tag;
  logic [    255:0] lsu_wr_data;
  logic [     31:0] lsu_wr_be;
  logic             vrf_wr_grant;
  logic [      1:0] lsu_rdb_valid;
  logic [2*BV_TAG_W-1:0] lsu_rdb_tag;
  logic [    127:0] lsu_rdb_slices;
  logic             lsu_wrb_valid;
  logic [BV_TAG_W-1:0] lsu_wrb_tag;
  logic [     63:0] lsu_wrb_slices;
  logic [      1:0] lsu_cmp_valid;
  logic [2*BV_TAG_W-1:0] lsu_cmp_tag;
  logic             xlt_req_valid;
  logic             xlt_req_ready;
  logic [     51:0] xlt_req_vpn;
  logic             xlt_req_store;
  logic             xlt_rsp_valid;
  logic [     43:0] xlt_rsp_ppn;
  logic [      1:0] xlt_rsp_fault;
  logic             axi_arvalid;
  logic             axi_arready;
  logic [      4:0] axi_arid;
  logic [     55:0] axi_araddr;
  logic [      7:0] axi_arlen;
  logic [      2:0] axi_arsize;
  logic [      1:0] axi_arburst;
  logic [      3:0] axi_arcache;
  logic [      2:0] axi_arprot;
  logic             axi_rvalid;
  logic             axi_rready;
  logic [      4:0] axi_rid;
  logic [    255:0] axi_rdata;
  logic [      1:0] axi_rresp;
  logic             axi_rlast;
  logic             axi_awvalid;
  logic             axi_awready;
  logic [      0:0] axi_awid;
  logic [     55:0] axi_awaddr;
  logic [      7:0] axi_awlen;
  logic [      2:0] axi_awsize;
  logic [      1:0] axi_awburst;
  logic [      3:0] axi_awcache;
  logic [      2:0] axi_awprot;
  logic             axi_wvalid;
  logic             axi_wready;
  logic [    255:0] axi_wdata;
  logic [     31:0] axi_wstrb;
  logic             axi_wlast;
  logic             axi_bvalid;
  logic             axi_bready;
  logic [      0:0] axi_bid;
  logic [      1:0] axi_bresp;
  logic             fence_valid;
  logic             fence_flush_tlb;
  logic             fence_ready;
  logic             disp_idle;
  logic             seq_idle;
  logic             buserr_valid;
  logic             buserr_ready;
  logic             buserr_write;
  logic [      1:0] buserr_resp;
  logic [     55:0] buserr_addr;
  logic             buserr_overflow;
  logic             lsu_idle;

  bv_lsu #(
      .UOP_W(UOP_W),
      .TAG_W(BV_TAG_W)
  ) dut (.*);

  tb_lsu_axi_mem mem (
      .clk        (clk),
      .axi_rst_n  (axi_rst_n),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .axi_bresp  (axi_bresp)
  );
  assign axi_bid = 1'b0;

  // ---------------------------------------------------------------------------
  // Test state

  typedef enum int {
    ITEM_OP,
    ITEM_FENCE,
    ITEM_REMAP
  } item_kind_e;

  typedef struct {
    item_kind_e kind;
    bit store;
    bit [1:0] eew;
    bit [4:0] vd;
    longint unsigned base;
    int vl;
    int vstart;
    bit vm;
    bit [4:0] umop;
    bit flush;
    bit restart;
    bit strided;
    longint stride;
    bit indexed;
    bit ordered;
    bit [4:0] vs2;
    bit [1:0] ieew;
    int nf;
    int fregs;
  } item_t;

  item_t prog[$];
  int errors;
  int test_errors;
  string test_name;
  int passed;
  int failed;
  int seed_offset = 0;

  // knobs
  int unsigned grant_pct;
  int unsigned xlt_ready_pct;
  int unsigned xlt_lat_max;
  int unsigned launch_pct;
  int unsigned buserr_ready_pct;
  longint unsigned ppn_salt;
  int fault_pct[longint unsigned];
  bit [1:0] fault_kind[longint unsigned];

  task automatic fail(string msg);
    if (test_errors < 10) $display("ERROR %s: %s (t=%0t)", test_name, msg, $time);
    test_errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Register file stand-in

  logic [255:0] vrf[64];
  logic [255:0] ref_vrf[64];
  logic [2:0] rd_gnt_en;
  logic wr_gnt_en;
  logic [2:0] rd_s1_valid, rd_s2_valid;
  logic [255:0] rd_s1_data[3], rd_s2_data[3];
  logic [31:0] rd_s1_mask[3], rd_s2_mask[3];

  assign vrf_rd_grant = lsu_rd_valid & rd_gnt_en;
  assign vrf_wr_grant = lsu_wr_valid & wr_gnt_en;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      vrf_rd_valid[k] = rd_s2_valid[k];
      vrf_rd_data[k*256+:256] = rd_s2_data[k];
      vrf_rd_mask[k*32+:32] = rd_s2_mask[k];
    end
  end

  function automatic logic [31:0] v0_bits(int idx, logic [255:0] file[64]);
    logic [511:0] v0 = {file[1], file[0]};
    return idx > 511 ? 32'd0 : 32'(v0 >> idx);
  endfunction

  // The register file is reset with the unit, so its read pipeline empties
  always @(posedge clk) begin
    for (int k = 0; k < 3; k++) begin
      rd_s2_valid[k] <= rd_s1_valid[k] && rst_n;
      rd_s2_data[k]  <= rd_s1_data[k];
      rd_s2_mask[k]  <= rd_s1_mask[k];
      rd_s1_valid[k] <= vrf_rd_grant[k] && rst_n;
      if (vrf_rd_grant[k]) begin
        rd_s1_data[k] <= vrf[lsu_rd_slice[k*6+:6]];
        rd_s1_mask[k] <= v0_bits(lsu_rd_mask_idx[k*9+:9], vrf);
      end
    end
    if (vrf_wr_grant) begin
      for (int b = 0; b < 32; b++)
      if (lsu_wr_be[b]) vrf[lsu_wr_slice][b*8+:8] <= lsu_wr_data[b*8+:8];
    end
    for (int k = 0; k < 3; k++) rd_gnt_en[k] <= $urandom_range(99) < grant_pct;
    wr_gnt_en <= $urandom_range(99) < grant_pct;
  end

  // ---------------------------------------------------------------------------
  // Sequencer stand-in: tags, permissions, launch queue

  bit tag_live[BV_NUM_TAGS];
  bit tag_done[BV_NUM_TAGS];
  int tag_op[BV_NUM_TAGS];
  logic [63:0] rd_pend[BV_NUM_TAGS];
  logic [63:0] wr_pend[BV_NUM_TAGS];
  int tag_head;
  int tag_count;
  int memq[$];
  int ops_issued;
  int ops_completed;
  int cmp_count[BV_NUM_TAGS];

  function automatic bit older(int a, int b);
    return ((a - tag_head) & (BV_NUM_TAGS - 1)) < ((b - tag_head) & (BV_NUM_TAGS - 1));
  endfunction

  logic [BV_NUM_TAGS*64-1:0] seq_rd_ok;
  logic [BV_NUM_TAGS*64-1:0] seq_wr_ok;

  always @(posedge clk) begin
    for (int t = 0; t < BV_NUM_TAGS; t++) begin
      automatic logic [63:0] older_rd = '0, older_wr = '0;
      if (tag_live[t])
        for (int o = 0; o < BV_NUM_TAGS; o++) begin
          if (o != t && tag_live[o] && !tag_done[o] && older(o, t)) begin
            older_rd |= rd_pend[o];
            older_wr |= wr_pend[o];
          end
        end
      seq_rd_ok[t*64+:64] <= ~older_wr;
      seq_wr_ok[t*64+:64] <= ~(older_wr | older_rd);
    end
  end

  // Permission ports: probe, store pipe and load drain, then the load drain's writes
  always_comb begin
    for (int p = 0; p < 3; p++) seq_rdp_ok[p*64+:64] = seq_rd_ok[lsu_rdp_tag[p*BV_TAG_W+:BV_TAG_W]*64+:64];
    seq_wrp_ok = seq_wr_ok[lsu_wrp_tag*64+:64];
  end

  // ---------------------------------------------------------------------------
  // Reference state and per-op records

  typedef struct {
    item_t it;
    int tag;
    bit answered;
    bit fault;
    bit trim;
    int k;
    logic [255:0] exp_val[64];
    logic [31:0] exp_be[64];
    logic [31:0] got_be[64];
    bit completed;
  } op_rec_t;

  op_rec_t ops[$];

  typedef struct {
    int op;
    int slice;
    logic [255:0] data;
    logic [31:0] be;
  } wr_rec_t;
  wr_rec_t early_writes[$];

  byte unsigned ref_mem[longint unsigned];
  longint unsigned touched[longint unsigned];

  function automatic byte unsigned ref_rd(longint unsigned a);
    if (ref_mem.exists(a)) return ref_mem[a];
    return mem.init_byte(a);
  endfunction

  // translation port model and monitor
  typedef struct {
    longint unsigned vpn;
    bit store;
    longint unsigned ppn;
    bit [1:0] fault;
  } xlt_rec_t;
  xlt_rec_t window[$];
  longint unsigned shadow[longint unsigned];
  longint unsigned shadow_at_probe[longint unsigned];
  int xlt_due;
  bit xlt_busy;
  bit xlt_abandoned;
  longint unsigned xlt_vpn_q;
  bit xlt_store_q;

  function automatic longint unsigned ppn_of(longint unsigned vpn);
    return (vpn ^ ppn_salt) & ((64'd1 << 44) - 1);
  endfunction

  function automatic longint unsigned shadow_key(longint unsigned vpn, bit store);
    return {vpn[51:0], 11'd0, store};
  endfunction

  // A walk keeps going through a reset of the unit alone, and its answer, which
  // belongs to no op of the test any more, is sent after the release
  always @(posedge clk) begin
    if (!xlt_rst_n) begin
      xlt_rsp_valid <= 0;
      xlt_busy      <= 0;
      xlt_req_ready <= 0;
    end else begin
      xlt_rsp_valid <= 0;
      if (!rst_n && xlt_busy) xlt_abandoned = 1;
      if (xlt_req_valid && xlt_req_ready) begin
        if (xlt_busy) fail("second translation request outstanding");
        xlt_abandoned = 0;
        xlt_busy <= 1;
        xlt_vpn_q <= xlt_req_vpn;
        xlt_store_q <= xlt_req_store;
        xlt_due <= 1 + $urandom_range(xlt_lat_max);
      end else if (xlt_busy) begin
        if (xlt_due <= 1) begin
          xlt_rec_t r;
          r.vpn   = xlt_vpn_q;
          r.store = xlt_store_q;
          r.ppn   = ppn_of(xlt_vpn_q);
          r.fault = 0;
          if (fault_pct.exists(xlt_vpn_q) && $urandom_range(99) < fault_pct[xlt_vpn_q])
            r.fault = fault_kind[xlt_vpn_q];
          // An indexed probe may ask for a page again, and gets the same answer
          foreach (window[w])
          if (window[w].vpn == xlt_vpn_q && window[w].store == xlt_store_q) r.fault = window[w].fault;
          xlt_rsp_valid <= 1;
          xlt_rsp_ppn   <= r.ppn[43:0];
          xlt_rsp_fault <= r.fault;
          if (!xlt_abandoned) begin
            window.push_back(r);
            if (r.fault == 0) shadow[shadow_key(r.vpn, r.store)] = r.ppn;
          end
          xlt_busy <= 0;
        end else begin
          xlt_due <= xlt_due - 1;
        end
      end
      xlt_req_ready <= !xlt_busy && $urandom_range(99) < xlt_ready_pct;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model, applied at the answer in program order

  // Address of element i, with the stride as a signed 64-bit value
  function automatic longint unsigned index_of(item_t it, int i);
    int ib = 1 << it.ieew;
    longint unsigned v = 0;
    for (int b = 0; b < ib; b++) begin
      int g = i * ib + b;
      v[b*8+:8] = ref_vrf[(2*it.vs2+g/32)%64][(g%32)*8+:8];
    end
    return v;
  endfunction

  // Address of field f of element (segment) i
  function automatic longint unsigned elem_addr(item_t it, int i, int f = 0);
    longint unsigned fo = longint'(f) * (1 << it.eew);
    if (it.indexed) return it.base + index_of(it, i) + fo;
    if (it.strided) return it.base + longint'(i) * it.stride + fo;
    return it.base + longint'(i * it.nf) * (1 << it.eew) + fo;
  endfunction

  // Register slice of byte g of field f
  function automatic int field_slice(item_t it, int f, int g);
    return (2 * (it.vd + f * it.fregs) + g / 32) % 64;
  endfunction

  function automatic bit elem_active(item_t it, int i);
    logic [511:0] v0 = {ref_vrf[1], ref_vrf[0]};
    return it.vm || v0[i];
  endfunction

  task automatic ref_answer(int oi, bit fault, bit trim, int vstart_k, int cause,
                            longint unsigned tval);
    item_t it = ops[oi].it;
    int eb = 1 << it.eew;
    longint unsigned pages[$];
    int exp_k = -1;
    int exp_cause = 0;
    longint unsigned exp_tval = 0;
    bit used[int];
    int e_end;
    longint unsigned page_ppn[longint unsigned];

    for (int i = it.vstart; i < it.vl; i++) begin
      for (int f = 0; f < it.nf; f++) begin
        longint unsigned vpn = elem_addr(it, i, f) >> 12;
        if (elem_active(it, i))
          if (pages.size() == 0 || pages[$] != vpn) pages.push_back(vpn);
      end
    end

    // requests in this probe must be for pages with active elements, in order
    foreach (window[w]) begin
      int p = -1;
      foreach (pages[q]) if (pages[q] == window[w].vpn) p = q;
      if (p < 0 || window[w].store != it.store || (used.exists(p) && !it.indexed && it.nf == 1))
        fail($sformatf("translation request for vpn %h not needed by op %0d", window[w].vpn, oi));
      else used[p] = 1;
    end

    // the probe walks the active segments in order, each field: alignment, then page
    for (int i = it.vstart; i < it.vl && exp_k < 0; i++) begin
      if (!elem_active(it, i)) continue;
      for (int f = 0; f < it.nf && exp_k < 0; f++) begin
        longint unsigned a = elem_addr(it, i, f);
        longint unsigned vpn = a >> 12;
        longint unsigned key = shadow_key(vpn, it.store);
        int hit = -1;
        if (a % eb != 0) begin
          exp_k = i;
          exp_tval = a;
          exp_cause = it.store ? BV_CAUSE_STORE_MISALIGNED : BV_CAUSE_LOAD_MISALIGNED;
          break;
        end
        if (page_ppn.exists(vpn)) continue;
        foreach (window[w]) if (window[w].vpn == vpn) hit = w;
        if (hit >= 0) begin
          if (window[hit].fault != 0) begin
            exp_k = i;
            exp_tval = a;
            exp_cause = window[hit].fault == BV_XLT_PAGE_FAULT ?
                (it.store ? BV_CAUSE_STORE_PAGE : BV_CAUSE_LOAD_PAGE) :
                (it.store ? BV_CAUSE_STORE_ACCESS : BV_CAUSE_LOAD_ACCESS);
          end else begin
            page_ppn[vpn] = window[hit].ppn;
          end
        end else if (shadow_at_probe.exists(key)) begin
          page_ppn[vpn] = shadow_at_probe[key];
        end else begin
          fail($sformatf("op %0d used page %h without a translation", oi, vpn));
          page_ppn[vpn] = ppn_of(vpn);
        end
      end
    end

    // the answer
    begin
      bit ff = !it.store && it.umop == BV_UMOP_FF;
      bit exp_fault = exp_k >= 0 && !(ff && exp_k > 0);
      bit exp_trim = exp_k >= 0 && ff && exp_k > 0;
      if (fault != exp_fault || trim != exp_trim)
        fail($sformatf(
             "op %0d answer fault %0d trim %0d, expected %0d %0d (k %0d)",
             oi,
             fault,
             trim,
             exp_fault,
             exp_trim,
             exp_k
             ));
      else if (exp_k >= 0 && (vstart_k != exp_k || (exp_fault && cause != exp_cause)))
        fail(
            $sformatf(
            "op %0d answer k %0d cause %0d, expected %0d %0d", oi, vstart_k, cause, exp_k, exp_cause
            ));
      else if (exp_fault && tval != exp_tval)
        fail($sformatf("op %0d tval %h", oi, tval));
    end
    ops[oi].answered = 1;
    ops[oi].fault = exp_k >= 0 && !ops[oi].trim;
    ops[oi].k = exp_k;
    e_end = exp_k >= 0 ? exp_k : it.vl;

    // effects
    for (int s = 0; s < 64; s++) begin
      ops[oi].exp_be[s] = 0;
      ops[oi].got_be[s] = 0;
    end
    for (int i = it.vstart; i < e_end; i++) begin
      if (!elem_active(it, i)) continue;
      for (int fb = 0; fb < eb * it.nf; fb++) begin
        int f = fb / eb;
        int b = fb % eb;
        longint unsigned va = elem_addr(it, i, f) + b;
        longint unsigned pa = (page_ppn[va>>12] << 12) | (va & 12'hfff);
        int g = i * eb + b;
        int slice = field_slice(it, f, g);
        bit bad = mem.err_page.exists(pa >> 12);
        touched[pa] = 1;
        if (it.store) begin
          if (!bad) ref_mem[pa] = ref_vrf[slice][(g%32)*8+:8];
        end else if (!bad) begin
          ref_vrf[slice][(g%32)*8+:8] = ref_rd(pa);
          ops[oi].exp_val[slice][(g%32)*8+:8] = ref_rd(pa);
          ops[oi].exp_be[slice][g%32] = 1;
        end
      end
    end

    // writes that came before the answer
    for (int w = 0; w < early_writes.size(); w++) begin
      if (early_writes[w].op == oi) begin
        check_write(oi, early_writes[w].slice, early_writes[w].data, early_writes[w].be);
        early_writes.delete(w);
        w--;
      end
    end
  endtask

  task automatic check_write(int oi, int slice, logic [255:0] data, logic [31:0] be);
    for (int b = 0; b < 32; b++) begin
      if (!be[b]) continue;
      if (!ops[oi].exp_be[slice][b])
        fail($sformatf("op %0d wrote byte %0d of slice %0d that it must not write", oi, b, slice));
      else if (data[b*8+:8] !== ops[oi].exp_val[slice][b*8+:8])
        fail($sformatf(
             "op %0d slice %0d byte %0d: %h, expected %h",
             oi,
             slice,
             b,
             data[b*8+:8],
             ops[oi].exp_val[slice][b*8+:8]
             ));
      if (ops[oi].got_be[slice][b])
        fail($sformatf("op %0d wrote slice %0d byte %0d twice", oi, slice, b));
      ops[oi].got_be[slice][b] = 1;
    end
  endtask

  // Read addresses and IDs in issue order, for the ordered indexed load test
  longint unsigned ar_log[$];
  int ar_id_log[$];
  int ar_len_log[$];
  int ar_open = 0;
  int ar_open_max = 0;
  always @(posedge clk) begin
    if (axi_arvalid && axi_arready) begin
      ar_log.push_back(axi_araddr);
      ar_id_log.push_back(int'(axi_arid));
      ar_len_log.push_back(int'(axi_arlen));
      if (ar_open + 1 > ar_open_max) ar_open_max = ar_open + 1;
    end
    if (!axi_rst_n) ar_open <= 0;
    else ar_open <= ar_open + (axi_arvalid && axi_arready) - (axi_rvalid && axi_rready && axi_rlast);
  end

  // Write addresses in issue order, write responses, and beats of the burst on W
  longint unsigned aw_log[$];
  int aw_len_log[$];
  int b_count = 0;
  int w_beats_in_burst = 0;
  always @(posedge clk) begin
    if (axi_awvalid && axi_awready) begin
      aw_log.push_back(axi_awaddr);
      aw_len_log.push_back(int'(axi_awlen));
    end
    if (axi_bvalid && axi_bready) b_count++;
    if (!axi_rst_n) w_beats_in_burst = 0;
    else if (axi_wvalid && axi_wready) w_beats_in_burst = axi_wlast ? 0 : w_beats_in_burst + 1;
  end

  // ---------------------------------------------------------------------------
  // Dispatch stand-in and monitors

  typedef enum int {
    D_IDLE,
    D_PRB,
    D_ANS,
    D_FENCE
  } disp_state_e;
  disp_state_e dstate;
  int prog_idx;
  int cur_op;
  int bus_errors;
  int bus_reset_reports;
  // Loads may leave bytes unwritten; the test checks them itself
  bit loose_loads;
  int launch_wait;
  bit debug = $test$plusargs("debug");

  function automatic logic [UOP_W-1:0] make_uop(item_t it);
    logic [UOP_W-1:0] u = '0;
    int eb = 1 << it.eew;
    logic [63:0] rdset = 0, wrset = 0;
    for (int i = it.vstart; i < it.vl; i++) begin
      for (int f = 0; f < it.nf; f++) begin
        int s = field_slice(it, f, i * eb);
        if (it.store) rdset[s] = 1;
        else wrset[s] = 1;
      end
    end
    if (!it.vm) rdset[1:0] = 2'b11;
    if (it.indexed)
      for (int i = it.vstart; i < it.vl; i++) rdset[(2*it.vs2+(i<<it.ieew)/32)%64] = 1;
    u[BV_UOP_UNIT_LSB+:3] = it.store ? BV_UNIT_ST : BV_UNIT_LD;
    u[BV_UOP_SEW_LSB+:2] = it.eew;
    u[BV_UOP_VD_LSB+:5] = it.vd;
    u[BV_UOP_VM_BIT] = it.vm;
    u[BV_UOP_VD_RD_BIT] = it.store;
    u[BV_UOP_VD_WR_BIT] = !it.store;
    u[BV_UOP_VL_LSB+:10] = it.vl[9:0];
    u[BV_UOP_VSTART_LSB+:9] = it.vstart[8:0];
    u[BV_UOP_MOP_LSB+:2] = it.indexed ? (it.ordered ? BV_MOP_INDEX_ORD : BV_MOP_INDEX_UNORD) :
        it.strided ? BV_MOP_STRIDE : BV_MOP_UNIT;
    u[BV_UOP_VS2_LSB+:5] = it.vs2;
    u[BV_UOP_SCALAR2_LSB+:64] = it.stride;
    u[BV_UOP_UMOP_LSB+:5] = it.umop;
    u[BV_UOP_EEW_LSB+:2] = it.indexed ? it.ieew : it.eew;
    u[BV_UOP_NF_LSB+:3] = 3'(it.nf - 1);
    u[BV_UOP_LMUL_LSB+:3] = it.fregs == 8 ? 3'd3 : it.fregs == 4 ? 3'd2 : it.fregs == 2 ? 3'd1 : 3'd0;
    u[BV_UOP_SCALAR_LSB+:64] = it.base;
    u[BV_UOP_RDSET_LSB+:64] = rdset;
    u[BV_UOP_WRSET_LSB+:64] = wrset;
    return u;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dstate         <= D_IDLE;
      disp_prb_valid <= 0;
      fence_valid    <= 0;
      seq_ld_valid   <= 0;
      seq_st_valid   <= 0;
      buserr_ready   <= 0;
      launch_wait    <= 0;
    end else begin
      // completions and broadcasts
      for (int p = 0; p < 2; p++) begin
        if (lsu_cmp_valid[p]) begin
          automatic int t = lsu_cmp_tag[p*BV_TAG_W+:BV_TAG_W];
          if (debug) $display("%0t cmp port %0d tag %0d", $time, p, t);
          if (!tag_live[t] || tag_done[t])
            fail($sformatf("completion for tag %0d not in flight", t));
          else begin
            automatic int oi = tag_op[t];
            tag_done[t] = 1;
            rd_pend[t] = 0;
            wr_pend[t] = 0;
            ops[oi].completed = 1;
            ops_completed++;
            if ((p == 1) != ops[oi].it.store) fail("completion on the wrong port");
            if (!ops[oi].it.store && ops[oi].answered && !loose_loads)
              for (int s = 0; s < 64; s++)
              if (ops[oi].got_be[s] != ops[oi].exp_be[s])
                fail($sformatf(
                     "op %0d slice %0d bytes written %h, expected %h",
                     oi,
                     s,
                     ops[oi].got_be[s],
                     ops[oi].exp_be[s]
                     ));
          end
        end
      end
      if (lsu_rdb_valid[1]) rd_pend[lsu_rdb_tag[BV_TAG_W+:BV_TAG_W]] &= ~lsu_rdb_slices[127:64];
      if (lsu_wrb_valid) wr_pend[lsu_wrb_tag] &= ~lsu_wrb_slices;
      if (lsu_wr_valid && vrf_wr_grant) begin
        automatic int t = lsu_wr_tag;
        if (!tag_live[t] || tag_done[t]) fail("write from a tag not in flight");
        else if (!seq_wr_ok[t*64+lsu_wr_slice]) fail("write without permission");
        else if (ops[tag_op[t]].answered)
          check_write(tag_op[t], lsu_wr_slice, lsu_wr_data, lsu_wr_be);
        else early_writes.push_back('{tag_op[t], lsu_wr_slice, lsu_wr_data, lsu_wr_be});
      end
      for (int k = 0; k < 3; k++)
      if (lsu_rd_valid[k] && vrf_rd_grant[k] && !seq_rd_ok[lsu_rd_tag[k*BV_TAG_W+:BV_TAG_W]*64+lsu_rd_slice[k*6+:6]])
        fail("read without permission");
      // Requesters store, load and probe read under permission ports 1, 2 and 0. The
      // store pipe checks a slice before it raises the request, so its port may already
      // name a younger store that it holds.
      for (int k = 1; k < 3; k++)
      if (lsu_rd_valid[k] &&
          lsu_rdp_tag[((k + 1) % 3)*BV_TAG_W+:BV_TAG_W] != lsu_rd_tag[k*BV_TAG_W+:BV_TAG_W])
        fail($sformatf("read request %0d under the permissions of another tag", k));
      if (lsu_rd_valid[0] && lsu_rdp_tag[BV_TAG_W+:BV_TAG_W] != lsu_rd_tag[0+:BV_TAG_W]) begin
        automatic int pt = lsu_rdp_tag[BV_TAG_W+:BV_TAG_W];
        if (!tag_live[pt] || tag_done[pt] || !older(lsu_rd_tag[0+:BV_TAG_W], pt))
          fail("store read request beside the permissions of a tag that is not a younger live op");
      end
      if (lsu_wr_valid && lsu_wrp_tag != lsu_wr_tag) fail("write under the permissions of another tag");
      while (tag_count > 0 && tag_done[tag_head]) begin
        tag_live[tag_head] = 0;
        tag_head = (tag_head + 1) % BV_NUM_TAGS;
        tag_count--;
      end

      // bus errors
      if (buserr_valid && buserr_ready) begin
        bus_errors++;
        if (buserr_resp == 2'd0) begin
          bus_reset_reports++;
          if (buserr_addr != 56'd0 || buserr_write)
            fail($sformatf("bus reset reported at %h write %0d", buserr_addr, buserr_write));
        end else if (!mem.err_page.exists(buserr_addr >> 12))
          fail($sformatf(
               "bus error reported at %h (write %0d resp %0d), not an error page",
               buserr_addr,
               buserr_write,
               buserr_resp
               ));
      end
      buserr_ready <= $urandom_range(99) < buserr_ready_pct;

      // launch from the memory queue
      if (debug && ((seq_ld_valid && lsu_ld_ready) || (seq_st_valid && lsu_st_ready)))
        $display("%0t launch op %0d tag %0d", $time, memq[0], seq_mem_tag);
      if ((seq_ld_valid && lsu_ld_ready) || (seq_st_valid && lsu_st_ready)) begin
        void'(memq.pop_front());
        seq_ld_valid <= 0;
        seq_st_valid <= 0;
        launch_wait  <= $urandom_range(3);
      end else if (!seq_ld_valid && !seq_st_valid && memq.size() > 0) begin
        if (launch_wait > 0) launch_wait <= launch_wait - 1;
        else if ($urandom_range(99) < launch_pct) begin
          automatic int oi = memq[0];
          seq_mem_uop  <= make_uop(ops[oi].it);
          seq_mem_tag  <= ops[oi].tag;
          seq_ld_valid <= !ops[oi].it.store;
          seq_st_valid <= ops[oi].it.store;
        end
      end

      // dispatch
      case (dstate)
        D_IDLE: begin
          if (prog_idx < prog.size()) begin
            automatic item_t it = prog[prog_idx];
            if (it.kind == ITEM_FENCE) begin
              fence_valid     <= 1;
              fence_flush_tlb <= it.flush;
              dstate          <= D_FENCE;
            end else if (it.kind == ITEM_REMAP) begin
              ppn_salt = ppn_salt + 64'h13;
              prog_idx <= prog_idx + 1;
            end else if (tag_count < BV_NUM_TAGS) begin
              op_rec_t r;
              automatic int t = (tag_head + tag_count) % BV_NUM_TAGS;
              r.it = it;
              r.tag = t;
              r.answered = 0;
              r.completed = 0;
              ops.push_back(r);
              cur_op = ops.size() - 1;
              disp_prb_valid <= 1;
              disp_prb_uop   <= make_uop(it);
              disp_prb_tag   <= BV_TAG_W'(t);
              dstate         <= D_PRB;
            end
          end
        end
        D_PRB: begin
          if (lsu_prb_ready) begin
            automatic item_t it = ops[cur_op].it;
            automatic int t = ops[cur_op].tag;
            automatic logic [UOP_W-1:0] u = make_uop(it);
            disp_prb_valid <= 0;
            tag_live[t] = 1;
            tag_done[t] = 0;
            tag_op[t]   = cur_op;
            rd_pend[t]  = u[BV_UOP_RDSET_LSB+:64];
            wr_pend[t]  = u[BV_UOP_WRSET_LSB+:64];
            tag_count++;
            memq.push_back(cur_op);
            ops_issued++;
            window.delete();
            shadow_at_probe = shadow;
            dstate <= D_ANS;
          end
        end
        D_ANS: begin
          if (lsu_ans_valid && debug)
            $display(
                "%0t answer op %0d fault %0d trim %0d k %0d: store %0d eew %0d v%0d base %h vl %0d vstart %0d vm %0d",
                $time,
                cur_op,
                lsu_ans_fault,
                lsu_ans_trim,
                lsu_ans_vstart,
                ops[cur_op].it.store,
                ops[cur_op].it.eew,
                ops[cur_op].it.vd,
                ops[cur_op].it.base,
                ops[cur_op].it.vl,
                ops[cur_op].it.vstart,
                ops[cur_op].it.vm
            );
          if (lsu_ans_valid) begin
            automatic item_t it = ops[cur_op].it;
            ops[cur_op].trim = lsu_ans_trim;
            ref_answer(cur_op, lsu_ans_fault, lsu_ans_trim, lsu_ans_vstart, lsu_ans_cause,
                       lsu_ans_tval);
            prog_idx <= prog_idx + 1;
            if (lsu_ans_fault && it.restart && lsu_ans_cause != BV_CAUSE_LOAD_MISALIGNED &&
                lsu_ans_cause != BV_CAUSE_STORE_MISALIGNED) begin
              automatic item_t again = it;
              again.vstart = lsu_ans_vstart;
              fault_pct[lsu_ans_tval>>12] = 0;
              prog.insert(prog_idx + 1, again);
            end
            dstate <= D_IDLE;
          end
        end
        D_FENCE: begin
          if (fence_ready) begin
            fence_valid <= 0;
            if (ops_completed != ops_issued) fail("fence answered with an op in flight");
            if (mem.reads.size() != 0 || mem.writes.size() != 0)
              fail("fence answered with a transaction outstanding");
            if (fence_flush_tlb) shadow.delete();
            prog_idx <= prog_idx + 1;
            dstate   <= D_IDLE;
          end
        end
        default: dstate <= D_IDLE;
      endcase
    end
  end

  assign disp_idle = dstate == D_IDLE || dstate == D_FENCE;
  assign seq_idle  = tag_count == 0 && memq.size() == 0 && !seq_ld_valid && !seq_st_valid;

  // ---------------------------------------------------------------------------
  // Test helpers

  task automatic defaults();
    grant_pct        = 80;
    xlt_ready_pct    = 70;
    xlt_lat_max      = 6;
    launch_pct       = 60;
    buserr_ready_pct = 50;
    mem.lat_min      = 2;
    mem.lat_max      = 20;
    mem.ready_pct    = 80;
    mem.r_stall_pct  = 10;
    mem.switch_pct   = 30;
    mem.b_lat_max    = 8;
    mem.b_lat_min    = 0;
    mem.due_order    = 0;
    mem.w_hold       = 0;
    mem.hold_read    = 0;
    loose_loads      = 0;
    ppn_salt         = 64'h3a5;
    fault_pct.delete();
    fault_kind.delete();
    mem.err_page.delete();
  endtask

  task automatic reset_all();
    rst_n     = 1;
    axi_rst_n = 1;
    #1;
    rst_n     = 0;
    axi_rst_n = 0;
    repeat (3) @(posedge clk);
    rst_n     = 1;
    axi_rst_n = 1;
    @(posedge clk);
  endtask

  task automatic clear_state();
    prog.delete();
    ops.delete();
    early_writes.delete();
    memq.delete();
    window.delete();
    shadow.delete();
    prog_idx = 0;
    ops_issued = 0;
    ops_completed = 0;
    bus_errors = 0;
    bus_reset_reports = 0;
    tag_head = 0;
    tag_count = 0;
    for (int t = 0; t < BV_NUM_TAGS; t++) begin
      tag_live[t] = 0;
      tag_done[t] = 0;
      rd_pend[t]  = 0;
      wr_pend[t]  = 0;
    end
  endtask

  function automatic item_t op(bit store, int eew, int vd, longint unsigned base, int vl,
                               int vstart = 0, bit vm = 1, bit [4:0] umop = BV_UMOP_NORMAL);
    /*verilator no_inline_task*/
    item_t it;
    it.kind = ITEM_OP;
    it.store = store;
    it.eew = eew[1:0];
    it.vd = vd[4:0];
    it.base = base;
    it.vl = vl;
    it.vstart = vstart;
    it.vm = vm;
    it.umop = umop;
    it.flush = 0;
    it.restart = 0;
    it.strided = 0;
    it.stride = 0;
    it.indexed = 0;
    it.ordered = 0;
    it.vs2 = 0;
    it.ieew = 0;
    it.nf = 1;
    it.fregs = 1;
    return it;
  endfunction

  function automatic item_t sop(bit store, int eew, int vd, longint unsigned base, longint stride,
                                int vl, int vstart = 0, bit vm = 1);
    /*verilator no_inline_task*/
    item_t it = op(store, eew, vd, base, vl, vstart, vm);
    it.strided = 1;
    it.stride  = stride;
    return it;
  endfunction

  function automatic item_t iop(bit store, int eew, int vd, longint unsigned base, int vs2,
                                int ieew, int vl, bit ordered = 0, int vstart = 0, bit vm = 1);
    /*verilator no_inline_task*/
    item_t it = op(store, eew, vd, base, vl, vstart, vm);
    it.indexed = 1;
    it.ordered = ordered;
    it.vs2     = vs2[4:0];
    it.ieew    = ieew[1:0];
    return it;
  endfunction

  // A random indexed op on the index groups v24 (EEW 8), v26 (16), v28 (32) and
  // v30 (64) that set_indices fills; data groups stay below v24
  function automatic item_t random_indexed(longint unsigned lo, bit masks);
    /*verilator no_inline_task*/
    int ieew = $urandom_range(3);
    int eew = $urandom_range(3);
    int maxvl = 128 >> ieew;
    int emul;
    int vd;
    int vl;
    int vstart;
    bit store = $urandom_range(1);
    bit vm = !masks || $urandom_range(99) < 60;
    if ((512 >> eew) < maxvl) maxvl = 512 >> eew;
    vl = 1 + $urandom_range(maxvl - 1);
    vstart = $urandom_range(99) < 20 ? $urandom_range(vl - 1) : 0;
    emul = ((vl << eew) + 63) / 64;
    emul = emul <= 1 ? 1 : emul <= 2 ? 2 : emul <= 4 ? 4 : 8;
    vd = $urandom_range(1, 23 / emul - (emul == 1 ? 0 : 1)) * emul;
    if (vd + emul > 24) vd = 24 - emul;
    if (vd == 0) vd = emul;
    return iop(store, eew, vd, lo, 24 + 2 * ieew, ieew, vl, $urandom_range(1), vstart, vm);
  endfunction

  // Index groups: offsets below span, mostly aligned to 8 bytes, some repeated
  task automatic set_indices(longint unsigned span, bit aligned = 0);
    for (int w = 0; w < 4; w++) begin
      int ib = 1 << w;
      for (int i = 0; i < 128 >> w; i++) begin
        longint unsigned v = $urandom_range(99) < 10 ? 8 * (i % 4) : $urandom_range(span - 8);
        if (w == 0) v = $urandom_range(255);
        if (aligned || $urandom_range(99) < 90) v = v & ~64'd7;
        for (int b = 0; b < ib; b++) begin
          int g = i * ib + b;
          int sl = 2 * (24 + 2 * w) + g / 32;
          vrf[sl][(g%32)*8+:8] = v[b*8+:8];
          ref_vrf[sl][(g%32)*8+:8] = v[b*8+:8];
        end
      end
    end
  endtask

  // A random segment op of any form, NF 2 to 8, data groups below v24
  function automatic item_t random_segment(longint unsigned lo, longint unsigned span, bit masks);
    /*verilator no_inline_task*/
    int nf = $urandom_range(2, 8);
    int fregs = nf > 4 ? 1 : nf > 2 ? (1 << $urandom_range(1)) : (1 << $urandom_range(2));
    int eew = $urandom_range(3);
    int maxvl = fregs * 64 >> eew;
    int vl;
    int vd;
    item_t it;
    case ($urandom_range(2))
      0: begin
        it = random_strided(lo, span, masks);
        it.eew = eew[1:0];
      end
      1: begin
        it = random_indexed(lo, masks);
        it.eew = eew[1:0];
        if ((128 >> it.ieew) < maxvl) maxvl = 128 >> it.ieew;
      end
      default: it = op($urandom_range(1), eew, 0, lo + $urandom_range(span - 1), 1);
    endcase
    if (!it.indexed && it.strided && it.stride == 0) it.stride = nf * (1 << eew);
    vl = 1 + $urandom_range(maxvl - 1);
    if (it.strided && (it.stride >= 4096 || it.stride <= -4096) && vl > 40) vl = 40;
    vd = $urandom_range(1, (24 - nf * fregs) / fregs) * fregs;
    it.vl = vl;
    it.vstart = $urandom_range(99) < 20 ? $urandom_range(vl - 1) : 0;
    it.vd = vd[4:0];
    it.nf = nf;
    it.fregs = fregs;
    it.umop = BV_UMOP_NORMAL;
    if (!it.strided && !it.indexed && it.base + vl * nf * (1 << eew) > lo + span) it.base = lo;
    if ($urandom_range(99) < 85) it.base = it.base & ~longint'((1 << eew) - 1);
    if (!it.store && !it.strided && !it.indexed && $urandom_range(99) < 20) it.umop = BV_UMOP_FF;
    return it;
  endfunction

  // a random strided op: positive, negative, zero and page-crossing strides
  function automatic item_t random_strided(longint unsigned lo, longint unsigned span, bit masks);
    /*verilator no_inline_task*/
    item_t it = random_op(lo, span, masks);
    int eb = 1 << it.eew;
    longint stride;
    case ($urandom_range(5))
      0: stride = 0;
      1: stride = eb * $urandom_range(1, 4);
      2: stride = -eb * $urandom_range(1, 4);
      3: stride = 64 * $urandom_range(1, 3);
      4: begin
        stride = 4096 + eb * $urandom_range(0, 2);
        if (it.vl > 40) it.vl = 40;
        if (it.vstart >= it.vl) it.vstart = 0;
      end
      default: stride = $urandom_range(1, 40) - 20;
    endcase
    // keep the walk inside the region
    if (stride > 0 && it.base + longint'(it.vl) * stride > lo + span + 8 * 4096)
      it.base = lo;
    if (stride < 0 && longint'(it.vl) * -stride > it.base - lo) it.base = lo + span - eb;
    if ($urandom_range(99) < 85) it.base = it.base & ~longint'(eb - 1);
    it.strided = 1;
    it.stride  = stride;
    return it;
  endfunction

  function automatic item_t fence(bit flush);
    /*verilator no_inline_task*/
    item_t it;
    it.kind  = ITEM_FENCE;
    it.flush = flush;
    return it;
  endfunction

  // a random legal unit-stride op with a group that fits the register file
  function automatic item_t random_op(longint unsigned lo, longint unsigned span, bit masks);
    /*verilator no_inline_task*/
    int eew = $urandom_range(3);
    int emul = 1 << $urandom_range(3);
    int maxvl = emul * 64 >> eew;
    int vd = $urandom_range(31 / emul) * emul;
    int vl = 1 + $urandom_range(maxvl - 1);
    int vstart = $urandom_range(99) < 20 ? $urandom_range(vl - 1) : 0;
    longint unsigned base = lo + $urandom_range(span - 1);
    bit store = $urandom_range(1);
    bit vm = !masks || $urandom_range(99) < 60;
    if ($urandom_range(99) < 85) base = base & ~longint'((1 << eew) - 1);
    if (!store && !vm && vd == 0) vd = emul;
    if (!store && vd == 0) vd = emul;
    return op(store, eew, vd, base, vl, vstart, vm);
  endfunction

  task automatic run_prog(int limit = WATCHDOG);
    int cycles = 0;
    while ((prog_idx < prog.size() || dstate != D_IDLE || ops_completed != ops_issued ||
            !lsu_idle) && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= limit)
      fail($sformatf(
           "hang: %0d of %0d items, %0d of %0d ops complete",
           prog_idx,
           prog.size(),
           ops_completed,
           ops_issued
           ));
  endtask

  task automatic final_check();
    prog.push_back(fence(1));
    run_prog();
    // take the last bus error report before the next test changes the error pages
    for (int c = 0; c < 200 && buserr_valid; c++) @(posedge clk);
    for (int s = 0; s < 64; s++)
      if (vrf[s] !== ref_vrf[s]) fail($sformatf("register slice %0d differs", s));
    foreach (touched[a]) begin
      byte unsigned d = mem.rd_byte(a);
      if (!mem.err_page.exists(a >> 12) && d != ref_rd(a)) begin
        fail($sformatf("memory %h is %h, expected %h", a, d, ref_rd(a)));
        break;
      end
    end
    // every byte the unit wrote, also where the reference wrote nothing
    foreach (mem.mem[a]) begin
      if (mem.mem[a] != ref_rd(a)) begin
        fail($sformatf("memory %h written with %h, expected %h", a, mem.mem[a], ref_rd(a)));
        break;
      end
    end
    foreach (ops[i])
      if (!ops[i].completed) begin
        fail($sformatf("op %0d never completed", i));
        break;
      end
  endtask

  task automatic begin_test(string name, int seed);
    test_name   = name;
    test_errors = 0;
    void'($value$plusargs("seed=%d", seed_offset));
    void'($urandom(seed + 1000 * seed_offset));
    defaults();
    clear_state();
    reset_all();
    for (int s = 0; s < 64; s++) begin
      for (int w = 0; w < 8; w++) vrf[s][w*32+:32] = $urandom();
      ref_vrf[s] = vrf[s];
    end
    mem.mem.delete();
    ref_mem.delete();
    touched.delete();
  endtask

  task automatic end_test();
    final_check();
    if (test_errors == 0) begin
      passed++;
      $display("PASS lsu/%s (%0d ops)", test_name, ops.size());
    end else begin
      failed++;
      $display("FAIL lsu/%s (%0d errors)", test_name, test_errors);
    end
  endtask

  `include "tb_lsu_tests.svh"
  `include "tb_lsu_beats.svh"

  // Whole-run cycle watchdog, for a wait that no test-level limit covers. A whole run
  // of seed 0, 6, 8 or 10 takes about 165,000 cycles.
  localparam int RUN_WATCHDOG = 400000;
  int run_cycles = 0;
  always @(posedge clk) begin
    run_cycles <= run_cycles + 1;
    if (run_cycles == RUN_WATCHDOG) begin
      $display("FAIL lsu/watchdog (%0d cycles in %s)", RUN_WATCHDOG, test_name);
      $display("lsu: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Both resets start high so that their assertion is an edge for the flops
  initial begin
    rst_n = 1;
    axi_rst_n = 1;
    #1;
    rst_n = 0;
    axi_rst_n = 0;
    disp_prb_valid = 0;
    seq_ld_valid = 0;
    seq_st_valid = 0;
    fence_valid = 0;
    fence_flush_tlb = 0;
    passed = 0;
    failed = 0;
    defaults();
    clear_state();
    run_tests();
    $display("lsu: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
