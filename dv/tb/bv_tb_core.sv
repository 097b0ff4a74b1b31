// Scalar-core model: replays a program on the dispatch port and checks every answer
module bv_tb_core
  import bv_tb_pkg::*;
  import bv_ref_pkg::*;
  import bv_tb_ref_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    output logic                       disp_req_valid,
    input  logic                       disp_req_ready,
    output logic [               31:0] disp_req_insn,
    output logic [               63:0] disp_req_rs1,
    output logic [               63:0] disp_req_rs2,
    output logic [                2:0] disp_req_frm,
    output logic [                1:0] disp_req_vxrm,
    output logic [                8:0] disp_req_vstart,
    input  logic                       disp_rsp_valid,
    output logic                       disp_rsp_ready,
    input  logic [                1:0] disp_rsp_status,
    input  logic [                4:0] disp_rsp_cause,
    input  logic [               63:0] disp_rsp_tval,
    input  logic [                8:0] disp_rsp_vstart,
    input  logic [               63:0] disp_rsp_result,
    input  logic                       disp_rsp_vl_valid,
    input  logic [                9:0] disp_rsp_vl,
    input  logic [               63:0] disp_rsp_vtype,
    output logic                       disp_trap_ack,
    input  logic                       cmpl_valid,
    input  logic [                4:0] cmpl_fflags,
    input  logic                       cmpl_vxsat,
    output logic                       fence_valid,
    output logic                       fence_flush_tlb,
    input  logic                       fence_ready,
    input  logic                       buserr_valid,
    output logic                       buserr_ready,
    input  logic                       buserr_write,
    input  logic [                1:0] buserr_resp,
    input  logic [               55:0] buserr_addr,
    input  logic                       buserr_overflow,
    input  logic [    TB_WR_PORTS-1:0] vrf_wr_valid,
    input  logic [  TB_WR_PORTS*6-1:0] vrf_wr_slice,
    input  logic [TB_WR_PORTS*BV_TAG_W-1:0] vrf_wr_tag,
    input  logic [TB_WR_PORTS*256-1:0] vrf_wr_data,
    input  logic [ TB_WR_PORTS*32-1:0] vrf_wr_be,
    input  logic [    TB_WR_PORTS-1:0] vrf_wr_grant
);

  // Scratch areas outside every program region
  localparam longint unsigned ZERO_BASE = 64'h7f00_0000;
  localparam longint unsigned DUMP_BASE = 64'h7f00_1000;

  bv_tb_ref model;

  // Program and its send state
  item_t program_items[$];

  typedef struct {
    int unsigned index;
    item_t item;
  } sent_t;

  sent_t outstanding[$];

  // Architectural state seen through the ports
  logic [9:0] dut_vl;
  logic [63:0] dut_vtype;
  logic [4:0] dut_fflags;
  logic dut_vxsat;
  logic [4:0] model_fflags;
  logic model_vxsat;
  int unsigned cmpl_count;
  int unsigned issue_count;
  int unsigned next_tag;

  // Run statistics and test hooks
  int unsigned responses;
  int unsigned custom_accepts;
  int unsigned traps_fault;
  int unsigned traps_illegal;
  int unsigned restarts;
  int unsigned trims;
  logic [63:0] last_fault_tval;
  int unsigned last_fault_vstart;
  int unsigned last_fault_cause;
  int unsigned last_trim_vl;
  longint unsigned first_req_cycle;
  longint unsigned last_rsp_cycle;
  longint unsigned last_cmpl_cycle;
  bit hold_across_trap = 1;
  int unsigned trap_ack_min = 1;
  int unsigned trap_ack_max = 6;

  // The acknowledge waits while this is set
  bit trap_ack_hold;

  // One acknowledge pulse outside any trap window, in the first cycle the unit takes requests
  bit stray_ack;
  int unsigned stray_acks;

  // A fence raised in the trap window, before the acknowledge
  bit fence_before_ack;
  int unsigned fences_in_window;
  int unsigned flush_after_fault_pct = 50;
  bit abort_run;
  bit running;

  // A trimmed fault-only-first load leaves the ISS's fault-free run behind, so from then on
  // the program is compared with the reference model alone
  bit follow_iss;

  // Bus-error reports are not taken while this is set
  bit buserr_hold;

  // Masked fault-only-first loads that may get a load fault on their page as they are
  // presented. The first of them with element 0 masked off gets it, so the fault trims
  // the load instead of trapping. A flushing fence ahead of each empties the micro-TLB.
  bit trim_candidate[int unsigned];
  bit trim_injected;

  typedef struct {
    bit write;
    logic [1:0] resp;
    longint unsigned addr;
    bit overflow;
  } buserr_t;
  buserr_t bus_errors[$];

  // Responses as the unit gave them, kept while rsp_log_on is set
  typedef struct {
    int unsigned index;
    logic [1:0] status;
    logic [4:0] cause;
    logic [63:0] tval;
    logic [8:0] vstart;
    logic [63:0] result;
    logic vl_valid;
    logic [9:0] vl;
    logic [63:0] vtype;
  } rsp_seen_t;
  rsp_seen_t rsp_log[$];
  bit rsp_log_on;

  // Flags of each micro-op, {vxsat, fflags}. The model's flags take those of a micro-op
  // when it completes, so the flags of micro-ops abandoned by a unit reset never reach
  // them. Completions are matched to micro-ops in issue order, as the writes are.
  typedef struct {
    logic [5:0] flags;
    int unsigned index;
  } uop_flags_t;

  uop_flags_t answered_flags[int unsigned];
  logic [5:0] completed_flags[int unsigned];

  // Register-file write check, one record per tag
  typedef struct {
    bit valid;
    int unsigned index;
    int unsigned uop;
    logic [31:0] insn;
    logic [511:0] after[32];
    logic [63:0] mask[32];
    logic [63:0] written[32];
  } wr_record_t;

  wr_record_t tag_record[BV_NUM_TAGS];

  typedef struct {
    int unsigned tag;
    int unsigned uop;
    int unsigned slice;
    logic [31:0] be;
    logic [255:0] data;
    longint unsigned at_cycle;
  } vrf_write_t;

  vrf_write_t early_writes[$];
  logic [63:0] excused_vreg[32];

  // Stored-byte check, per physical byte in program order
  logic [7:0] store_expect[longint unsigned][$];
  logic [7:0] store_early[longint unsigned][$];
  bit touched_va[longint unsigned];

  // Bytes of write bursts that a bus reset may have dropped before they were sent
  bit store_may_skip[longint unsigned];

  // Final-state results
  int unsigned final_mismatches;

  // Testbench state starts clear, also under random initial values
  initial begin
    foreach (excused_vreg[r]) excused_vreg[r] = '0;
    trims = 0;
    fence_before_ack = 0;
    fences_in_window = 0;
    trap_ack_hold = 0;
    stray_ack = 0;
    stray_acks = 0;
    last_trim_vl = 0;
    last_fault_tval = '0;
    last_fault_vstart = 0;
    last_fault_cause = 0;
    follow_iss = 1;
    buserr_hold = 0;
    rsp_log_on = 0;
    trim_injected = 0;
    model = new();
    disp_req_valid = 1'b0;
    disp_rsp_ready = 1'b0;
    disp_trap_ack = 1'b0;
    fence_valid = 1'b0;
    fence_flush_tlb = 1'b0;
    buserr_ready = 1'b0;
  end

  // ---------------------------------------------------------------------------------------
  // Program loading

  function automatic int load_stim(string path);
    int fd;
    string line;
    string keyword;
    int unsigned count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open stimulus %s", path));
      return 0;
    end
    iss_final_valid = 0;
    while ($fgets(
        line, fd
    )) begin
      if (line.len() == 0 || line[0] == "#") continue;
      void'($sscanf(line, "%s", keyword));
      case (keyword)
        "MI": begin
          longint unsigned addr;
          logic [63:0] data;
          void'($sscanf(line, "MI %h %h", addr, data));
          preload(addr, data);
        end
        "REGION": void'($sscanf(line, "REGION %h %h", region_base, region_bytes));
        "V": begin
          item_t item;
          int unsigned kind;
          item = '{kind: ITEM_V, default: 0};
          item.kind = ITEM_V;
          void'($sscanf(
              line,
              "V %h %h %h %h %h %h %h %h %h %h",
              item.seq,
              item.addr,
              item.insn,
              item.op1,
              item.op2,
              item.frm,
              item.vxrm,
              item.vstart,
              kind,
              item.expect_result
          ));
          item.expect_kind = kind;
          program_items.push_back(item);
          count++;
        end
        "S": begin
          item_t item;
          item = '{kind: ITEM_S, default: 0};
          item.kind = ITEM_S;
          void'($sscanf(line, "S %h %h %h %h", item.seq, item.addr, item.size, item.data));
          program_items.push_back(item);
        end
        "F": begin
          item_t item;
          item = '{kind: ITEM_F, default: 0};
          item.kind = ITEM_F;
          void'($sscanf(line, "F %h %h", item.seq, item.data));
          program_items.push_back(item);
        end
        "C": begin
          item_t item;
          item = '{kind: ITEM_C, default: 0};
          item.kind = ITEM_C;
          void'($sscanf(line, "C %h %h %h %h", item.seq, item.csr, item.csr_old, item.csr_new));
          program_items.push_back(item);
        end
        "FVL": void'($sscanf(line, "FVL %h", iss_vl));
        "FVTYPE": void'($sscanf(line, "FVTYPE %h", iss_vtype));
        "FVSTART": void'($sscanf(line, "FVSTART %h", iss_vstart));
        "FFLAGS": void'($sscanf(line, "FFLAGS %h", iss_fflags));
        "FVXSAT": void'($sscanf(line, "FVXSAT %h", iss_vxsat));
        "FVREG": begin
          int unsigned n;
          logic [511:0] value;
          void'($sscanf(line, "FVREG %h %h", n, value));
          iss_vreg[n] = value;
        end
        "FMEM": begin
          longint unsigned addr;
          logic [63:0] data;
          void'($sscanf(line, "FMEM %h %h", addr, data));
          iss_mem[addr] = data;
        end
        "END": iss_final_valid = 1;
        default: ;
      endcase
    end
    $fclose(fd);
    if (!iss_final_valid) tb_error($sformatf("stimulus %s has no END record", path));
    return count;
  endfunction

  // Initial memory goes to the memory model and the reference model alike
  function automatic void preload(longint unsigned va, logic [63:0] data);
    for (int b = 0; b < 8; b++) begin
      vmem_write(va + b, data[8*b+:8]);
      touched_va[va+b] = 1;
    end
    model.load_image(va, data);
  endfunction

  function automatic void preload_bytes(longint unsigned va, int unsigned bytes,
                                        logic [7:0] data[$]);
    for (int b = 0; b < bytes; b++) begin
      vmem_write(va + b, data[b]);
      model.write_byte(va + b, data[b]);
      touched_va[va+b] = 1;
    end
  endfunction

  function automatic void add(item_t item);
    program_items.push_back(item);
  endfunction

  // Registers start from zero through whole-register loads, since the file is not reset
  function automatic void add_zero_prologue();
    for (int b = 0; b < 512; b += 8) preload(ZERO_BASE + b, 64'd0);
    for (int r = 0; r < 32; r += 8) add(item_vec(enc_vlre(8, 8, r, 10), ZERO_BASE));
  endfunction

  function automatic void add_dump_epilogue();
    add(item_fence());
    for (int r = 0; r < 32; r += 8) add(item_vec(enc_vsr(8, r, 11), DUMP_BASE + 64 * r));
    add(item_fence());
  endfunction

  // ---------------------------------------------------------------------------------------
  // Unit reset: everything in flight is abandoned

  function automatic void unit_reset_state();
    outstanding.delete();
    dut_vl = '0;
    dut_vtype = 64'h8000_0000_0000_0000;
    cmpl_count = 0;
    issue_count = 0;
    next_tag = 0;
    foreach (tag_record[t]) tag_record[t].valid = 0;
    early_writes.delete();
    answered_flags.delete();
    completed_flags.delete();
    model.reset();
  endfunction

  // Stores of abandoned instructions may or may not reach memory
  function automatic void forget_store_checks();
    store_expect.delete();
    store_early.delete();
    store_choice.delete();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Response check

  function automatic bit is_vset(logic [31:0] insn);
    return insn[6:0] == 7'h57 && insn[14:12] == 3'b111;
  endfunction

  function automatic bit is_mem(logic [31:0] insn);
    return insn[6:0] == 7'h07 || insn[6:0] == 7'h27;
  endfunction

  // Element count that decides whether an accepted instruction issues a micro-op
  function automatic int unsigned effective_vl(logic [31:0] insn, int unsigned vl_before);
    if (is_mem(insn) && insn[27:26] == 2'b00) begin
      int unsigned eew_bytes;
      case (insn[14:12])
        3'b000:  eew_bytes = 1;
        3'b101:  eew_bytes = 2;
        3'b110:  eew_bytes = 4;
        default: eew_bytes = 8;
      endcase
      if (insn[24:20] == 5'h08) return (int'(insn[31:29]) + 1) * 64 / eew_bytes;
      if (insn[24:20] == 5'h0b) return (vl_before + 7) / 8;
    end
    // vmv.x.s and vfmv.f.s read element 0 whatever vl and vstart are
    if (insn[6:0] == 7'h57 && insn[31:26] == 6'b010000 && insn[19:15] == 5'd0 &&
        (insn[14:12] == 3'b010 || insn[14:12] == 3'b001))
      return 512;
    // Whole-register moves ignore vl and count elements of SEW
    if (insn[6:0] == 7'h57 && insn[14:12] == 3'b011 && insn[31:26] == 6'b100111)
      return (int'(insn[19:15]) + 1) * 64 / (1 << dut_vtype[5:3]);
    return vl_before;
  endfunction

  function automatic string item_text(int unsigned index, item_t item);
    return $sformatf("#%0d seq %0h insn %h op1 %h vstart %0d", index, item.seq, item.insn, item.op1,
                     item.vstart);
  endfunction

  function automatic void check_response(int unsigned index, item_t item, bv_ref_rsp wanted,
                                         logic [1:0] status, logic [4:0] cause, logic [63:0] tval,
                                         logic [8:0] vstart, logic [63:0] result, logic vl_valid,
                                         logic [9:0] vl, logic [63:0] vtype);
    string where = item_text(index, item);

    // An illegal instruction writes no vl and returns no result, whatever the model says
    if (status == BV_RSP_ILLEGAL && (cause != BV_CAUSE_ILLEGAL_INSN || tval != 64'(item.insn) ||
                                     vstart != 0 || result != 0 || vl_valid))
      tb_error($sformatf(
               "%s: illegal with cause %0d tval %h vstart %0d result %h vl_valid %0d",
               where,
               cause,
               tval,
               vstart,
               result,
               vl_valid
               ));
    if (status != wanted.status) begin
      tb_error($sformatf(
               "%s: status %0d, model %0d (cause %0d tval %h vstart %0d)",
               where,
               status,
               wanted.status,
               wanted.cause,
               wanted.tval,
               wanted.vstart
               ));
      return;
    end
    if (status != BV_RSP_ACCEPT && (cause != wanted.cause || tval != wanted.tval))
      tb_error($sformatf(
               "%s: cause %0d tval %h, model cause %0d tval %h",
               where,
               cause,
               tval,
               wanted.cause,
               wanted.tval
               ));
    if (status == BV_RSP_FAULT && vstart != wanted.vstart)
      tb_error($sformatf("%s: fault vstart %0d, model %0d", where, vstart, wanted.vstart));
    if (status != BV_RSP_FAULT && vstart != 0)
      tb_error($sformatf("%s: vstart %0d on a response that is not a fault", where, vstart));
    if (result != (wanted.has_result ? wanted.result : 64'd0))
      tb_error($sformatf("%s: result %h, model %h", where, result, wanted.result));
    if (vl_valid != wanted.vl_valid)
      tb_error($sformatf("%s: vl_valid %0d, model %0d", where, vl_valid, wanted.vl_valid));
    else if (vl_valid && (vl != wanted.vl || vtype != wanted.vtype))
      tb_error(
          $sformatf(
          "%s: vl %0d vtype %h, model vl %0d vtype %h", where, vl, vtype, wanted.vl, wanted.vtype));

    // Reference ISS, which never saw an injected fault
    if (item.expect_kind != EXPECT_MODEL_ONLY && follow_iss) begin
      case (item.expect_kind)
        0, 1, 2: begin
          if (status == BV_RSP_ILLEGAL)
            tb_error($sformatf("%s: illegal, the ISS accepted it", where));
          else if (status == BV_RSP_FAULT && wanted.status != BV_RSP_FAULT)
            tb_error($sformatf("%s: fault without an injected fault", where));
          else if (status == BV_RSP_ACCEPT && item.expect_kind != 0 && result != item.expect_result)
            tb_error($sformatf("%s: result %h, ISS %h", where, result, item.expect_result));
        end
        3:
        if (status != BV_RSP_ILLEGAL)
          tb_error($sformatf("%s: status %0d, expected illegal", where, status));
        else if (cause != 5'd2 || tval != 64'(item.insn))
          tb_error($sformatf("%s: illegal with cause %0d tval %h", where, cause, tval));
        4:
        if (status != BV_RSP_FAULT)
          tb_error($sformatf("%s: status %0d, expected fault", where, status));
        default: ;
      endcase
    end
  endfunction

  // Record what the instruction that owns the next tag must write
  function automatic void open_record(int unsigned index);
    int unsigned tag = next_tag;
    if (tag_record[tag].valid) close_record(tag);
    tag_record[tag].valid = 1;
    tag_record[tag].index = index;
    tag_record[tag].uop   = issue_count;
    tag_record[tag].insn = index < program_items.size() ? program_items[index].insn : '0;
    for (int r = 0; r < 32; r++) begin
      tag_record[tag].after[r] = model.get_vreg(r);
      tag_record[tag].mask[r] = model.get_wr_mask(r);
      tag_record[tag].written[r] = '0;
    end
    if (trace) tb_note($sformatf("record #%0d tag %0d micro-op %0d", index, tag, issue_count));
    next_tag = (next_tag + 1) % BV_NUM_TAGS;
    issue_count++;
    if (trace)
      for (int r = 0; r < 32; r++)
      if (tag_record[tag].mask[r] != 0)
        tb_note($sformatf("record tag %0d #%0d: v%0d bytes %h", tag, index, r, tag_record[tag].mask[r]));

    // Writes that came before the answer
    for (int i = 0; i < early_writes.size(); i++) begin
      if (early_writes[i].uop == issue_count - 1) begin
        vrf_write_t write = early_writes[i];
        early_writes.delete(i);
        i--;
        check_vrf_write(write);
      end
    end
  endfunction

  function automatic void close_record(int unsigned tag);
    for (int r = 0; r < 32; r++) begin
      logic [63:0] missing;
      missing = tag_record[tag].mask[r] & ~tag_record[tag].written[r] & ~excused_vreg[r];
      if (missing != 0)
        tb_error(
            $sformatf(
            "tag %0d (#%0d insn %h): v%0d bytes %h never written", tag, tag_record[tag].index,
            tag_record[tag].insn, r, missing));
    end
    tag_record[tag].valid = 0;
  endfunction

  function automatic void check_vrf_write(vrf_write_t write);
    int unsigned tag = write.tag;
    int unsigned reg_index = write.slice / 2;
    int unsigned byte_base = (write.slice % 2) * 32;
    if (!tag_record[tag].valid || tag_record[tag].uop != write.uop) begin
      tb_error($sformatf(
               "vrf write cycle %0d tag %0d slice %0d belongs to micro-op %0d, which has no record",
               write.at_cycle,
               tag,
               write.slice,
               write.uop
               ));
      return;
    end
    for (int b = 0; b < 32; b++) begin
      if (write.be[b]) begin
        logic [7:0] wanted = tag_record[tag].after[reg_index][8*(byte_base+b)+:8];
        if (write.data[8*b+:8] != wanted && !excused_vreg[reg_index][byte_base+b]) begin
          tb_error($sformatf(
                   "vrf write cycle %0d tag %0d (#%0d insn %h) slice %0d byte %0d: %h, model %h",
                   write.at_cycle,
                   tag,
                   tag_record[tag].index,
                   tag_record[tag].insn,
                   write.slice,
                   b,
                   write.data[8*b+:8],
                   wanted
                   ));
          break;
        end
        tag_record[tag].written[reg_index][byte_base+b] = 1'b1;
      end
    end
  endfunction

  // Bytes that one vsuxei wrote more than once. The model then has no single outcome, so
  // every write of such a byte may carry any of its values, and memory adopts the unit's
  // value at the next fence.
  typedef struct {
    longint unsigned va;
    logic [7:0] values[$];
    int unsigned writes_left;
    bit overwritten;
  } choice_t;

  choice_t store_choice[longint unsigned];
  bit free_va[longint unsigned];

  function automatic bit choice_takes(longint unsigned pa, logic [7:0] data);
    if (!store_choice.exists(pa) || store_choice[pa].writes_left == 0) return 0;
    foreach (store_choice[pa].values[i]) begin
      if (store_choice[pa].values[i] == data) begin
        store_choice[pa].writes_left--;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void drain_early_choices(longint unsigned pa);
    if (!store_early.exists(pa)) return;
    while (store_early[pa].size() != 0) begin
      if (!choice_takes(pa, store_early[pa][0])) return;
      void'(store_early[pa].pop_front());
    end
  endfunction

  function automatic void expect_stores();
    int unsigned times[longint unsigned];
    bit unmodeled = model.get_unmodeled();
    if (unmodeled) begin
      tb_note("vsuxei writes a byte more than once, any of its values may stay");
      for (int n = 0; n < model.store_count(); n++) begin
        longint unsigned va;
        logic [7:0] data;
        model.get_store(n, va, data);
        times[va] = times.exists(va) ? times[va] + 1 : 1;
      end
    end
    for (int n = 0; n < model.store_count(); n++) begin
      longint unsigned va;
      longint unsigned pa;
      logic [7:0] data;
      model.get_store(n, va, data);
      touched_va[va] = 1;
      pa = va_to_pa(va);
      if (unmodeled && times[va] > 1) begin
        if (!store_choice.exists(pa)) begin
          store_choice[pa].va = va;
          store_choice[pa].values.delete();
          store_choice[pa].writes_left = 0;
          store_choice[pa].overwritten = 0;
        end
        store_choice[pa].values.push_back(data);
        store_choice[pa].writes_left++;
        free_va[va] = 1;
        drain_early_choices(pa);
        continue;
      end
      // A later store decides the byte, so the earlier choice is not settled from memory
      if (store_choice.exists(pa)) store_choice[pa].overwritten = 1;
      if (store_early.exists(pa) && store_early[pa].size() != 0) begin
        logic [7:0] seen = store_early[pa].pop_front();
        if (seen != data && !excused_pa.exists(pa))
          tb_error($sformatf("store to pa %h (va %h): %h, model %h", pa, va, seen, data));
      end else begin
        store_expect[pa].push_back(data);
      end
    end
  endfunction

  // Every byte the memory model takes from a write beat
  function automatic void observe_store_byte(longint unsigned pa, logic [7:0] data);
    bit expected = store_expect.exists(pa) && store_expect[pa].size() != 0;
    if (!(expected && store_expect[pa][0] == data) && choice_takes(pa, data)) return;
    if (expected) begin
      logic [7:0] wanted = store_expect[pa].pop_front();
      if (data != wanted && !excused_pa.exists(pa))
        tb_error($sformatf("store to pa %h: %h, model %h", pa, data, wanted));
    end else begin
      store_early[pa].push_back(data);
    end
  endfunction

  // After a unit reset, writes of abandoned stores drain without a check
  bit ignore_writes;

  always @(posedge clk) begin
    while (observed_writes.size() != 0) begin
      automatic byte_write_t write = observed_writes.pop_front();
      if (!ignore_writes && !write.old) observe_store_byte(write.pa, write.data);
    end
  end

  // Bytes left undefined by abandoned stores take the unit's value in the model
  function automatic void adopt_memory(longint unsigned va, longint unsigned bytes);
    for (longint unsigned b = 0; b < bytes; b++) model.write_byte(va + b, vmem_read(va + b));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Register-file write monitor

  // Micro-ops take the tags in program order and complete in program order, and a tag is
  // reused only after its owner completed. So the owner of a write with tag t is the
  // micro-op n with n mod BV_NUM_TAGS = t among the BV_NUM_TAGS from cmpl_count on. A write of an
  // owner that has already written all its bytes still belongs to it (a mask destination
  // is written as a whole slice with the old bits merged), never to the next user of the
  // tag.
  function automatic int unsigned write_owner(int unsigned tag);
    return cmpl_count + ((tag - cmpl_count) % BV_NUM_TAGS);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < TB_WR_PORTS; p++) begin
        if (vrf_wr_valid[p] && vrf_wr_grant[p] && vrf_wr_be[32*p+:32] != 0) begin
          vrf_write_t write;
          write.tag = vrf_wr_tag[BV_TAG_W*p+:BV_TAG_W];
          write.uop = write_owner(write.tag);
          write.slice = vrf_wr_slice[6*p+:6];
          write.be = vrf_wr_be[32*p+:32];
          write.data = vrf_wr_data[256*p+:256];
          write.at_cycle = cycle;
          if (trace)
            tb_note(
                $sformatf(
                "vrf write port %0d tag %0d slice %0d be %h", p, write.tag, write.slice, write.be));
          if (write.uop < issue_count) check_vrf_write(write);
          else early_writes.push_back(write);
        end
      end
    end
  end

  function automatic void take_uop_flags(int unsigned uop, int unsigned index,
                                         logic [5:0] wanted, logic [5:0] seen);
    if (seen != wanted)
      tb_error($sformatf(
               "completion of micro-op %0d (#%0d): fflags %b vxsat %0d, model %b %0d",
               uop,
               index,
               seen[4:0],
               seen[5],
               wanted[4:0],
               wanted[5]
               ));
    model_fflags |= wanted[4:0];
    model_vxsat  |= wanted[5];
  endfunction

  function automatic void answer_uop_flags(int unsigned uop, int unsigned index,
                                           logic [5:0] wanted);
    if (completed_flags.exists(uop)) begin
      take_uop_flags(uop, index, wanted, completed_flags[uop]);
      completed_flags.delete(uop);
    end else begin
      answered_flags[uop] = '{wanted, index};
    end
  endfunction

  // Flags reported up to a unit reset come from the micro-ops that completed before it
  function automatic void check_flags_at_reset();
    if (dut_fflags != model_fflags || dut_vxsat != model_vxsat)
      tb_error($sformatf(
               "unit reset: fflags %b vxsat %0d reported, completed micro-ops raised %b %0d",
               dut_fflags,
               dut_vxsat,
               model_fflags,
               model_vxsat
               ));
  endfunction

  // Completion channel
  always @(posedge clk) begin
    if (rst_n && cmpl_valid && trace) tb_note($sformatf("cmpl fflags %b", cmpl_fflags));
    if (rst_n && cmpl_valid) begin
      if (answered_flags.exists(cmpl_count)) begin
        take_uop_flags(cmpl_count, answered_flags[cmpl_count].index,
                       answered_flags[cmpl_count].flags, {cmpl_vxsat, cmpl_fflags});
        answered_flags.delete(cmpl_count);
      end else begin
        completed_flags[cmpl_count] = {cmpl_vxsat, cmpl_fflags};
      end
      cmpl_count++;
      dut_fflags |= cmpl_fflags;
      dut_vxsat |= cmpl_vxsat;
      last_cmpl_cycle = cycle;
    end
  end

  // Bus errors are taken after a random delay
  always @(posedge clk) begin
    if (buserr_valid && buserr_ready) begin
      buserr_t error;
      error.write = buserr_write;
      error.resp = buserr_resp;
      error.addr = buserr_addr;
      error.overflow = buserr_overflow;
      bus_errors.push_back(error);
    end
    buserr_ready <= rst_n && !buserr_hold && chance(50);
  end

  // Quiet ports while the unit is in reset. The first edge of the simulation is skipped,
  // because a synchronizer that starts low gives the power-on reset no falling edge and the
  // flops only take it at that edge.
  bit power_on_edge = 1;
  always @(posedge clk) begin
    if (!rst_n && !power_on_edge &&
        (disp_req_ready || disp_rsp_valid || cmpl_valid || fence_ready || buserr_valid))
      tb_error("a dispatch, completion, fence or bus-error output is high in reset");
    power_on_edge = 0;
  end

  // ---------------------------------------------------------------------------------------
  // Dispatch loop

  typedef enum {
    RUN,
    TRAP_WAIT,
    TRAP_ACK,
    FENCE,
    FENCE_DONE,
    TRAP_FENCE
  } state_e;

  task automatic run_program(input longint unsigned max_cycles = 2000000);
    state_e state = RUN;
    int unsigned ptr = 0;
    bit presenting = 0;
    item_t current;
    int unsigned current_index;
    int unsigned restart_index;
    logic [8:0] restart_vstart;
    bit restart_has_vstart = 0;
    bit restart_pending = 0;
    int unsigned trap_delay;
    bit trap_flush;
    bit trap_fenced;
    bit fence_after_trap;
    bit fence_is_end;
    bit window_open = 0;
    bit reset_seen_high;
    longint unsigned start_cycle = cycle;
    int unsigned same_restart = 0;
    int unsigned last_restart_index = '1;
    logic [8:0] last_restart_vstart;

    running = 1;
    abort_run = 0;
    first_req_cycle = 0;
    reset_seen_high = rst_n;
    while (!abort_run) begin
      bit req_fire;
      bit rsp_fire;
      @(posedge clk);
      if (abort_run || (!rst_n && reset_seen_high)) break;
      reset_seen_high |= rst_n;
      if (cycle - start_cycle > max_cycles) begin
        tb_error($sformatf("program not finished after %0d cycles", max_cycles));
        break;
      end
      req_fire = disp_req_valid && disp_req_ready;
      rsp_fire = disp_rsp_valid && disp_rsp_ready;
      disp_trap_ack <= 1'b0;

      // Request taken
      if (req_fire) begin
        sent_t sent;
        if (window_open)
          tb_error($sformatf(
                   "%s taken between a trap and its acknowledge", item_text(current_index, current)
                   ));
        sent.index = current_index;
        sent.item  = current;
        if (trace)
          tb_note($sformatf("req %s op2 %h frm %0d vxrm %0d", item_text(current_index, current),
                            current.op2, current.frm, current.vxrm));
        outstanding.push_back(sent);
        presenting = 0;
        if (first_req_cycle == 0) first_req_cycle = cycle;
      end

      // Response
      if (rsp_fire) begin
        if (outstanding.size() == 0) begin
          tb_error("response without an outstanding request");
        end else begin
          sent_t sent = outstanding.pop_front();
          bv_ref_rsp wanted;
          int unsigned vl_before = model.get_vl();
          if (trace)
            tb_note($sformatf(
                    "rsp #%0d status %0d cause %0d tval %h vstart %0d result %h vl %0d/%0d vtype %h",
                    sent.index,
                    disp_rsp_status,
                    disp_rsp_cause,
                    disp_rsp_tval,
                    disp_rsp_vstart,
                    disp_rsp_result,
                    disp_rsp_vl_valid,
                    disp_rsp_vl,
                    disp_rsp_vtype
                    ));
          responses++;
          if (rsp_log_on)
            rsp_log.push_back('{sent.index, disp_rsp_status, disp_rsp_cause, disp_rsp_tval,
                                disp_rsp_vstart, disp_rsp_result, disp_rsp_vl_valid, disp_rsp_vl,
                                disp_rsp_vtype});
          last_rsp_cycle = cycle;
          model.execute(sent.item.insn, sent.item.op1, sent.item.op2, sent.item.frm, sent.item.vxrm,
                        sent.item.vstart, wanted);
          if (sent.item.insn[6:0] == OPC_CUSTOM2 && disp_rsp_status == BV_RSP_ACCEPT)
            custom_accepts++;
          check_response(sent.index, sent.item, wanted, disp_rsp_status, disp_rsp_cause,
                         disp_rsp_tval, disp_rsp_vstart, disp_rsp_result, disp_rsp_vl_valid,
                         disp_rsp_vl, disp_rsp_vtype);
          if (wanted.vl_valid && is_mem(sent.item.insn) && follow_iss &&
              sent.item.expect_kind != EXPECT_MODEL_ONLY) begin
            follow_iss = 0;
            tb_note($sformatf("%s trimmed to vl %0d, the ISS run no longer applies",
                              item_text(sent.index, sent.item), wanted.vl));
          end
          if (disp_rsp_vl_valid) begin
            dut_vl = disp_rsp_vl;
            dut_vtype = disp_rsp_vtype;
            if (is_mem(sent.item.insn)) begin
              trims++;
              last_trim_vl = disp_rsp_vl;
            end
          end
          if (disp_rsp_status == BV_RSP_FAULT) begin
            last_fault_tval = disp_rsp_tval;
            last_fault_vstart = disp_rsp_vstart;
            last_fault_cause = disp_rsp_cause;
          end
          // The unit's own answer says whether it took a tag, so a wrong answer does not
          // shift the tags of every later instruction
          if (disp_rsp_status == BV_RSP_FAULT || (disp_rsp_status == BV_RSP_ACCEPT && !is_vset(
                  sent.item.insn
              ) && effective_vl(
                  sent.item.insn, vl_before
              ) > sent.item.vstart)) begin
            open_record(sent.index);
            answer_uop_flags(issue_count - 1, sent.index, {wanted.vxsat, wanted.fflags});
          end else begin
            model_fflags |= wanted.fflags;
            model_vxsat  |= wanted.vxsat;
          end
          expect_stores();

          // Trap: younger requests are gone, the handler restarts or skips
          if (disp_rsp_status != BV_RSP_ACCEPT) begin
            outstanding.delete();
            window_open = 1;
            state = TRAP_WAIT;
            trap_delay = $urandom_range(trap_ack_min, trap_ack_max);
            trap_fenced = 0;
            restart_pending = 1;
            if (disp_rsp_status == BV_RSP_FAULT) begin
              traps_fault++;
              restart_index = sent.index;
              restart_vstart = disp_rsp_vstart;
              restart_has_vstart = 1;
              // A misaligned element cannot be repaired, so the handler skips it
              if (disp_rsp_cause == BV_CAUSE_LOAD_MISALIGNED ||
                  disp_rsp_cause == BV_CAUSE_STORE_MISALIGNED) begin
                restart_index = sent.index + 1;
                restart_has_vstart = 0;
              end
              repair_page(disp_rsp_tval >> 12);
              trap_flush = chance(flush_after_fault_pct);
              if (restart_index == last_restart_index && restart_vstart == last_restart_vstart) begin
                same_restart++;
                if (same_restart > 2) begin
                  tb_error($sformatf(
                           "%s faults again at element %0d after the repair",
                           item_text(
                               sent.index, sent.item
                           ),
                           restart_vstart
                           ));
                  break;
                end
              end else begin
                same_restart = 0;
              end
              last_restart_index  = restart_index;
              last_restart_vstart = restart_vstart;
            end else begin
              traps_illegal++;
              restart_index = sent.index + 1;
              restart_has_vstart = 0;
              trap_flush = 0;
            end
          end
        end
      end

      if (stray_ack && state == RUN && rst_n && disp_req_ready) begin
        disp_trap_ack <= 1'b1;
        stray_ack = 0;
        stray_acks++;
      end

      // Next drive
      case (state)
        TRAP_WAIT: begin
          if (trap_delay != 0) begin
            trap_delay--;
          end else if (!trap_ack_hold) begin
            if (fence_before_ack && !trap_fenced) begin
              fence_valid <= 1'b1;
              fence_flush_tlb <= 1'b1;
              state = TRAP_FENCE;
            end else begin
              disp_trap_ack <= 1'b1;
              window_open = 0;
              state = TRAP_ACK;
            end
          end
        end
        TRAP_ACK: begin
          restarts++;
          ptr = restart_index;
          presenting = 0;
          state = trap_flush ? FENCE : RUN;
          fence_after_trap = trap_flush;
          fence_is_end = 0;
        end
        FENCE: begin
          if (fence_valid && fence_ready) begin
            fence_valid <= 1'b0;
            fence_flush_tlb <= 1'b0;
            state = FENCE_DONE;
          end else if (!fence_valid && outstanding.size() == 0) begin
            fence_valid <= 1'b1;
            fence_flush_tlb <= fence_after_trap || program_items[ptr].data == 4 ? 1'b1 : chance(20);
          end
        end
        TRAP_FENCE: begin
          if (fence_valid && fence_ready) begin
            fence_valid <= 1'b0;
            fence_flush_tlb <= 1'b0;
            trap_fenced = 1;
            fences_in_window++;
            state = TRAP_WAIT;
          end
        end
        // One cycle later, so that a completion in the answer cycle is counted
        FENCE_DONE: begin
          if (!fence_after_trap) begin
            after_fence(program_items[ptr]);
            ptr++;
          end
          state = RUN;
        end
        default: ;
      endcase

      if (state == RUN && !presenting) begin
        // Scalar records run once every older vector instruction is answered
        while (ptr < program_items.size() && program_items[ptr].kind != ITEM_V &&
               outstanding.size() == 0 && state == RUN) begin
          item_t item = program_items[ptr];
          case (item.kind)
            ITEM_S: begin
              for (int b = 0; b < item.size; b++) begin
                vmem_write(item.addr + b, item.data[8*b+:8]);
                model.write_byte(item.addr + b, item.data[8*b+:8]);
                touched_va[item.addr+b] = 1;
              end
              ptr++;
            end
            ITEM_C: begin
              check_csr(item);
              ptr++;
            end
            default: begin
              state = FENCE;
              fence_after_trap = 0;
            end
          endcase
        end
        if (state == RUN && ptr < program_items.size() && program_items[ptr].kind == ITEM_V &&
            !chance(
                req_gap_pct
            )) begin
          current = program_items[ptr];
          current_index = ptr;
          if (trim_candidate.exists(ptr) && !trim_injected && !model.get_vreg(0)[0]) begin
            fault_load[current.op1>>12] = 1;
            trim_injected = 1;
            tb_note($sformatf("%s: load fault injected on its page", item_text(ptr, current)));
          end
          if (restart_pending && ptr == restart_index && restart_has_vstart)
            current.vstart = restart_vstart;
          restart_pending = 0;
          presenting = 1;
          ptr++;
        end
        if (state == RUN && ptr >= program_items.size() && !presenting && outstanding.size() == 0)
          break;
      end

      // A request held across the trap window stays up unless the handler moves on
      if (state == TRAP_ACK || (state != RUN && !hold_across_trap)) presenting = 0;
      disp_req_valid <= presenting && (state == RUN || state == TRAP_WAIT);
      disp_req_insn <= current.insn;
      disp_req_rs1 <= current.op1;
      disp_req_rs2 <= current.op2;
      disp_req_frm <= current.frm;
      disp_req_vxrm <= current.vxrm;
      disp_req_vstart <= current.vstart;
      disp_rsp_ready <= chance(rsp_ready_pct);
    end
    disp_req_valid <= 1'b0;
    disp_rsp_ready <= 1'b0;
    fence_valid <= 1'b0;
    disp_trap_ack <= 1'b0;
    running = 0;
  endtask

  // Memory holds the final bytes of multiply written addresses once every write is answered
  function automatic void settle_store_choices();
    foreach (store_choice[pa]) begin
      logic [7:0] seen = mem_read(pa);
      bit allowed = 0;
      if (store_choice[pa].overwritten) continue;
      foreach (store_choice[pa].values[i]) allowed |= store_choice[pa].values[i] == seen;
      if (!allowed && !excused_pa.exists(pa))
        tb_error($sformatf(
                 "va %h written more than once by one vsuxei ends as %h, which no element stored",
                 store_choice[pa].va,
                 seen
                 ));
      model.write_byte(store_choice[pa].va, seen);
    end
    store_choice.delete();
  endfunction

  // Fence done: flags and completions of everything older are in
  function automatic void after_fence(item_t item);
    settle_store_choices();
    if (cmpl_count != issue_count)
      tb_error($sformatf("fence: %0d completions for %0d issued micro-ops", cmpl_count, issue_count
               ));
    if (dut_fflags != model_fflags || dut_vxsat != model_vxsat)
      tb_error($sformatf(
               "fence: fflags %b vxsat %0d, model fflags %b vxsat %0d",
               dut_fflags,
               dut_vxsat,
               model_fflags,
               model_vxsat
               ));
  endfunction

  function automatic void check_csr(item_t item);
    logic [63:0] value;
    bit known = 1;
    case (item.csr)
      12'h001: value = 64'(dut_fflags);
      12'h009: value = 64'(dut_vxsat);
      12'hc20: value = 64'(dut_vl);
      12'hc21: value = dut_vtype;
      12'h003: value = {56'd0, item.csr_old[7:5], dut_fflags};
      12'h00f: value = {61'd0, item.csr_old[2:1], dut_vxsat};
      default: known = 0;
    endcase
    if (known && !follow_iss) begin
      logic [63:0] modeled;
      case (item.csr)
        12'h001: modeled = 64'(model_fflags);
        12'h009: modeled = 64'(model_vxsat);
        12'hc20: modeled = 64'(model.get_vl());
        12'hc21: modeled = model.get_vtype();
        12'h003: modeled = {56'd0, item.csr_old[7:5], model_fflags};
        default: modeled = {61'd0, item.csr_old[2:1], model_vxsat};
      endcase
      if (value != modeled)
        tb_error($sformatf(
                 "csr %h read at seq %0h: %h, model %h", item.csr, item.seq, value, modeled));
      // A read leaves the flags alone; the ISS's value would be that of its own run
      if (item.csr_new == item.csr_old) return;
    end else if (known && value != item.csr_old) begin
      tb_error($sformatf(
               "csr %h read at seq %0h: %h, ISS %h", item.csr, item.seq, value, item.csr_old));
    end
    case (item.csr)
      12'h001, 12'h003: begin
        dut_fflags   = item.csr_new[4:0];
        model_fflags = item.csr_new[4:0];
      end
      12'h009, 12'h00f: begin
        dut_vxsat   = (item.csr == 12'h009) ? item.csr_new[0] : item.csr_new[0];
        model_vxsat = dut_vxsat;
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // Final state

  // Register bytes whose value is free; their dumped copies are free too
  function automatic void excuse_vreg(int r, logic [63:0] bytes);
    excused_vreg[r] |= bytes;
    for (int b = 0; b < 64; b++) if (bytes[b]) excused_pa[va_to_pa(DUMP_BASE+64*r+b)] = 1;
  endfunction

  // Every register byte is checked again from here on
  function automatic void clear_vreg_excuses();
    for (int r = 0; r < 32; r++) begin
      for (int b = 0; b < 64; b++)
      if (excused_vreg[r][b]) excused_pa.delete(va_to_pa(DUMP_BASE + 64 * r + b));
      excused_vreg[r] = '0;
    end
  endfunction

  function automatic logic [511:0] dumped_vreg(int r);
    logic [511:0] value;
    for (int b = 0; b < 64; b++) value[8*b+:8] = vmem_read(DUMP_BASE + 64 * r + b);
    return value;
  endfunction

  function automatic void final_check(bit use_iss);
    final_mismatches = 0;

    // Nothing left over
    foreach (tag_record[t]) if (tag_record[t].valid) close_record(t);
    foreach (early_writes[i])
    tb_error($sformatf(
             "vrf write cycle %0d tag %0d slice %0d of micro-op %0d matches no instruction",
             early_writes[i].at_cycle,
             early_writes[i].tag,
             early_writes[i].slice,
             early_writes[i].uop
             ));
    foreach (store_expect[pa])
    if (store_expect[pa].size() != 0 && !store_may_skip.exists(pa))
      tb_error($sformatf("store to pa %h never written (%0d bytes)", pa, store_expect[pa].size()));
    foreach (store_early[pa])
    if (store_early[pa].size() != 0) tb_error($sformatf("write to pa %h that no store makes", pa));
    settle_store_choices();

    // Registers through the dump area
    for (int r = 0; r < 32; r++) begin
      logic [511:0] seen = dumped_vreg(r);
      logic [511:0] wanted = model.get_vreg(r);
      for (int b = 0; b < 64; b++) begin
        if (excused_vreg[r][b]) begin
          seen[8*b+:8] = wanted[8*b+:8];
        end
      end
      if (seen != wanted) begin
        final_mismatches++;
        tb_error($sformatf("v%0d: %h\n  model %h", r, seen, wanted));
      end
      if (use_iss && wanted != iss_vreg[r] && excused_vreg[r] == 0)
        tb_error($sformatf("v%0d: model %h\n  ISS %h", r, wanted, iss_vreg[r]));
    end

    // CSRs
    if (dut_vl != model.get_vl() || dut_vtype != model.get_vtype())
      tb_error($sformatf(
               "vl %0d vtype %h, model vl %0d vtype %h",
               dut_vl,
               dut_vtype,
               model.get_vl(),
               model.get_vtype()
               ));
    if (dut_fflags != model_fflags || dut_vxsat != model_vxsat)
      tb_error($sformatf(
               "fflags %b vxsat %0d, model %b %0d", dut_fflags, dut_vxsat, model_fflags, model_vxsat
               ));
    if (use_iss) begin
      if (dut_vl != iss_vl[9:0] || dut_vtype != iss_vtype)
        tb_error($sformatf(
                 "vl %0d vtype %h, ISS vl %0d vtype %h", dut_vl, dut_vtype, iss_vl, iss_vtype));
      if (dut_fflags != iss_fflags || dut_vxsat != iss_vxsat)
        tb_error($sformatf(
                 "fflags %b vxsat %0d, ISS %b %0d", dut_fflags, dut_vxsat, iss_fflags, iss_vxsat));
    end

    // Memory
    foreach (touched_va[va]) begin
      longint unsigned pa = va_to_pa(va);
      if (!excused_pa.exists(pa) && mem_read(pa) != model.read_byte(va)) begin
        final_mismatches++;
        tb_error($sformatf("memory va %h: %h, model %h", va, mem_read(pa), model.read_byte(va)));
      end
    end
    if (use_iss) begin
      foreach (iss_mem[va]) begin
        logic [63:0] seen;
        logic [63:0] modeled;
        bit excused = 0;
        for (int b = 0; b < 8; b++) begin
          seen[8*b+:8] = vmem_read(va + b);
          excused |= excused_pa.exists(va_to_pa(va + b)) || free_va.exists(va + b);
        end
        modeled = model.read_dword(va);
        if (!excused && seen != iss_mem[va])
          tb_error($sformatf("memory va %h: %h, ISS %h", va, seen, iss_mem[va]));
        if (!excused && modeled != iss_mem[va])
          tb_error($sformatf("memory va %h: model %h, ISS %h", va, modeled, iss_mem[va]));
      end
    end
  endfunction

endmodule
