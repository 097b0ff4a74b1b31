// Top-level tests of the bus-error report and the bus-side reset under traffic

// AXI transactions as seen at the ports
typedef struct {
  longint unsigned addr;
  int unsigned beats;
  longint unsigned valid_cycle;
  longint unsigned done_cycle;
  logic [1:0] resp;
} port_txn_t;

typedef struct {
  bit write;
  logic [1:0] resp;
  longint unsigned addr;
  longint unsigned at_cycle;
} port_error_t;

port_txn_t port_reads[$];
port_txn_t port_writes[$];
port_error_t port_errors[$];
int unsigned port_reads_by_id[32][$];
int unsigned port_write_next;
longint unsigned port_ar_since;
longint unsigned port_aw_since;
bit port_ar_waiting;
bit port_aw_waiting;

initial begin
  port_write_next = 0;
  port_ar_waiting = 0;
  port_aw_waiting = 0;
end

// Each read is logged with the cycle its valid rose and the cycle of its last beat, each
// write with the cycle of its response. An error counts once per transaction.
always @(posedge clk) begin
  if (!axi_rst_n) begin
    foreach (port_reads_by_id[id]) port_reads_by_id[id].delete();
    port_write_next = port_writes.size();
    port_ar_waiting = 0;
    port_aw_waiting = 0;
  end else begin
    if (axi_arvalid && !port_ar_waiting) begin
      port_ar_waiting = 1;
      port_ar_since   = cycle;
    end
    if (axi_arvalid && axi_arready) begin
      port_ar_waiting = 0;
      port_reads_by_id[axi_arid].push_back(port_reads.size());
      port_reads.push_back('{axi_araddr, axi_arlen + 1, port_ar_since, 0, 2'd0});
    end
    if (axi_rvalid && axi_rready && port_reads_by_id[axi_rid].size() != 0) begin
      automatic int unsigned n = port_reads_by_id[axi_rid][0];
      if (axi_rresp != 2'd0 && port_reads[n].resp == 2'd0) begin
        port_reads[n].resp = axi_rresp;
        port_errors.push_back('{1'b0, axi_rresp, port_reads[n].addr, cycle});
      end
      if (axi_rlast) begin
        port_reads[n].done_cycle = cycle;
        void'(port_reads_by_id[axi_rid].pop_front());
      end
    end

    if (axi_awvalid && !port_aw_waiting) begin
      port_aw_waiting = 1;
      port_aw_since   = cycle;
    end
    if (axi_awvalid && axi_awready) begin
      port_aw_waiting = 0;
      port_writes.push_back('{axi_awaddr, axi_awlen + 1, port_aw_since, 0, 2'd0});
    end
    if (axi_bvalid && axi_bready && port_write_next < port_writes.size()) begin
      port_writes[port_write_next].done_cycle = cycle;
      port_writes[port_write_next].resp = axi_bresp;
      if (axi_bresp != 2'd0)
        port_errors.push_back('{1'b1, axi_bresp, port_writes[port_write_next].addr, cycle});
      port_write_next++;
    end
  end
end

function automatic bit port_txn_covers(port_txn_t txn, longint unsigned pa);
  longint unsigned first = txn.addr & ~64'h1f;
  return pa >= first && pa < first + 32 * txn.beats;
endfunction

// The bus-error report stays as it was raised until it is taken; only the overflow flag
// may rise meanwhile
logic buserr_held_q;
logic buserr_write_q;
logic [1:0] buserr_resp_q;
logic [55:0] buserr_addr_q;
logic buserr_overflow_q;

always @(posedge clk) begin
  if (rst_n && buserr_held_q) begin
    if (!buserr_valid) tb_error("buserr_valid fell before the report was taken");
    else if (buserr_write != buserr_write_q || buserr_resp != buserr_resp_q ||
             buserr_addr != buserr_addr_q)
      tb_error($sformatf(
               "bus-error report changed before it was taken: write %0d resp %0d addr %h, was %0d %0d %h",
               buserr_write,
               buserr_resp,
               buserr_addr,
               buserr_write_q,
               buserr_resp_q,
               buserr_addr_q
               ));
    else if (buserr_overflow_q && !buserr_overflow)
      tb_error("buserr_overflow fell before the report was taken");
  end
  buserr_held_q <= rst_n && buserr_valid && !buserr_ready;
  buserr_write_q <= buserr_write;
  buserr_resp_q <= buserr_resp;
  buserr_addr_q <= buserr_addr;
  buserr_overflow_q <= buserr_overflow;
end

// Bytes of a failing read keep their old value: register, bytes and value before the load
typedef struct {
  int reg_index;
  logic [63:0] bytes;
  logic [511:0] old;
} kept_reg_t;

kept_reg_t kept_regs[$];

function automatic void expect_kept(int reg_index, logic [63:0] bytes);
  kept_regs.push_back('{reg_index, bytes, u_core.model.get_vreg(reg_index)});
  u_core.excuse_vreg(reg_index, bytes);
endfunction

function automatic void check_kept_regs();
  foreach (kept_regs[i]) begin
    logic [511:0] seen = u_core.dumped_vreg(kept_regs[i].reg_index);
    for (int b = 0; b < 64; b++) begin
      if (kept_regs[i].bytes[b] && seen[8*b+:8] != kept_regs[i].old[8*b+:8]) begin
        tb_error($sformatf(
                 "v%0d byte %0d: %h after a failing read, old value %h",
                 kept_regs[i].reg_index,
                 b,
                 seen[8*b+:8],
                 kept_regs[i].old[8*b+:8]
                 ));
        break;
      end
    end
  end
endfunction

// The report held since error FIRST of port_errors, with the overflow flag set when more
// errors came after it; it is taken once, and nothing follows it
task automatic take_bus_error(string round, int unsigned first);
  int unsigned taken = u_core.bus_errors.size();
  int unsigned count = 0;
  bit overflow = port_errors.size() > first + 1;
  port_error_t wanted;
  if (port_errors.size() <= first) begin
    tb_error($sformatf("%s: no error response at the AXI ports", round));
    return;
  end
  wanted = port_errors[first];
  wait_cycles(20);
  if (!buserr_valid) begin
    tb_error($sformatf("%s: no bus-error report while the core does not take it", round));
  end else if (buserr_write != wanted.write || buserr_resp != wanted.resp ||
               buserr_addr != 56'(wanted.addr) || buserr_overflow != overflow) begin
    tb_error($sformatf(
             "%s: report write %0d resp %0d addr %h overflow %0d, expected %0d %0d %h %0d",
             round,
             buserr_write,
             buserr_resp,
             buserr_addr,
             buserr_overflow,
             wanted.write,
             wanted.resp,
             wanted.addr,
             overflow
             ));
  end
  u_core.buserr_hold = 0;
  while (u_core.bus_errors.size() == taken && count < 200) begin
    @(posedge clk);
    count++;
  end
  u_core.buserr_hold = 1;
  if (u_core.bus_errors.size() == taken) begin
    tb_error($sformatf("%s: the report was not taken within 200 cycles", round));
    return;
  end
  tb_note($sformatf(
          "%s: %0d errors at the ports, reported write %0d resp %0d addr %h overflow %0d",
          round,
          port_errors.size() - first,
          u_core.bus_errors[taken].write,
          u_core.bus_errors[taken].resp,
          u_core.bus_errors[taken].addr,
          u_core.bus_errors[taken].overflow
          ));
  if (u_core.bus_errors[taken].write != wanted.write ||
      u_core.bus_errors[taken].resp != wanted.resp ||
      u_core.bus_errors[taken].addr != wanted.addr ||
      u_core.bus_errors[taken].overflow != overflow)
    tb_error($sformatf("%s: the report taken is not the first error", round));
  wait_cycles(50);
  if (u_core.bus_errors.size() != taken + 1 || buserr_valid)
    tb_error($sformatf(
             "%s: %0d more reports after the first was taken",
             round,
             u_core.bus_errors.size() - taken - 1 + int'(buserr_valid)
             ));
endtask

// Errors on reads and writes while the core leaves the report untaken. Every failing read
// covers whole registers, which keep their old bytes.
task automatic test_bus_error_overflow();
  int unsigned first;
  u_core.add_zero_prologue();
  fill_random(BUF_A, 8192);
  fill_random(BUF_B, 4096);
  fill_random(BUF_C, 1024);
  u_core.add(item_vec(enc_vlre(8, 64, 8, XA), BUF_C));
  u_core.add(item_vec(enc_vlre(8, 64, 16, XA), BUF_C + 512));
  add_fence();
  run_part();
  wait_quiet();
  u_core.buserr_hold = 1;

  // Read, write, read: vle32 at m4 reads two 128-byte blocks and the second one fails
  first = port_errors.size();
  add_vsetvli(32, 4, 64, 0, 0);
  expect_kept(14, '1);
  expect_kept(15, '1);
  read_error_beat[va_to_pa(BUF_A+128+64)] = BV_AXI_RESP_SLVERR;
  u_core.add(item_vec(enc_vle(32, 12, XA), BUF_A));
  add_fence();
  run_part();
  write_error_beat[va_to_pa(BUF_B+1024+96)] = BV_AXI_RESP_SLVERR;
  u_core.add(item_vec(enc_vse(32, 8, XB), BUF_B + 1024));
  add_fence();
  run_part();
  add_vsetvli(32, 1, 16, 0, 0);
  expect_kept(9, '1);
  read_error_beat[va_to_pa(BUF_A+2048+32)] = BV_AXI_RESP_DECERR;
  u_core.add(item_vec(enc_vle(32, 9, XA), BUF_A + 2048));
  add_fence();
  run_part();
  if (port_errors.size() != first + 3)
    tb_error($sformatf(
             "read, write, read: %0d errors at the ports, 3 injected", port_errors.size() - first));
  take_bus_error("read, write, read", first);

  // Write, then read
  first = port_errors.size();
  add_vsetvli(32, 2, 32, 0, 0);
  write_error_beat[va_to_pa(BUF_B+2048+32)] = BV_AXI_RESP_SLVERR;
  u_core.add(item_vec(enc_vse(32, 16, XB), BUF_B + 2048));
  add_fence();
  run_part();
  expect_kept(18, '1);
  expect_kept(19, '1);
  read_error_beat[va_to_pa(BUF_A+4096+96)] = BV_AXI_RESP_SLVERR;
  u_core.add(item_vec(enc_vle(32, 18, XA), BUF_A + 4096));
  add_fence();
  run_part();
  if (port_errors.size() != first + 2)
    tb_error($sformatf(
             "write, read: %0d errors at the ports, 2 injected", port_errors.size() - first));
  take_bus_error("write, read", first);

  // One error alone, after which the overflow flag must be clear
  first = port_errors.size();
  add_vsetvli(32, 1, 16, 0, 0);
  expect_kept(20, '1);
  read_error_beat[va_to_pa(BUF_A+6144)] = BV_AXI_RESP_DECERR;
  u_core.add(item_vec(enc_vle(32, 20, XA), BUF_A + 6144));
  u_core.add(item_vec(enc_vle(32, 21, XA), BUF_A + 6144 + 256));
  add_fence();
  run_part();
  take_bus_error("single read", first);

  u_core.buserr_hold = 0;
  finish_with_dump();
  check_kept_regs();
  if (read_error_beat.size() != 0 || write_error_beat.size() != 0)
    tb_error("an injected bus error was never used");
endtask
