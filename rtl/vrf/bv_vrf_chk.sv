// Register-file checker, bound into every bv_vrf

module bv_vrf_chk #(
    parameter int NRD   = 6,
    parameter int NWR   = 2,
    parameter int TAG_W
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [      NRD-1:0] unit_rd_valid,
    input logic [    NRD*6-1:0] unit_rd_slice,
    input logic [NRD*TAG_W-1:0] unit_rd_tag,
    input logic [      NRD-1:0] vrf_rd_grant,
    input logic [      NRD-1:0] vrf_rd_valid,
    input logic [      NWR-1:0] unit_wr_valid,
    input logic [    NWR*6-1:0] unit_wr_slice,
    input logic [NWR*TAG_W-1:0] unit_wr_tag,
    input logic [      NWR-1:0] vrf_wr_grant,
    input logic [    TAG_W-1:0] seq_head_tag
);

  // Grant rules per port kind, evaluated pairwise
  logic rd_bank_clash;
  logic rd_not_oldest;
  logic rd_bank_idle;
  logic wr_bank_clash;
  logic wr_not_oldest;
  logic wr_bank_idle;
  logic [NRD-1:0] grant_d1_q;
  logic run_q;
  logic [NRD-1:0] grant_d2_q;

  function automatic logic beats(input logic [TAG_W-1:0] tag_a, input logic [TAG_W-1:0] tag_b,
                                 input int index_a, input int index_b);
    logic [TAG_W-1:0] age_a;
    logic [TAG_W-1:0] age_b;
    age_a = tag_a - seq_head_tag;
    age_b = tag_b - seq_head_tag;
    return age_a < age_b || (age_a == age_b && index_a < index_b);
  endfunction

  always_comb begin
    rd_bank_clash = 1'b0;
    rd_not_oldest = 1'b0;
    rd_bank_idle  = 1'b0;
    for (int i = 0; i < NRD; i++) begin
      logic served;
      served = 1'b0;
      for (int j = 0; j < NRD; j++) begin
        if (j != i && unit_rd_slice[j*6+:3] == unit_rd_slice[i*6+:3]) begin
          if (vrf_rd_grant[i] && vrf_rd_grant[j]) rd_bank_clash = 1'b1;
          if (vrf_rd_grant[i] && unit_rd_valid[j] && beats(
                  unit_rd_tag[j*TAG_W+:TAG_W], unit_rd_tag[i*TAG_W+:TAG_W], j, i
              )) begin
            rd_not_oldest = 1'b1;
          end
          if (vrf_rd_grant[j]) served = 1'b1;
        end
      end
      if (run_q && unit_rd_valid[i] && !vrf_rd_grant[i] && !served) rd_bank_idle = 1'b1;
    end
    wr_bank_clash = 1'b0;
    wr_not_oldest = 1'b0;
    wr_bank_idle  = 1'b0;
    for (int i = 0; i < NWR; i++) begin
      logic served;
      served = 1'b0;
      for (int j = 0; j < NWR; j++) begin
        if (j != i && unit_wr_slice[j*6+:3] == unit_wr_slice[i*6+:3]) begin
          if (vrf_wr_grant[i] && vrf_wr_grant[j]) wr_bank_clash = 1'b1;
          if (vrf_wr_grant[i] && unit_wr_valid[j] && beats(
                  unit_wr_tag[j*TAG_W+:TAG_W], unit_wr_tag[i*TAG_W+:TAG_W], j, i
              )) begin
            wr_not_oldest = 1'b1;
          end
          if (vrf_wr_grant[j]) served = 1'b1;
        end
      end
      if (run_q && unit_wr_valid[i] && !vrf_wr_grant[i] && !served) wr_bank_idle = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_d1_q <= '0;
      grant_d2_q <= '0;
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      grant_d1_q <= vrf_rd_grant;
      grant_d2_q <= grant_d1_q;
    end
  end

  // A power-on reset reaches the flops at the first clock edge in simulation, because
  // the synchronizer output can start low with no falling edge, so the quiet checks
  // start at the second edge of a reset.
  reg chk_rst_seen_q;
  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) chk_rst_seen_q <= !rst_n;

  vrf_reset_quiet :
  assert property (@(posedge clk)
      rst_n || !chk_rst_seen_q || (vrf_rd_valid == '0 && vrf_rd_grant == '0 && vrf_wr_grant == '0));

  // Nothing granted in the first cycle after reset
  vrf_first_cycle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_q || (vrf_rd_grant == '0 && vrf_wr_grant == '0));

  // At most one grant per bank and port kind
  vrf_rd_one_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_bank_clash);

  vrf_wr_one_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_bank_clash);

  // Grants only to requesters
  vrf_rd_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (vrf_rd_grant & ~unit_rd_valid) == '0);

  vrf_wr_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (vrf_wr_grant & ~unit_wr_valid) == '0);

  // Oldest tag wins, ties to the lower index
  vrf_rd_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_not_oldest);

  vrf_wr_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_not_oldest);

  // A requested bank is never left unused
  vrf_rd_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_bank_idle);

  vrf_wr_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_bank_idle);

  // Each grant returns exactly one data beat two cycles later
  vrf_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n) vrf_rd_valid == grant_d2_q);

endmodule

bind bv_vrf bv_vrf_chk #(
    .NRD  (NRD),
    .NWR  (NWR),
    .TAG_W(BV_TAG_W)
) u_vrf_chk (.*);
