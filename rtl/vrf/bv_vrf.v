// Vector register file: 64 slices of 256 bits in eight banks, slice a in bank a mod 8
//
// Reads and writes are arbitrated per bank in the request cycle, oldest tag first, and
// the banks are accessed in the next cycle from registered request fields, so a grant
// drives nothing wide. A shadow copy of v0 supplies mask bits without using the bank
// ports of slices 0 and 1.

module bv_vrf #(
    parameter integer NRD = 6,
    parameter integer NWR = 2
) (
    clk,
    rst_n,
    unit_rd_valid,
    unit_rd_slice,
    unit_rd_tag,
    unit_rd_mask_en,
    unit_rd_mask_idx,
    vrf_rd_grant,
    vrf_rd_valid,
    vrf_rd_data,
    vrf_rd_mask,
    unit_wr_valid,
    unit_wr_slice,
    unit_wr_tag,
    unit_wr_data,
    unit_wr_be,
    vrf_wr_grant,
    seq_head_tag
);

  // Shared constants, most of which this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [NRD-1:0] unit_rd_valid;
  input wire [NRD*BV_SLICE_IDX_W-1:0] unit_rd_slice;
  input wire [NRD*BV_TAG_W-1:0] unit_rd_tag;
  input wire [NRD-1:0] unit_rd_mask_en;
  input wire [NRD*BV_ELEM_IDX_W-1:0] unit_rd_mask_idx;
  output reg [NRD-1:0] vrf_rd_grant;
  output reg [NRD-1:0] vrf_rd_valid;
  output reg [NRD*BV_SLICE_W-1:0] vrf_rd_data;
  output reg [NRD*BV_MASK_BITS_W-1:0] vrf_rd_mask;
  input wire [NWR-1:0] unit_wr_valid;
  input wire [NWR*BV_SLICE_IDX_W-1:0] unit_wr_slice;
  input wire [NWR*BV_TAG_W-1:0] unit_wr_tag;
  input wire [NWR*BV_SLICE_W-1:0] unit_wr_data;
  input wire [NWR*BV_SLICE_BYTES-1:0] unit_wr_be;
  output reg [NWR-1:0] vrf_wr_grant;
  input wire [BV_TAG_W-1:0] seq_head_tag;

  localparam integer BANKS = 8;
  localparam integer BANK_W = 3;
  localparam integer WORD_W = BV_SLICE_IDX_W - BANK_W;
  localparam integer WORDS = BV_NUM_SLICES / BANKS;
  localparam integer MASK_W = BV_MASK_BITS_W;
  localparam integer MASK_WORDS = BV_VLEN / MASK_W;
  localparam integer MASK_WORD_IDX_W = 4;
  localparam integer MASK_SHIFT_W = 5;
  localparam [MASK_WORD_IDX_W-1:0] LAST_MASK_WORD = MASK_WORDS[MASK_WORD_IDX_W-1:0] - 1'b1;

  // Requester ages
  reg [BV_TAG_W-1:0] rd_age [0:NRD-1];
  reg [BV_TAG_W-1:0] wr_age [0:NWR-1];
  reg [  BANK_W-1:0] rd_bank[0:NRD-1];
  reg [  BANK_W-1:0] wr_bank[0:NWR-1];

  always @* begin : p_age
    integer i;
    for (i = 0; i < NRD; i = i + 1) begin
      rd_age[i]  = unit_rd_tag[i*BV_TAG_W+:BV_TAG_W] - seq_head_tag;
      rd_bank[i] = unit_rd_slice[i*BV_SLICE_IDX_W+:BANK_W];
    end
    for (i = 0; i < NWR; i = i + 1) begin
      wr_age[i]  = unit_wr_tag[i*BV_TAG_W+:BV_TAG_W] - seq_head_tag;
      wr_bank[i] = unit_wr_slice[i*BV_SLICE_IDX_W+:BANK_W];
    end
  end

  // No grant in reset or in the first cycle after it, so nothing is accepted while the
  // requesters may still be in reset
  reg vrf_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vrf_run_q <= 1'b0;
    end else begin
      vrf_run_q <= 1'b1;
    end
  end

  // Pairwise order
  // rd_first[i][j] is set when requester j goes ahead of requester i on a shared bank.
  // It depends on the tags only, so it settles while the late request and slice inputs
  // are still on their way, and a grant is then one bank compare and one OR tree.
  reg [NRD-1:0] rd_first[0:NRD-1];
  reg [NWR-1:0] wr_first[0:NWR-1];

  always @* begin : p_order
    integer i;
    integer j;
    for (i = 0; i < NRD; i = i + 1) begin
      for (j = 0; j < NRD; j = j + 1) begin
        rd_first[i][j] = (j != i) && (j < i ? rd_age[j] <= rd_age[i] : rd_age[j] < rd_age[i]);
      end
    end
    for (i = 0; i < NWR; i = i + 1) begin
      for (j = 0; j < NWR; j = j + 1) begin
        wr_first[i][j] = (j != i) && (j < i ? wr_age[j] <= wr_age[i] : wr_age[j] < wr_age[i]);
      end
    end
  end

  // Read arbitration
  // A requester wins when no requester of its bank goes ahead of it.
  reg [NRD-1:0] rd_block[0:NRD-1];

  always @* begin : p_rd_arb
    integer i;
    integer j;
    for (i = 0; i < NRD; i = i + 1) begin
      for (j = 0; j < NRD; j = j + 1) begin
        rd_block[i][j] = unit_rd_valid[j] && rd_first[i][j] && rd_bank[j] == rd_bank[i];
      end
      vrf_rd_grant[i] = unit_rd_valid[i] && vrf_run_q && ~|rd_block[i];
    end
  end

  // Write arbitration
  reg [NWR-1:0] wr_block[0:NWR-1];

  always @* begin : p_wr_arb
    integer i;
    integer j;
    for (i = 0; i < NWR; i = i + 1) begin
      for (j = 0; j < NWR; j = j + 1) begin
        wr_block[i][j] = unit_wr_valid[j] && wr_first[i][j] && wr_bank[j] == wr_bank[i];
      end
      vrf_wr_grant[i] = unit_wr_valid[i] && vrf_run_q && ~|wr_block[i];
    end
  end

  // Request fields, registered every cycle
  // Only the grant bits are needed to tell a granted request, so the wide fields load
  // without an enable and the grants fan out to a few flops per requester.
  reg [               NRD-1:0] rd_pend_s1;
  reg [               NRD-1:0] rd_mask_en_s1;
  reg [NRD*BV_SLICE_IDX_W-1:0] rd_slice_s1;
  reg [ NRD*BV_ELEM_IDX_W-1:0] rd_mask_idx_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pend_s1    <= {NRD{1'b0}};
      rd_mask_en_s1 <= {NRD{1'b0}};
    end else begin
      rd_pend_s1    <= vrf_rd_grant;
      rd_mask_en_s1 <= vrf_rd_grant & unit_rd_mask_en;
    end
  end

  always @(posedge clk) begin
    rd_slice_s1    <= unit_rd_slice;
    rd_mask_idx_s1 <= unit_rd_mask_idx;
  end

  // Bank read addresses of the granted reads
  // Grants are exclusive per bank, so the address is an OR over the granted requesters.
  reg [       BANKS-1:0] bank_rd_hit      [         0:NRD-1];
  reg [         NRD-1:0] bank_rd_addr_bits[0:BANKS*WORD_W-1];
  reg [BANKS*WORD_W-1:0] bank_rd_addr_s1;

  always @* begin : p_bank_rd_sel
    integer i;
    integer b;
    integer k;
    for (i = 0; i < NRD; i = i + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        bank_rd_hit[i][b] = rd_pend_s1[i] && rd_slice_s1[i*BV_SLICE_IDX_W+:BANK_W] == b[BANK_W-1:0];
      end
    end
    for (b = 0; b < BANKS; b = b + 1) begin
      for (k = 0; k < WORD_W; k = k + 1) begin
        for (i = 0; i < NRD; i = i + 1) begin
          bank_rd_addr_bits[b*WORD_W+k][i] =
              bank_rd_hit[i][b] && rd_slice_s1[i*BV_SLICE_IDX_W+BANK_W+k];
        end
        bank_rd_addr_s1[b*WORD_W+k] = |bank_rd_addr_bits[b*WORD_W+k];
      end
    end
  end

  // Granted writes, stored a cycle later
  // The write fields load every cycle like the read fields. Reads also use the bank a
  // cycle after their grant, so a read granted together with a write of its slice still
  // returns the old value. A write granted just before a reset is lost with the rest of
  // the register contents.
  reg [               NWR-1:0] wr_go_s1;
  reg [NWR*BV_SLICE_IDX_W-1:0] wr_slice_s1;
  reg [    NWR*BV_SLICE_W-1:0] wr_data_s1;
  reg [NWR*BV_SLICE_BYTES-1:0] wr_be_s1;
  reg [            BANK_W-1:0] wr_bank_s1  [0:NWR-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_go_s1 <= {NWR{1'b0}};
    end else begin
      wr_go_s1 <= vrf_wr_grant;
    end
  end

  always @(posedge clk) begin
    wr_slice_s1 <= unit_wr_slice;
    wr_data_s1  <= unit_wr_data;
    wr_be_s1    <= unit_wr_be;
  end

  always @* begin : p_wr_bank
    integer i;
    for (i = 0; i < NWR; i = i + 1) begin
      wr_bank_s1[i] = wr_slice_s1[i*BV_SLICE_IDX_W+:BANK_W];
    end
  end

  // Bank write ports
  reg [               BANKS-1:0] bank_wr_en;
  reg [        BANKS*WORD_W-1:0] bank_wr_addr;
  reg [    BANKS*BV_SLICE_W-1:0] bank_wr_data;
  reg [BANKS*BV_SLICE_BYTES-1:0] bank_wr_be;

  always @* begin : p_bank_wr_sel
    integer i;
    integer b;
    bank_wr_en   = {BANKS{1'b0}};
    bank_wr_addr = {BANKS * WORD_W{1'b0}};
    bank_wr_data = {BANKS * BV_SLICE_W{1'b0}};
    bank_wr_be   = {BANKS * BV_SLICE_BYTES{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      for (i = 0; i < NWR; i = i + 1) begin
        if (wr_go_s1[i] && wr_bank_s1[i] == b[BANK_W-1:0]) begin
          bank_wr_en[b] = 1'b1;
          bank_wr_addr[b*WORD_W+:WORD_W] = bank_wr_addr[b*WORD_W+:WORD_W] |
              wr_slice_s1[i*BV_SLICE_IDX_W+BANK_W+:WORD_W];
          bank_wr_data[b*BV_SLICE_W+:BV_SLICE_W] = bank_wr_data[b*BV_SLICE_W+:BV_SLICE_W] |
              wr_data_s1[i*BV_SLICE_W+:BV_SLICE_W];
          bank_wr_be[b*BV_SLICE_BYTES+:BV_SLICE_BYTES] =
              bank_wr_be[b*BV_SLICE_BYTES+:BV_SLICE_BYTES] |
              wr_be_s1[i*BV_SLICE_BYTES+:BV_SLICE_BYTES];
        end
      end
    end
  end

  // Banks
  wire [BANKS*BV_SLICE_W-1:0] bank_rd_data_s1;

  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      bv_vrf_bank #(
          .WORDS (WORDS),
          .ADDR_W(WORD_W),
          .DATA_W(BV_SLICE_W)
      ) u_bank (
          .clk    (clk),
          .rd_addr(bank_rd_addr_s1[gb*WORD_W+:WORD_W]),
          .rd_data(bank_rd_data_s1[gb*BV_SLICE_W+:BV_SLICE_W]),
          .wr_en  (bank_wr_en[gb]),
          .wr_addr(bank_wr_addr[gb*WORD_W+:WORD_W]),
          .wr_data(bank_wr_data[gb*BV_SLICE_W+:BV_SLICE_W]),
          .wr_be  (bank_wr_be[gb*BV_SLICE_BYTES+:BV_SLICE_BYTES])
      );
    end
  endgenerate

  // v0 shadow, written with the banks
  reg [BV_VLEN-1:0] vrf_v0_q;

  always @(posedge clk) begin : p_v0
    integer b;
    integer byte_idx;
    for (b = 0; b < BV_SLICES_PER_REG; b = b + 1) begin
      if (bank_wr_en[b] && bank_wr_addr[b*WORD_W+:WORD_W] == {WORD_W{1'b0}}) begin
        for (byte_idx = 0; byte_idx < BV_SLICE_BYTES; byte_idx = byte_idx + 1) begin
          if (bank_wr_be[b*BV_SLICE_BYTES+byte_idx]) begin
            vrf_v0_q[b*BV_SLICE_W+byte_idx*8+:8] <= bank_wr_data[b*BV_SLICE_W+byte_idx*8+:8];
          end
        end
      end
    end
  end

  // Crossbar stage: mask words from the shadow, then the shift
  reg [MASK_WORD_IDX_W-1:0] mask_word;
  reg [MASK_WORD_IDX_W-1:0] mask_word_next;
  reg [   MASK_SHIFT_W-1:0] mask_shift;
  reg [       2*MASK_W-1:0] mask_pair;
  reg [     NRD*MASK_W-1:0] mask_bits;

  always @* begin : p_mask
    integer i;
    for (i = 0; i < NRD; i = i + 1) begin
      mask_word = rd_mask_idx_s1[i*BV_ELEM_IDX_W+MASK_SHIFT_W+:MASK_WORD_IDX_W];
      mask_word_next = mask_word + 1'b1;
      mask_shift = rd_mask_idx_s1[i*BV_ELEM_IDX_W+:MASK_SHIFT_W];
      mask_pair[MASK_W-1:0] = vrf_v0_q[mask_word*MASK_W+:MASK_W];
      if (mask_word == LAST_MASK_WORD) begin
        mask_pair[2*MASK_W-1:MASK_W] = {MASK_W{1'b0}};
      end else begin
        mask_pair[2*MASK_W-1:MASK_W] = vrf_v0_q[mask_word_next*MASK_W+:MASK_W];
      end
      mask_bits[i*MASK_W+:MASK_W] = rd_mask_en_s1[i] ?
          mask_pair[{1'b0, mask_shift}+:MASK_W] : {MASK_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vrf_rd_valid <= {NRD{1'b0}};
    end else begin
      vrf_rd_valid <= rd_pend_s1;
    end
  end

  always @(posedge clk) begin : p_xbar
    integer i;
    for (i = 0; i < NRD; i = i + 1) begin
      if (rd_pend_s1[i]) begin
        vrf_rd_data[i*BV_SLICE_W+:BV_SLICE_W] <=
            bank_rd_data_s1[rd_slice_s1[i*BV_SLICE_IDX_W+:BANK_W]*BV_SLICE_W+:BV_SLICE_W];
        vrf_rd_mask[i*MASK_W+:MASK_W] <= mask_bits[i*MASK_W+:MASK_W];
      end
    end
  end

endmodule
