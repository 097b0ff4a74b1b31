// Element reads that take reorder buffer entry 0 share ARID 0 with the block reads

// Reads outstanding on ARID 0, and how many element reads (inside the strided buffer) and
// block reads issued behind an element read went out there
typedef struct {
  longint unsigned addr;
  bit element;
} arid0_read_t;

arid0_read_t arid0_open[$];
longint unsigned arid0_element_first;
longint unsigned arid0_element_end;
int unsigned arid0_element_reads;
int unsigned arid0_blocks_behind;

initial begin
  arid0_element_first = 0;
  arid0_element_end   = 0;
  arid0_element_reads = 0;
  arid0_blocks_behind = 0;
end

always @(posedge clk) begin
  if (!axi_rst_n) begin
    arid0_open.delete();
  end else begin
    if (axi_arvalid && axi_arready && axi_arid == 0) begin
      automatic bit element = axi_araddr >= arid0_element_first && axi_araddr < arid0_element_end;
      automatic bit behind = 0;
      foreach (arid0_open[k]) behind |= arid0_open[k].element;
      if (element) arid0_element_reads++;
      else if (behind) arid0_blocks_behind++;
      arid0_open.push_back('{axi_araddr, element});
    end
    if (axi_rvalid && axi_rready && axi_rid == 0 && axi_rlast && arid0_open.size() != 0)
      void'(arid0_open.pop_front());
  end
end

// Strided loads of 33 to 128 elements (vlse32 at e32 LMUL 8, one beat per element, positive
// and negative strides) with every ARID 0 read answered 100 to 300 cycles late. More than
// 32 elements reuse entry 0, so element reads go out on ARID 0 and each must get its own
// data. Every register write and the final registers are checked against the model.
task automatic test_arid0_strided(int unsigned rounds);
  u_core.add_zero_prologue();
  fill_random(BUF_B, 16384);
  arid0_element_first = va_to_pa(BUF_B);
  arid0_element_end   = va_to_pa(BUF_B) + 16384;
  arid0_element_reads = 0;
  u_mem.id0_delay_min = 100;
  u_mem.id0_delay_max = 300;
  for (int round = 0; round < rounds; round++) begin
    int unsigned vl = round == 0 ? 128 : $urandom_range(33, 128);
    longint stride = 32 * $urandom_range(1, 2);
    longint unsigned base = BUF_B + 4 * $urandom_range(0, 7);
    if ($urandom_range(0, 1) == 1) begin
      base   = base + 16384 - 32;
      stride = -stride;
    end
    add_vsetvli(32, 8, vl, 0, 0);
    u_core.add(item_vec(enc_vlse(32, 8 * $urandom_range(1, 3), XA, XB), base, stride));
    if (round % 2 == 1) add_fence();
  end
  add_fence();
  run_part();
  u_mem.id0_delay_min = 0;
  u_mem.id0_delay_max = 0;
  tb_note($sformatf("%0d element reads on ARID 0", arid0_element_reads));
  if (arid0_element_reads < rounds)
    tb_error($sformatf(
             "only %0d element reads on ARID 0 in %0d loads of more than 32 elements",
             arid0_element_reads,
             rounds
             ));
  finish_with_dump();
endtask

// A short vlse32 (1 to 8 elements) followed at once by a vle32, with every ARID 0 read
// answered 100 to 300 cycles late. When an element read of the strided load takes entry 0
// it goes out on ARID 0 ahead of the block reads, and the beats that come back on RID 0
// must go to the element first and to the blocks after it. Some rounds put a vsetvli
// between the two loads, and a fence follows every fourth round.
task automatic test_arid0_pair(int unsigned rounds);
  u_core.add_zero_prologue();
  fill_random(BUF_B, 8192);
  fill_random(BUF_C, 8192);
  arid0_element_first = va_to_pa(BUF_B);
  arid0_element_end   = va_to_pa(BUF_B) + 8192;
  arid0_element_reads = 0;
  arid0_blocks_behind = 0;
  u_mem.id0_delay_min = 100;
  u_mem.id0_delay_max = 300;
  for (int round = 0; round < rounds; round++) begin
    int unsigned elements = $urandom_range(1, 8);
    longint unsigned source = BUF_C + 4 * $urandom_range(0, 1900);
    add_vsetvli(32, 4, elements, 0, 0);
    u_core.add(item_vec(
               enc_vlse(32, 4, XA, XB), BUF_B + 4 * $urandom_range(0, 7), 64 * $urandom_range(1, 4)
               ));
    if ($urandom_range(0, 1) == 1) add_vsetvli(32, 4, $urandom_range(1, 64), 0, 0);
    u_core.add(item_vec(enc_vle(32, 8 + 4 * (round % 4), XA), source));
    if (round % 4 == 3) add_fence();
  end
  add_fence();
  run_part();
  u_mem.id0_delay_min = 0;
  u_mem.id0_delay_max = 0;
  tb_note($sformatf(
          "%0d element reads on ARID 0, %0d block reads issued behind one",
          arid0_element_reads,
          arid0_blocks_behind
          ));
  if (arid0_blocks_behind == 0) tb_error("no block read went out on ARID 0 behind an element read");
  finish_with_dump();
endtask
