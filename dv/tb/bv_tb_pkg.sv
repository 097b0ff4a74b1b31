// Shared testbench state: physical memory, page table, knobs, reporting, encoders
package bv_tb_pkg;

  // Run control and reporting
  longint unsigned cycle;

  // Reports live in a class so that they stay out of line in unrolled loops
  class bv_tb_log;
    static int unsigned errors;
    static int unsigned limit   = 30;

    static function void error(string message);
      errors++;
      if (errors <= limit) $display("ERROR cycle %0d: %s", cycle, message);
      if (errors == limit) $display("ERROR limit reached, later errors are counted only");
    endfunction

    static function void note(string message);
      $display("note  cycle %0d: %s", cycle, message);
    endfunction
  endclass

  function automatic void tb_error(string message);
    bv_tb_log::error(message);
  endfunction

  function automatic void tb_note(string message);
    bv_tb_log::note(message);
  endfunction

  // Transaction trace (+trace)
  bit trace;

  // Register-file writers watched by the testbench, at least the number in any build
  localparam int TB_WR_PORTS = 8;

  // Physical memory, never reset with the unit
  logic [7:0] phys_mem[longint unsigned];

  // Bytes whose final value is free (a write answered with an error)
  bit excused_pa[longint unsigned];

  function automatic logic [7:0] mem_read(longint unsigned pa);
    return phys_mem.exists(pa) ? phys_mem[pa] : 8'h00;
  endfunction

  function automatic void mem_write(longint unsigned pa, logic [7:0] data);
    phys_mem[pa] = data;
  endfunction

  // Page table
  localparam longint unsigned PAGE_BYTES = 4096;
  localparam longint unsigned PPN_MASK = (64'd1 << 44) - 1;
  bit scramble_pages;
  longint unsigned page_ppn[longint unsigned];
  bit ppn_taken[longint unsigned];

  // Fault injection: 0 ok, 1 page fault, 2 access fault, per page and access kind
  int unsigned fault_load[longint unsigned];
  int unsigned fault_store[longint unsigned];

  // Pages whose table entry turns to a page fault once an answer has been given
  bit flip_after_answer[longint unsigned];

  // Last answer given for a page, the view the unit works from
  int unsigned last_answer_load[longint unsigned];
  int unsigned last_answer_store[longint unsigned];

  function automatic longint unsigned vpn_to_ppn(longint unsigned vpn);
    longint unsigned ppn;
    if (page_ppn.exists(vpn)) return page_ppn[vpn];
    if (!scramble_pages) begin
      ppn = vpn & PPN_MASK;
    end else begin
      do ppn = 64'h4_0000 + longint'($urandom_range(0, 32'h3_ffff)); while (ppn_taken.exists(ppn));
    end
    page_ppn[vpn]  = ppn;
    ppn_taken[ppn] = 1;
    return ppn;
  endfunction

  function automatic longint unsigned va_to_pa(longint unsigned va);
    return (vpn_to_ppn(va >> 12) << 12) | (va & 64'hfff);
  endfunction

  function automatic int unsigned table_fault(longint unsigned vpn, bit is_store);
    if (is_store) return fault_store.exists(vpn) ? fault_store[vpn] : 0;
    return fault_load.exists(vpn) ? fault_load[vpn] : 0;
  endfunction

  // Fault oracle for the reference model
  function automatic int unsigned oracle_fault(longint unsigned va, bit is_store);
    longint unsigned vpn = va >> 12;
    if (is_store && last_answer_store.exists(vpn)) return last_answer_store[vpn];
    if (!is_store && last_answer_load.exists(vpn)) return last_answer_load[vpn];
    return table_fault(vpn, is_store);
  endfunction

  function automatic void repair_page(longint unsigned vpn);
    fault_load.delete(vpn);
    fault_store.delete(vpn);
    flip_after_answer.delete(vpn);
    last_answer_load.delete(vpn);
    last_answer_store.delete(vpn);
  endfunction

  // Virtual access through the page table (scalar stores and final compare)
  function automatic logic [7:0] vmem_read(longint unsigned va);
    return mem_read(va_to_pa(va));
  endfunction

  function automatic void vmem_write(longint unsigned va, logic [7:0] data);
    mem_write(va_to_pa(va), data);
  endfunction

  // Model knobs
  int unsigned xlt_lat_min = 1;
  int unsigned xlt_lat_max = 4;
  int unsigned xlt_ready_pct = 80;
  int unsigned axi_lat_min = 4;
  int unsigned axi_lat_max = 12;
  int unsigned ar_ready_pct = 80;
  int unsigned aw_ready_pct = 80;
  int unsigned w_ready_pct = 80;
  int unsigned r_stall_pct = 10;
  int unsigned b_stall_pct = 10;
  int unsigned b_lat_min = 2;
  int unsigned b_lat_max = 10;
  int unsigned rsp_ready_pct = 90;
  int unsigned req_gap_pct = 0;

  function automatic void set_performance_knobs();
    axi_lat_min = 40;
    axi_lat_max = 60;
    r_stall_pct = 10;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_stall_pct = 0;
    b_lat_min = 40;
    b_lat_max = 60;
    xlt_ready_pct = 100;
    xlt_lat_min = 1;
    xlt_lat_max = 2;
    rsp_ready_pct = 100;
    req_gap_pct = 0;
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  // Bus error injection, keyed by the physical address of a 32-byte beat
  logic [1:0] read_error_beat[longint unsigned];
  logic [1:0] write_error_beat[longint unsigned];

  // Order of reads: one record per AR in the order taken, completed with the cycle of its
  // last beat
  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    longint unsigned ar_cycle;
    longint unsigned done_cycle;
    logic [4:0] id;
  } read_record_t;
  read_record_t read_log[$];
  bit read_log_on;

  // Read data taken from memory when each beat is sent instead of when the AR is taken,
  // so that a write by another agent during the read is seen by later beats only
  bit read_sample_late;

  // Bytes taken from write beats, drained by the store checker. OLD marks a burst issued
  // before the last unit reset.
  typedef struct {
    longint unsigned pa;
    logic [7:0] data;
    bit old;
  } byte_write_t;
  byte_write_t observed_writes[$];

  // Traffic statistics for the figures
  longint unsigned r_first_cycle, r_last_cycle, r_beats;
  longint unsigned w_first_cycle, w_last_cycle, w_beats;

  function automatic void clear_traffic_stats();
    r_first_cycle = 0;
    r_last_cycle = 0;
    r_beats = 0;
    w_first_cycle = 0;
    w_last_cycle = 0;
    w_beats = 0;
  endfunction

  // Instruction encoders
  localparam logic [6:0] OPC_OP_V = 7'h57;
  localparam logic [6:0] OPC_LOAD_FP = 7'h07;
  localparam logic [6:0] OPC_STORE_FP = 7'h27;

  function automatic logic [10:0] vtype_imm(int sew_bits, int lmul, bit tail_agnostic,
                                            bit mask_agnostic);
    logic [2:0] vsew;
    logic [2:0] vlmul;
    case (sew_bits)
      8: vsew = 0;
      16: vsew = 1;
      32: vsew = 2;
      default: vsew = 3;
    endcase
    case (lmul)
      1: vlmul = 0;
      2: vlmul = 1;
      4: vlmul = 2;
      8: vlmul = 3;
      -8: vlmul = 5;
      -4: vlmul = 6;
      default: vlmul = 7;
    endcase
    return {3'b000, mask_agnostic, tail_agnostic, vsew, vlmul};
  endfunction

  function automatic logic [31:0] enc_vsetvli(int rd, int rs1, logic [10:0] vtypei);
    /*verilator no_inline_task*/
    return {1'b0, vtypei, 5'(rs1), 3'b111, 5'(rd), OPC_OP_V};
  endfunction

  function automatic logic [31:0] enc_vsetivli(int rd, int uimm, logic [9:0] vtypei);
    return {2'b11, vtypei, 5'(uimm), 3'b111, 5'(rd), OPC_OP_V};
  endfunction

  function automatic logic [31:0] enc_vsetvl(int rd, int rs1, int rs2);
    return {7'b1000000, 5'(rs2), 5'(rs1), 3'b111, 5'(rd), OPC_OP_V};
  endfunction

  function automatic logic [2:0] width_field(int eew_bits);
    case (eew_bits)
      8: return 3'b000;
      16: return 3'b101;
      32: return 3'b110;
      default: return 3'b111;
    endcase
  endfunction

  // Unit-stride, fault-only-first and whole-register accesses
  function automatic logic [31:0] enc_vle(int eew_bits, int vd, int rs1, bit vm = 1);
    /*verilator no_inline_task*/
    return {3'b000, 1'b0, 2'b00, vm, 5'b00000, 5'(rs1), width_field(eew_bits), 5'(vd), OPC_LOAD_FP};
  endfunction

  function automatic logic [31:0] enc_vleff(int eew_bits, int vd, int rs1, bit vm = 1);
    return {3'b000, 1'b0, 2'b00, vm, 5'b10000, 5'(rs1), width_field(eew_bits), 5'(vd), OPC_LOAD_FP};
  endfunction

  function automatic logic [31:0] enc_vse(int eew_bits, int vs3, int rs1, bit vm = 1);
    /*verilator no_inline_task*/
    return {
      3'b000, 1'b0, 2'b00, vm, 5'b00000, 5'(rs1), width_field(eew_bits), 5'(vs3), OPC_STORE_FP
    };
  endfunction

  function automatic logic [31:0] enc_vlse(int eew_bits, int vd, int rs1, int rs2, bit vm = 1);
    return {3'b000, 1'b0, 2'b10, vm, 5'(rs2), 5'(rs1), width_field(eew_bits), 5'(vd), OPC_LOAD_FP};
  endfunction

  // Any vector load or store: MOP 0 unit-stride, 1 indexed unordered, 2 strided, 3 indexed
  // ordered. FIELD is lumop/sumop, rs2 or vs2, and WIDTH the encoded EEW.
  function automatic logic [31:0] enc_vmem(bit store, int nf, int mop, bit vm, int field,
                                           int width_bits, int vd, int rs1);
    /*verilator no_inline_task*/
    return {
      3'(nf - 1),
      1'b0,
      2'(mop),
      vm,
      5'(field),
      5'(rs1),
      width_field(width_bits),
      5'(vd),
      store ? OPC_STORE_FP : OPC_LOAD_FP
    };
  endfunction

  function automatic logic [31:0] enc_vlre(int nregs, int eew_bits, int vd, int rs1);
    /*verilator no_inline_task*/
    return {
      3'(nregs - 1),
      1'b0,
      2'b00,
      1'b1,
      5'b01000,
      5'(rs1),
      width_field(eew_bits),
      5'(vd),
      OPC_LOAD_FP
    };
  endfunction

  function automatic logic [31:0] enc_vsr(int nregs, int vs3, int rs1);
    return {3'(nregs - 1), 1'b0, 2'b00, 1'b1, 5'b01000, 5'(rs1), 3'b000, 5'(vs3), OPC_STORE_FP};
  endfunction

  // OPFVV arithmetic
  localparam logic [5:0] F6_VFADD = 6'b000000;
  localparam logic [5:0] F6_VFMUL = 6'b100100;
  localparam logic [5:0] F6_VFMACC = 6'b101100;
  localparam logic [5:0] F6_VFNMACC = 6'b101101;
  localparam logic [5:0] F6_VFMSAC = 6'b101110;

  // Any OP-V arithmetic form, funct3 selecting OPIVV to OPMVX
  function automatic logic [31:0] enc_opv(logic [5:0] funct6, logic [2:0] funct3, int vd, int vs2,
                                          int vs1, bit vm = 1);
    /*verilator no_inline_task*/
    return {funct6, vm, 5'(vs2), 5'(vs1), funct3, 5'(vd), OPC_OP_V};
  endfunction

  function automatic logic [31:0] enc_opfvv(logic [5:0] funct6, int vd, int vs2, int vs1,
                                            bit vm = 1);
    /*verilator no_inline_task*/
    return {funct6, vm, 5'(vs2), 5'(vs1), 3'b001, 5'(vd), OPC_OP_V};
  endfunction

  function automatic logic [31:0] enc_opfvf(logic [5:0] funct6, int vd, int vs2, int rs1,
                                            bit vm = 1);
    return {funct6, vm, 5'(vs2), 5'(rs1), 3'b101, 5'(vd), OPC_OP_V};
  endfunction

  // Custom-2 dot and transform instructions
  localparam logic [6:0] OPC_CUSTOM2 = 7'h5b;

  function automatic logic [31:0] enc_custom(logic [5:0] funct6, logic [2:0] funct3, int vd,
                                             int vs2, int vs1);
    return {funct6, 1'b1, 5'(vs2), 5'(vs1), funct3, 5'(vd), OPC_CUSTOM2};
  endfunction

  function automatic logic [31:0] enc_vftrv4(int vd, int vs2, int vs1);
    return enc_custom(6'b000000, 3'b001, vd, vs2, vs1);
  endfunction

  function automatic logic [31:0] enc_vfdot4(int vd, int vs2, int vs1);
    return enc_custom(6'b000001, 3'b001, vd, vs2, vs1);
  endfunction

  function automatic logic [31:0] enc_vfdot4bf(int vd, int vs2, int vs1);
    return enc_custom(6'b000001, 3'b010, vd, vs2, vs1);
  endfunction

  // Program items, one per stimulus record of the stream
  typedef enum {
    ITEM_V,
    ITEM_S,
    ITEM_F,
    ITEM_C
  } item_kind_e;

  typedef struct {
    item_kind_e kind;
    int unsigned seq;
    logic [31:0] insn;
    logic [63:0] op1;
    logic [63:0] op2;
    logic [2:0] frm;
    logic [1:0] vxrm;
    logic [8:0] vstart;
    int unsigned expect_kind;  // 0..4 as in the stimulus, 7 = model only
    logic [63:0] expect_result;
    longint unsigned addr;
    int unsigned size;
    logic [63:0] data;
    int unsigned csr;
    logic [63:0] csr_old;
    logic [63:0] csr_new;
  } item_t;

  localparam int unsigned EXPECT_MODEL_ONLY = 7;

  function automatic item_t item_vec(logic [31:0] insn, logic [63:0] op1 = 0, logic [63:0] op2 = 0,
                                     logic [8:0] vstart = 0, logic [2:0] frm = 0);
    /*verilator no_inline_task*/
    item_t item;
    item = '{kind: ITEM_V, default: 0};
    item.kind = ITEM_V;
    item.insn = insn;
    item.op1 = op1;
    item.op2 = op2;
    item.vstart = vstart;
    item.frm = frm;
    item.expect_kind = EXPECT_MODEL_ONLY;
    return item;
  endfunction

  function automatic item_t item_fence();
    /*verilator no_inline_task*/
    item_t item;
    item = '{kind: ITEM_F, default: 0};
    item.kind = ITEM_F;
    item.data = 3;
    return item;
  endfunction

  // Fence that also empties the micro-TLB, as after a page-table change
  function automatic item_t item_fence_flush();
    /*verilator no_inline_task*/
    item_t item;
    item = '{kind: ITEM_F, default: 0};
    item.data = 4;
    return item;
  endfunction

  // A read of a CSR by the core, with the value it must see
  function automatic item_t item_csr_read(int unsigned csr, logic [63:0] value);
    /*verilator no_inline_task*/
    item_t item;
    item = '{kind: ITEM_C, default: 0};
    item.kind = ITEM_C;
    item.csr = csr;
    item.csr_old = value;
    item.csr_new = value;
    return item;
  endfunction

  function automatic item_t item_store(longint unsigned addr, int unsigned size, logic [63:0] data);
    /*verilator no_inline_task*/
    item_t item;
    item = '{kind: ITEM_S, default: 0};
    item.kind = ITEM_S;
    item.addr = addr;
    item.size = size;
    item.data = data;
    return item;
  endfunction

  // Expected final state from the reference ISS
  bit iss_final_valid;
  logic [63:0] iss_vl, iss_vtype, iss_vstart;
  logic [4:0] iss_fflags;
  logic iss_vxsat;
  logic [511:0] iss_vreg[32];
  logic [63:0] iss_mem[longint unsigned];
  longint unsigned region_base, region_bytes;

endpackage
