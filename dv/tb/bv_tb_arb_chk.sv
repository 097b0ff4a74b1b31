// Reference check of bv_vrf at its ports: grants, read data and mask bits
//
// We predict every grant from the requests alone. Per bank and per port kind, the
// requester with the oldest tag relative to seq_head_tag wins, equal tags go to the lower
// index, and nothing is granted while reset is asserted or in the cycle after it. A read
// granted in cycle c must come back in c + 2 with the slice as it stood after every write
// granted up to c - 1, because a write granted in c is stored at the end of c + 1.
module bv_tb_arb_chk
  import bv_tb_pkg::*;
#(
    parameter int NUM_RD = 19,
    parameter int NUM_WR = 7,
    parameter int WAIT_LIMIT = 1024,
    parameter int TAG_W
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [    NUM_RD-1:0] unit_rd_valid,
    input logic [  NUM_RD*6-1:0] unit_rd_slice,
    input logic [NUM_RD*TAG_W-1:0] unit_rd_tag,
    input logic [    NUM_RD-1:0] unit_rd_mask_en,
    input logic [  NUM_RD*9-1:0] unit_rd_mask_idx,
    input logic [    NUM_RD-1:0] vrf_rd_grant,
    input logic [    NUM_RD-1:0] vrf_rd_valid,
    input logic [NUM_RD*256-1:0] vrf_rd_data,
    input logic [ NUM_RD*32-1:0] vrf_rd_mask,
    input logic [    NUM_WR-1:0] unit_wr_valid,
    input logic [  NUM_WR*6-1:0] unit_wr_slice,
    input logic [NUM_WR*TAG_W-1:0] unit_wr_tag,
    input logic [NUM_WR*256-1:0] unit_wr_data,
    input logic [ NUM_WR*32-1:0] unit_wr_be,
    input logic [    NUM_WR-1:0] vrf_wr_grant,
    input logic [     TAG_W-1:0] seq_head_tag
);

  localparam int BANKS = 8;
  localparam int SLICES = 64;
  localparam int PIPE = 2;

  // Oldest-first winner of each bank, ties to the lower index
  function automatic logic [31:0] predict(int count, logic [31:0] valid,
                                          logic [32*6-1:0] slices, logic [32*TAG_W-1:0] tags);
    logic [31:0] grant = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      int winner = -1;
      logic [TAG_W-1:0] best = '0;
      for (int i = 0; i < count; i++) begin
        logic [TAG_W-1:0] age = tags[i*TAG_W+:TAG_W] - seq_head_tag;
        if (valid[i] && slices[i*6+:3] == 3'(bank) && (winner < 0 || age < best)) begin
          winner = i;
          best   = age;
        end
      end
      if (winner >= 0) grant[winner] = 1'b1;
    end
    return grant;
  endfunction

  // Requests of one bank, for the report
  function automatic string describe(bit is_write, int bank);
    string text = "";
    int count = is_write ? NUM_WR : NUM_RD;
    for (int i = 0; i < count; i++) begin
      logic valid = is_write ? unit_wr_valid[i] : unit_rd_valid[i];
      logic granted = is_write ? vrf_wr_grant[i] : vrf_rd_grant[i];
      logic [5:0] slice = is_write ? unit_wr_slice[i*6+:6] : unit_rd_slice[i*6+:6];
      logic [TAG_W-1:0] tag = is_write ? unit_wr_tag[i*TAG_W+:TAG_W] : unit_rd_tag[i*TAG_W+:TAG_W];
      if (valid && slice[2:0] == 3'(bank)) begin
        text = {text, $sformatf(" [%0d slice %0d tag %0d age %0d", i, slice, tag, TAG_W'(tag - seq_head_tag))};
        text = {text, granted ? " granted]" : "]"};
      end
    end
    return text;
  endfunction

  function automatic string list_bits(logic [31:0] bits, int count);
    string text = "";
    for (int i = 0; i < count; i++) if (bits[i]) text = {text, text == "" ? "" : ",", $sformatf("%0d", i)};
    return text == "" ? "none" : text;
  endfunction

  // Mismatches: grants to idle requesters, then one report per bank
  function automatic void compare(bit is_write, int count, logic [31:0] expected,
                                  logic [31:0] seen, logic [31:0] valid, logic [32*6-1:0] slices);
    string kind = is_write ? "write" : "read";
    if ((seen & ~valid) != '0)
      tb_error($sformatf(
               "arbitration: %s grant %b to requesters without a request (requests %b)",
               kind,
               seen & ~valid,
               valid
               ));
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [31:0] in_bank = '0;
      for (int i = 0; i < count; i++) in_bank[i] = valid[i] && slices[i*6+:3] == 3'(bank);
      if (((expected ^ seen) & in_bank) != '0)
        tb_error($sformatf(
                 "arbitration: %s bank %0d head tag %0d granted requesters %s, expected %s;%s",
                 kind,
                 bank,
                 seq_head_tag,
                 list_bits(seen & in_bank, count),
                 list_bits(expected & in_bank, count),
                 describe(is_write, bank)
                 ));
    end
  endfunction

  // Register contents as seen by the ports, with the bytes written since power-on
  logic [255:0] model_data[SLICES];
  logic [31:0] model_known[SLICES];

  // Writes granted last cycle, stored at the end of this one
  typedef struct {
    logic valid;
    logic [5:0] slice;
    logic [255:0] data;
    logic [31:0] be;
  } write_t;
  write_t landing[NUM_WR];

  // Reads granted, oldest first in the pipe
  typedef struct {
    logic valid;
    logic [255:0] data;
    logic [31:0] known;
    logic [31:0] mask;
    logic [31:0] mask_known;
    logic [5:0] slice;
  } read_t;
  read_t flight[PIPE][NUM_RD];

  logic rst_seen_q = 1'b0;

  // The first edge is skipped, because the flops of a random initial state see no falling
  // reset edge before it, while silicon holds them in reset from power-on
  bit power_on_edge = 1'b1;
  int unsigned rd_wait[NUM_RD];
  int unsigned wr_wait[NUM_WR];
  logic [NUM_WR-1:0] wr_held_q;
  logic [NUM_WR*6-1:0] wr_slice_q;
  logic [NUM_WR*TAG_W-1:0] wr_tag_q;
  logic [NUM_WR*256-1:0] wr_data_q;
  logic [NUM_WR*32-1:0] wr_be_q;

  // Figures of the run
  longint unsigned rd_checked, wr_checked, rd_refused, wr_refused, data_checked;
  int unsigned rd_peak, wr_peak, rd_wait_peak, wr_wait_peak;
  longint unsigned rd_crowded;

  initial begin
    for (int s = 0; s < SLICES; s++) begin
      model_known[s] = '0;
      model_data[s]  = '0;
    end
    for (int i = 0; i < NUM_RD; i++) begin
      flight[0][i].valid = 1'b0;
      flight[1][i].valid = 1'b0;
      rd_wait[i] = 0;
    end
    for (int w = 0; w < NUM_WR; w++) begin
      landing[w].valid = 1'b0;
      wr_wait[w] = 0;
    end
    {rd_checked, wr_checked, rd_refused, wr_refused, data_checked, rd_crowded} = '0;
    {rd_peak, wr_peak, rd_wait_peak, wr_wait_peak} = '0;
  end

  function automatic void mask_bits(input logic [8:0] index, output logic [31:0] bits,
                                    output logic [31:0] known);
    for (int b = 0; b < 32; b++) begin
      int bit_index = int'(index) + b;
      if (bit_index > 511) begin
        bits[b]  = 1'b0;
        known[b] = 1'b1;
      end else begin
        bits[b]  = model_data[bit_index/256][bit_index%256];
        known[b] = model_known[bit_index/256][(bit_index%256)/8];
      end
    end
  endfunction

  always @(posedge clk) begin
    automatic logic [NUM_RD-1:0] rd_expected;
    automatic logic [NUM_WR-1:0] wr_expected;
    automatic logic live = rst_n && rst_seen_q;
    automatic int unsigned asking = $countones(unit_rd_valid);

    // Grants
    rd_expected = live ? NUM_RD'(predict(NUM_RD, 32'(unit_rd_valid), (32 * 6)'(unit_rd_slice),
                                         (32 * TAG_W)'(unit_rd_tag))) : '0;
    wr_expected = live ? NUM_WR'(predict(NUM_WR, 32'(unit_wr_valid), (32 * 6)'(unit_wr_slice),
                                         (32 * TAG_W)'(unit_wr_tag))) : '0;
    if (rd_expected != vrf_rd_grant && !power_on_edge) begin
      if (!live)
        tb_error($sformatf("arbitration: read grant %b in or just after reset", vrf_rd_grant));
      else
        compare(0, NUM_RD, 32'(rd_expected), 32'(vrf_rd_grant), 32'(unit_rd_valid),
                (32 * 6)'(unit_rd_slice));
    end
    if (wr_expected != vrf_wr_grant && !power_on_edge) begin
      if (!live)
        tb_error($sformatf("arbitration: write grant %b in or just after reset", vrf_wr_grant));
      else
        compare(1, NUM_WR, 32'(wr_expected), 32'(vrf_wr_grant), 32'(unit_wr_valid),
                (32 * 6)'(unit_wr_slice));
    end

    // A refused write stays presented unchanged
    if (live)
      for (int w = 0; w < NUM_WR; w++)
      if (wr_held_q[w] && (!unit_wr_valid[w] || unit_wr_slice[w*6+:6] != wr_slice_q[w*6+:6] ||
                           unit_wr_tag[w*TAG_W+:TAG_W] != wr_tag_q[w*TAG_W+:TAG_W] ||
                           unit_wr_data[w*256+:256] != wr_data_q[w*256+:256] ||
                           unit_wr_be[w*32+:32] != wr_be_q[w*32+:32]))
        tb_error($sformatf(
                 "arbitration: write requester %0d dropped or changed its refused request (slice %0d tag %0d)",
                 w,
                 wr_slice_q[w*6+:6],
                 wr_tag_q[w*TAG_W+:TAG_W]
                 ));

    // Waiting time of every request
    for (int i = 0; i < NUM_RD; i++) begin
      rd_wait[i] = live && unit_rd_valid[i] && !vrf_rd_grant[i] ? rd_wait[i] + 1 : 0;
      if (rd_wait[i] > rd_wait_peak) rd_wait_peak = rd_wait[i];
      if (rd_wait[i] == WAIT_LIMIT)
        tb_error($sformatf(
                 "arbitration: read requester %0d refused for %0d cycles (slice %0d tag %0d head %0d)",
                 i,
                 WAIT_LIMIT,
                 unit_rd_slice[i*6+:6],
                 unit_rd_tag[i*TAG_W+:TAG_W],
                 seq_head_tag
                 ));
    end
    for (int w = 0; w < NUM_WR; w++) begin
      wr_wait[w] = live && unit_wr_valid[w] && !vrf_wr_grant[w] ? wr_wait[w] + 1 : 0;
      if (wr_wait[w] > wr_wait_peak) wr_wait_peak = wr_wait[w];
      if (wr_wait[w] == WAIT_LIMIT)
        tb_error($sformatf(
                 "arbitration: write requester %0d refused for %0d cycles (slice %0d tag %0d head %0d)",
                 w,
                 WAIT_LIMIT,
                 unit_wr_slice[w*6+:6],
                 unit_wr_tag[w*TAG_W+:TAG_W],
                 seq_head_tag
                 ));
    end

    // Read results of two cycles ago
    for (int i = 0; i < NUM_RD; i++) begin
      automatic read_t done = flight[PIPE-1][i];
      if (rst_n && vrf_rd_valid[i] != done.valid)
        tb_error($sformatf(
                 "register file: read port %0d valid %0d, expected %0d two cycles after the grant",
                 i,
                 vrf_rd_valid[i],
                 done.valid
                 ));
      else if (rst_n && done.valid) begin
        data_checked++;
        for (int b = 0; b < 32; b++)
        if (done.known[b] && vrf_rd_data[i*256+b*8+:8] !== done.data[b*8+:8])
          tb_error($sformatf(
                   "register file: read port %0d slice %0d byte %0d is %h, expected %h",
                   i,
                   done.slice,
                   b,
                   vrf_rd_data[i*256+b*8+:8],
                   done.data[b*8+:8]
                   ));
        if (((vrf_rd_mask[i*32+:32] ^ done.mask) & done.mask_known) != '0)
          tb_error($sformatf(
                   "register file: read port %0d slice %0d mask bits %h, expected %h (known %h)",
                   i,
                   done.slice,
                   vrf_rd_mask[i*32+:32],
                   done.mask,
                   done.mask_known
                   ));
      end
    end

    // Writes granted last cycle land now; a reset may lose them
    for (int w = 0; w < NUM_WR; w++)
    if (landing[w].valid) begin
      for (int b = 0; b < 32; b++)
      if (landing[w].be[b]) begin
        model_data[landing[w].slice][b*8+:8] = landing[w].data[b*8+:8];
        model_known[landing[w].slice][b] = rst_n;
      end
    end

    // Advance the read pipe
    for (int i = 0; i < NUM_RD; i++) begin
      flight[1][i] = flight[0][i];
      flight[0][i].valid = live && vrf_rd_grant[i] && unit_rd_valid[i];
      if (flight[0][i].valid) begin
        automatic logic [5:0] slice = unit_rd_slice[i*6+:6];
        flight[0][i].slice = slice;
        flight[0][i].data = model_data[slice];
        flight[0][i].known = model_known[slice];
        if (unit_rd_mask_en[i]) mask_bits(unit_rd_mask_idx[i*9+:9], flight[0][i].mask, flight[0][i].mask_known);
        else begin
          flight[0][i].mask = '0;
          flight[0][i].mask_known = '1;
        end
      end
      if (!rst_n) begin
        flight[0][i].valid = 1'b0;
        flight[1][i].valid = 1'b0;
      end
    end
    for (int w = 0; w < NUM_WR; w++) begin
      landing[w].valid = live && vrf_wr_grant[w] && unit_wr_valid[w];
      landing[w].slice = unit_wr_slice[w*6+:6];
      landing[w].data  = unit_wr_data[w*256+:256];
      landing[w].be    = unit_wr_be[w*32+:32];
    end

    // Figures
    if (live) begin
      rd_checked += $countones(unit_rd_valid);
      wr_checked += $countones(unit_wr_valid);
      rd_refused += $countones(unit_rd_valid & ~vrf_rd_grant);
      wr_refused += $countones(unit_wr_valid & ~vrf_wr_grant);
      if (asking > rd_peak) rd_peak = asking;
      if ($countones(unit_wr_valid) > wr_peak) wr_peak = $countones(unit_wr_valid);
      if (asking >= 12) rd_crowded++;
    end

    wr_held_q  <= live ? unit_wr_valid & ~vrf_wr_grant : '0;
    wr_slice_q <= unit_wr_slice;
    wr_tag_q   <= unit_wr_tag;
    wr_data_q  <= unit_wr_data;
    wr_be_q    <= unit_wr_be;
    rst_seen_q <= rst_n;
    power_on_edge = 1'b0;
  end

  // Crowded read ports
  cover_vrf_reads_8 :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(unit_rd_valid) >= 8);
  cover_vrf_reads_12 :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(unit_rd_valid) >= 12);
  cover_vrf_bank_contest_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      $countones(unit_rd_valid & ~vrf_rd_grant) >= 4);

  final
    $display(
        "note  arbitration: %0d read and %0d write requests checked, %0d and %0d refused, %0d read results; at most %0d read and %0d write requesters in one cycle, 12 or more in %0d cycles; longest wait %0d read and %0d write cycles",
        rd_checked,
        wr_checked,
        rd_refused,
        wr_refused,
        data_checked,
        rd_peak,
        wr_peak,
        rd_crowded,
        rd_wait_peak,
        wr_wait_peak
    );

endmodule

bind bv_vrf bv_tb_arb_chk #(
    .NUM_RD(NRD),
    .NUM_WR(NWR),
    .TAG_W (BV_TAG_W)
) u_tb_arb_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .unit_rd_valid   (unit_rd_valid),
    .unit_rd_slice   (unit_rd_slice),
    .unit_rd_tag     (unit_rd_tag),
    .unit_rd_mask_en (unit_rd_mask_en),
    .unit_rd_mask_idx(unit_rd_mask_idx),
    .vrf_rd_grant    (vrf_rd_grant),
    .vrf_rd_valid    (vrf_rd_valid),
    .vrf_rd_data     (vrf_rd_data),
    .vrf_rd_mask     (vrf_rd_mask),
    .unit_wr_valid   (unit_wr_valid),
    .unit_wr_slice   (unit_wr_slice),
    .unit_wr_tag     (unit_wr_tag),
    .unit_wr_data    (unit_wr_data),
    .unit_wr_be      (unit_wr_be),
    .vrf_wr_grant    (vrf_wr_grant),
    .seq_head_tag    (seq_head_tag)
);
