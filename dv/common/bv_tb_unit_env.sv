// Behavioural register file, sequencer permissions and launch for one unit under test
//
// The testbench loads vrf[] and the micro-op arrays, calls begin_group() in reset and
// reads errors, completed and vrf[] afterwards. Permissions follow the scoreboard rule
// (no read past an older pending writer, no write past an older pending reader or
// writer) and then come after a random delay. Each permission port gets the row of the
// tag that it names, as from the sequencer. Reads are granted oldest first, one per
// bank a cycle, with banks taken at random by other units, and return two cycles later.
// The testbench may append micro-ops while the group runs (uops[n_uops], then n_uops++).
module bv_tb_unit_env #(
    parameter int NRD = 3,
    parameter int STAT_W = 5,
    parameter int MAX_UOPS = 64,
    parameter int UOP_W = 330,
    parameter int TAGS = 32,
    parameter int SLICES = 64,
    parameter string UNIT = "unit",
    // Scalar result beside the completion of an XD micro-op
    parameter bit XRES = 1'b0,
    // The sequencer clears unwritten write-set slices at completion
    parameter bit CMP_CLEARS_WR = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Launch
    output logic launch_valid,
    input logic launch_ready,
    output logic [UOP_W-1:0] launch_uop,
    output logic [$clog2(TAGS)-1:0] launch_tag,

    // Permission ports, one read port per requester
    input logic [NRD*$clog2(TAGS)-1:0] rdp_tag,
    output logic [NRD*SLICES-1:0] seq_rdp_ok,
    input logic [$clog2(TAGS)-1:0] wrp_tag,
    output logic [SLICES-1:0] seq_wrp_ok,

    // Register file reads
    input logic [NRD-1:0] rd_valid,
    input logic [NRD-1:0] rd_mask_en,
    input logic [NRD*6-1:0] rd_slice,
    input logic [NRD*$clog2(TAGS)-1:0] rd_tag,
    input logic [NRD*9-1:0] rd_mask_idx,
    output logic [NRD-1:0] vrf_rd_grant,
    output logic [NRD-1:0] vrf_rd_valid,
    output logic [NRD*256-1:0] vrf_rd_data,
    output logic [NRD*32-1:0] vrf_rd_mask,

    // Register file write
    input logic wr_valid,
    input logic [5:0] wr_slice,
    input logic [$clog2(TAGS)-1:0] wr_tag,
    input logic [255:0] wr_data,
    input logic [31:0] wr_be,
    output logic vrf_wr_grant,

    // Broadcasts and completion
    input logic rdb_valid,
    input logic [$clog2(TAGS)-1:0] rdb_tag,
    input logic [63:0] rdb_slices,
    input logic wrb_valid,
    input logic [$clog2(TAGS)-1:0] wrb_tag,
    input logic [63:0] wrb_slices,
    input logic cmp_valid,
    input logic [$clog2(TAGS)-1:0] cmp_tag,
    input logic [STAT_W-1:0] cmp_stat,
    input logic xres_valid = 1'b0,
    input logic [63:0] xres_data = '0
);

  localparam int TAG_W = $clog2(TAGS);

  // Group contents, filled by the testbench
  logic [255:0] vrf[SLICES];
  logic [UOP_W-1:0] uops[MAX_UOPS];
  logic [SLICES-1:0] uop_rdset[MAX_UOPS];
  logic [SLICES-1:0] uop_wrset[MAX_UOPS];
  logic [STAT_W-1:0] uop_stat[MAX_UOPS];
  logic uop_xd[MAX_UOPS];
  logic [63:0] uop_xres[MAX_UOPS];
  string uop_text[MAX_UOPS];
  int n_uops;
  string group_name;
  bit random_delays;

  // Options that a testbench turns on: bursts of withheld write grants up to
  // wr_hold_max cycles long, and port rules that not every unit follows (mask reads
  // inside the read set, a write request held unchanged until its grant)
  int wr_hold_max = 0;
  bit strict_ports = 1'b0;

  // Progress and errors of the group
  int errors;
  longint checks = 0;
  int launched;
  int completed;
  int cycle = 0;
  int first_launch_cycle;
  int last_cmp_cycle;
  int cmp_cycle[MAX_UOPS];

  // Sequencer state
  int uop_of_tag[TAGS];
  logic [TAG_W-1:0] head_tag;
  logic live_tag[TAGS];
  logic [SLICES-1:0] pend_rd[TAGS];
  logic [SLICES-1:0] pend_wr[TAGS];
  logic [SLICES-1:0] released[TAGS];
  logic [SLICES-1:0] written[TAGS];
  int live;
  int launch_wait;

  // Called in reset before a group starts
  function automatic void begin_group();
    errors = 0;
    launched = 0;
    completed = 0;
    for (int t = 0; t < TAGS; t++) begin
      live_tag[t] = 1'b0;
      pend_rd[t]  = '0;
      pend_wr[t]  = '0;
    end
    head_tag = TAG_W'($urandom % TAGS);
  endfunction

  function automatic void error(string text);
    $display("ERROR %s cycle %0d: %s", group_name, cycle, text);
    errors++;
  endfunction

  always_comb begin
    live = 0;
    for (int t = 0; t < TAGS; t++) live += live_tag[t] ? 1 : 0;
  end

  // Permissions: the scoreboard rule, then a random delay before the bit is given
  logic [TAGS*SLICES-1:0] seq_rd_ok;
  logic [TAGS*SLICES-1:0] seq_wr_ok;
  logic [SLICES-1:0] rd_cond[TAGS];
  logic [SLICES-1:0] wr_cond[TAGS];

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      rd_cond[t] = '1;
      wr_cond[t] = '1;
      for (int o = 0; o < TAGS; o++) begin
        if (live_tag[o] && live_tag[t] && TAG_W'(o - head_tag) < TAG_W'(t - head_tag)) begin
          rd_cond[t] &= ~pend_wr[o];
          wr_cond[t] &= ~(pend_wr[o] | pend_rd[o]);
        end
      end
      if (!live_tag[t]) begin
        rd_cond[t] = '0;
        wr_cond[t] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < TAGS; t++) begin
      logic [SLICES-1:0] rnd_rd;
      logic [SLICES-1:0] rnd_wr;
      rnd_rd = {$urandom, $urandom} & {$urandom, $urandom};
      rnd_wr = {$urandom, $urandom} & {$urandom, $urandom};
      if (!random_delays) begin
        rnd_rd = '1;
        rnd_wr = '1;
      end
      seq_rd_ok[t*SLICES+:SLICES] <= rd_cond[t] & (seq_rd_ok[t*SLICES+:SLICES] | rnd_rd);
      seq_wr_ok[t*SLICES+:SLICES] <= wr_cond[t] & (seq_wr_ok[t*SLICES+:SLICES] | rnd_wr);
    end
  end

  // Permission ports
  always_comb begin
    for (int q = 0; q < NRD; q++) begin
      seq_rdp_ok[q*SLICES+:SLICES] = seq_rd_ok[rdp_tag[q*TAG_W+:TAG_W]*SLICES+:SLICES];
    end
    seq_wrp_ok = seq_wr_ok[wrp_tag*SLICES+:SLICES];
  end

  // Register file reads
  logic [7:0] bank_taken;
  logic [NRD-1:0] grant_coin;

  always_ff @(posedge clk) begin
    logic [7:0] taken;
    logic [NRD-1:0] coin;
    taken = 8'($urandom) & 8'($urandom);
    coin  = NRD'($urandom) | NRD'($urandom);
    bank_taken <= random_delays ? taken : 8'd0;
    grant_coin <= random_delays ? coin : '1;
  end

  always_comb begin
    logic [7:0] used;
    used = bank_taken;
    vrf_rd_grant = '0;
    for (int age = 0; age < TAGS; age++) begin
      for (int q = 0; q < NRD; q++) begin
        logic [2:0] bank;
        bank = rd_slice[q*6+:3];
        if (rd_valid[q] && TAG_W'(rd_tag[q*TAG_W+:TAG_W] - head_tag) == TAG_W'(age) && grant_coin[q] &&
            !used[bank]) begin
          vrf_rd_grant[q] = 1'b1;
          used[bank] = 1'b1;
        end
      end
    end
  end

  // Mask bits that were not asked for are random, so that a unit that uses them fails
  logic [NRD-1:0] rd_valid_d;
  logic [255:0] rd_data_d[NRD];
  logic [31:0] rd_mask_d[NRD];

  always_ff @(posedge clk) begin
    for (int q = 0; q < NRD; q++) begin
      logic [31:0] noise;
      noise = $urandom;
      rd_valid_d[q] <= rst_n && vrf_rd_grant[q];
      rd_data_d[q] <= vrf[rd_slice[q*6+:6]];
      rd_mask_d[q] <= rd_mask_en[q] ? 32'({vrf[1], vrf[0]} >> rd_mask_idx[q*9+:9]) : noise;
      vrf_rd_valid[q] <= rd_valid_d[q] && rst_n;
      vrf_rd_data[q*256+:256] <= rd_data_d[q];
      vrf_rd_mask[q*32+:32] <= rd_mask_d[q];
    end
  end

  // Register file write
  logic wr_coin;
  int   wr_hold_left = 0;

  always_ff @(posedge clk) begin
    logic coin;
    coin = ($urandom % 4 != 0);
    wr_coin <= random_delays ? coin : 1'b1;
    if (wr_hold_max == 0 || !random_delays) begin
      wr_hold_left <= 0;
    end else if (wr_hold_left > 0) begin
      wr_hold_left <= wr_hold_left - 1;
    end else if ($urandom % 16 == 0) begin
      wr_hold_left <= 1 + int'($urandom % wr_hold_max);
    end
  end

  assign vrf_wr_grant = wr_valid && wr_coin && wr_hold_left == 0;

  always_ff @(posedge clk) begin
    if (vrf_wr_grant) begin
      if ($test$plusargs("trace")) begin
        $display("%0d %s write slice %0d tag %0d be %h data %h", cycle, UNIT, wr_slice, wr_tag,
                 wr_be, wr_data);
      end
      for (int b = 0; b < 32; b++) begin
        if (wr_be[b]) vrf[wr_slice][b*8+:8] <= wr_data[b*8+:8];
      end
    end
  end

  // Sequencer bookkeeping and port rules
  logic wr_waiting = 1'b0;
  logic [5:0] wr_slice_q;
  logic [TAG_W-1:0] wr_tag_q;
  logic [255:0] wr_data_q;
  logic [31:0] wr_be_q;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int q = 0; q < NRD; q++) begin
        logic [5:0] slice;
        logic [TAG_W-1:0] tag;
        slice = rd_slice[q*6+:6];
        tag   = rd_tag[q*TAG_W+:TAG_W];
        if (rd_valid[q]) checks += rd_mask_en[q] ? 2 : 1;
        if (vrf_rd_grant[q]) checks += 2;
        if (rd_valid[q] && rdp_tag[q*TAG_W+:TAG_W] != tag) begin
          error($sformatf(
                "read request %0d of tag %0d under the permissions of tag %0d",
                q,
                tag,
                rdp_tag[q*TAG_W+:TAG_W]
                ));
        end
        if (rd_valid[q] && !live_tag[tag]) begin
          error($sformatf("read request %0d names tag %0d, which the unit does not hold", q, tag));
        end
        if (rd_valid[q] && !seq_rd_ok[{tag, slice}]) begin
          error($sformatf("read of slice %0d by tag %0d without permission", slice, tag));
        end
        if (rd_valid[q] && rd_mask_en[q] && !seq_rd_ok[{tag, 5'd0, rd_mask_idx[q*9+8]}]) begin
          error($sformatf("mask read by tag %0d without permission for v0", tag));
        end
        if (strict_ports && vrf_rd_grant[q] && rd_mask_en[q]) begin
          logic [5:0] mask_slice;
          mask_slice = {5'd0, rd_mask_idx[q*9+8]};
          checks += 2;
          if (!uop_rdset[uop_of_tag[tag]][mask_slice]) begin
            error($sformatf(
                  "mask read of v0 slice %0d outside the read set of tag %0d", mask_slice, tag));
          end
          if (released[tag][mask_slice]) begin
            error($sformatf(
                  "mask read of v0 slice %0d by tag %0d after its read broadcast", mask_slice, tag
                  ));
          end
        end
        if (vrf_rd_grant[q]) begin
          if (!uop_rdset[uop_of_tag[tag]][slice]) begin
            error($sformatf("read of slice %0d outside the read set of tag %0d", slice, tag));
          end
          if (released[tag][slice]) begin
            error($sformatf("slice %0d read by tag %0d after its read broadcast", slice, tag));
          end
        end
      end
      if (wr_valid) checks++;
      if (vrf_wr_grant) checks++;
      if (strict_ports && wr_waiting) begin
        checks++;
        if (!wr_valid || wr_slice != wr_slice_q || wr_tag != wr_tag_q || wr_data !== wr_data_q ||
            wr_be != wr_be_q) begin
          error($sformatf(
                "write request of slice %0d tag %0d dropped or changed before its grant",
                wr_slice_q,
                wr_tag_q
                ));
        end
      end
      wr_waiting <= wr_valid && !vrf_wr_grant;
      wr_slice_q <= wr_slice;
      wr_tag_q <= wr_tag;
      wr_data_q <= wr_data;
      wr_be_q <= wr_be;
      if (rdb_valid) checks++;
      if (wrb_valid) checks++;
      if (cmp_valid) checks += (cmp_tag != head_tag || !live_tag[cmp_tag]) ? 1 : 3;
      if (XRES && xres_valid) begin
        checks++;
        if (!cmp_valid || !live_tag[cmp_tag] || !uop_xd[uop_of_tag[cmp_tag]]) begin
          error($sformatf("scalar result %h without the completion of an XD micro-op", xres_data));
        end
      end
      if (wr_valid && wrp_tag != wr_tag) begin
        error($sformatf("write of tag %0d under the permissions of tag %0d", wr_tag, wrp_tag));
      end
      if (wr_valid && !seq_wr_ok[{wr_tag, wr_slice}]) begin
        error($sformatf("write of slice %0d by tag %0d without permission", wr_slice, wr_tag));
      end
      if (vrf_wr_grant) begin
        if (written[wr_tag][wr_slice] || !pend_wr[wr_tag][wr_slice]) begin
          error($sformatf(
                "slice %0d written twice or outside the write set by tag %0d", wr_slice, wr_tag));
        end
        written[wr_tag][wr_slice] <= 1'b1;
      end
      if (rdb_valid) begin
        if ((rdb_slices & ~pend_rd[rdb_tag]) != 0) begin
          error($sformatf("read broadcast of slices %h not pending for tag %0d", rdb_slices, rdb_tag
                ));
        end
        pend_rd[rdb_tag]  <= pend_rd[rdb_tag] & ~rdb_slices;
        released[rdb_tag] <= released[rdb_tag] | rdb_slices;
      end
      if (wrb_valid) begin
        if ((wrb_slices & ~pend_wr[wrb_tag]) != 0) begin
          error($sformatf(
                "write broadcast of slices %h not pending for tag %0d", wrb_slices, wrb_tag));
        end
        pend_wr[wrb_tag] <= pend_wr[wrb_tag] & ~wrb_slices;
      end
      if (cmp_valid) begin
        int u;
        logic [SLICES-1:0] rd_left;
        u = uop_of_tag[cmp_tag];
        rd_left = pend_rd[cmp_tag] & ~((rdb_valid && rdb_tag == cmp_tag) ? rdb_slices : '0);
        if (cmp_tag != head_tag || !live_tag[cmp_tag]) begin
          error($sformatf("completion of tag %0d out of order (head %0d)", cmp_tag, head_tag));
        end else begin
          if (cmp_stat != uop_stat[u]) begin
            error($sformatf(
                  "uop %0d (%s) status %b, expected %b", u, uop_text[u], cmp_stat, uop_stat[u]));
          end
          if (rd_left != 0 || (!CMP_CLEARS_WR && pend_wr[cmp_tag] != 0)) begin
            error($sformatf(
                  "uop %0d (%s) completed with reads %h writes %h not broadcast",
                  u,
                  uop_text[u],
                  rd_left,
                  pend_wr[cmp_tag]
                  ));
          end
          if (XRES && uop_xd[u]) checks++;
          if (XRES && uop_xd[u] && !xres_valid) begin
            error($sformatf("uop %0d (%s) completed without its scalar result", u, uop_text[u]));
          end
          if (XRES && uop_xd[u] && xres_valid && xres_data !== uop_xres[u]) begin
            error(
                $sformatf(
                "uop %0d (%s) scalar result %h, expected %h", u, uop_text[u], xres_data, uop_xres[u]
                ));
          end
        end
        live_tag[cmp_tag] <= 1'b0;
        pend_rd[cmp_tag] <= '0;
        pend_wr[cmp_tag] <= '0;
        head_tag <= head_tag + 1'b1;
        completed <= completed + 1;
        last_cmp_cycle <= cycle;
        cmp_cycle[u] <= cycle;
      end
      if (launch_valid && launch_ready) begin
        pend_rd[launch_tag] <= uop_rdset[launched];
        pend_wr[launch_tag] <= uop_wrset[launched];
        released[launch_tag] <= '0;
        written[launch_tag] <= '0;
        live_tag[launch_tag] <= 1'b1;
        uop_of_tag[launch_tag] <= launched;
        if (launched == 0) first_launch_cycle <= cycle;
        launched <= launched + 1;
      end
    end else begin
      wr_waiting <= 1'b0;
    end
  end

  final $display("%s environment checks: %0d", UNIT, checks);

  // Launch in order with random gaps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_valid <= 1'b0;
      launch_wait  <= 0;
    end else if (launch_valid && !launch_ready) begin
      launch_valid <= 1'b1;
    end else begin
      int took;
      int next;
      took = (launch_valid && launch_ready) ? 1 : 0;
      next = launched + took;
      launch_valid <= 1'b0;
      if (launch_wait > 0) begin
        launch_wait <= launch_wait - 1;
      end else if (next < n_uops && (live + took) < TAGS) begin
        launch_valid <= 1'b1;
        launch_uop   <= uops[next];
        launch_tag   <= TAG_W'(head_tag + TAG_W'(live + took));
        if (random_delays && $urandom % 3 == 0) launch_wait <= $urandom % 6;
      end
    end
  end

endmodule
