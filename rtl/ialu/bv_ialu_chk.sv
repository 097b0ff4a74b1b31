// Protocol checks of bv_ialu, bound into every instance
module bv_ialu_chk #(
    parameter int TAG_W
) (
    input logic clk,
    input logic rst_n,
    input logic seq_ialu_valid,
    input logic ialu_ready,
    input logic [TAG_W-1:0] seq_alu_tag,
    input logic [3*TAG_W-1:0] ialu_rdp_tag,
    input logic [3*64-1:0] seq_rdp_ok,
    input logic [TAG_W-1:0] ialu_wrp_tag,
    input logic [63:0] seq_wrp_ok,
    input logic [2:0] ialu_rd_valid,
    input logic [2:0] ialu_rd_mask_en,
    input logic [3*6-1:0] ialu_rd_slice,
    input logic [3*TAG_W-1:0] ialu_rd_tag,
    input logic [3*9-1:0] ialu_rd_mask_idx,
    input logic [2:0] vrf_rd_grant,
    input logic ialu_wr_valid,
    input logic [5:0] ialu_wr_slice,
    input logic [TAG_W-1:0] ialu_wr_tag,
    input logic [255:0] ialu_wr_data,
    input logic [31:0] ialu_wr_be,
    input logic vrf_wr_grant,
    input logic ialu_rdb_valid,
    input logic ialu_wrb_valid,
    input logic ialu_cmp_valid,
    input logic [TAG_W-1:0] ialu_cmp_tag
);

  logic [TAG_W-1:0] accepted[$];

  function automatic logic held_tag(logic [TAG_W-1:0] tag);
    foreach (accepted[i]) if (accepted[i] == tag) return 1'b1;
    return 1'b0;
  endfunction

  // Read requests
  for (genvar q = 0; q < 3; q++) begin : g_rd
    wire [5:0] slice = ialu_rd_slice[q*6+:6];
    wire [TAG_W-1:0] tag = ialu_rd_tag[q*TAG_W+:TAG_W];

    assert property (@(posedge clk) disable iff (!rst_n) ialu_rd_valid[q] |->
        ialu_rdp_tag[q*TAG_W+:TAG_W] == tag && seq_rdp_ok[q*64+slice])
    else $error("ialu: read of slice %0d by tag %0d without permission", slice, tag);

    assert property (@(posedge clk) disable iff (!rst_n)
        ialu_rd_valid[q] && !vrf_rd_grant[q] |=> ialu_rd_valid[q] && $stable(
        ialu_rd_slice[q*6+:6]
    ) && $stable(
        ialu_rd_tag[q*TAG_W+:TAG_W]
    ) && $stable(
        ialu_rd_mask_en[q]
    ) && $stable(
        ialu_rd_mask_idx[q*9+:9]
    ))
    else $error("ialu: read request %0d dropped or changed before its grant", q);
  end

  // Write request
  assert property (@(posedge clk) disable iff (!rst_n) ialu_wr_valid |->
      ialu_wrp_tag == ialu_wr_tag && seq_wrp_ok[ialu_wr_slice])
  else $error("ialu: write of slice %0d by tag %0d without permission", ialu_wr_slice, ialu_wr_tag);

  assert property (@(posedge clk) disable iff (!rst_n)
      ialu_wr_valid && !vrf_wr_grant |=> ialu_wr_valid && $stable(
      ialu_wr_slice
  ) && $stable(
      ialu_wr_tag
  ) && $stable(
      ialu_wr_data
  ) && $stable(
      ialu_wr_be
  ))
  else $error("ialu: write request dropped or changed before its grant");

  // A power-on reset reaches the flops at the first clock edge in simulation, because
  // the synchronizer output can start low with no falling edge, so the quiet checks
  // start at the second edge of a reset.
  reg chk_rst_seen_q;
  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) chk_rst_seen_q <= !rst_n;

  // Quiet outputs in reset
  assert property (@(posedge clk) !rst_n && chk_rst_seen_q |-> !ialu_ready && ialu_rd_valid == 3'd0 &&
                   !ialu_wr_valid && !ialu_rdb_valid && !ialu_wrb_valid && !ialu_cmp_valid)
  else $error("ialu: output active in reset");

  // One completion per accepted micro-op, in order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted.delete();
    end else begin
      // Permission ports name a tag that the unit holds
      for (int q = 0; q < 3; q++) begin
        if (ialu_rd_valid[q] && !held_tag(ialu_rd_tag[q*TAG_W+:TAG_W])) begin
          $error("ialu: permission port %0d names tag %0d, which has no micro-op", q,
                 ialu_rd_tag[q*TAG_W+:TAG_W]);
        end
      end
      if (ialu_wr_valid && !held_tag(ialu_wr_tag)) begin
        $error("ialu: write permission port names tag %0d, which has no micro-op", ialu_wr_tag);
      end
      if (ialu_cmp_valid) begin
        if (accepted.size() == 0) begin
          $error("ialu: completion of tag %0d without a micro-op", ialu_cmp_tag);
        end else begin
          if (accepted[0] != ialu_cmp_tag) begin
            $error("ialu: completion of tag %0d, expected tag %0d", ialu_cmp_tag, accepted[0]);
          end
          void'(accepted.pop_front());
        end
      end
      if (seq_ialu_valid && ialu_ready) begin
        accepted.push_back(seq_alu_tag);
      end
    end
  end

endmodule

bind bv_ialu bv_ialu_chk #(
    .TAG_W(BV_TAG_W)
) u_ialu_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_ialu_valid(seq_ialu_valid),
    .ialu_ready(ialu_ready),
    .seq_alu_tag(seq_alu_tag),
    .ialu_rdp_tag(ialu_rdp_tag),
    .seq_rdp_ok(seq_rdp_ok),
    .ialu_wrp_tag(ialu_wrp_tag),
    .seq_wrp_ok(seq_wrp_ok),
    .ialu_rd_valid(ialu_rd_valid),
    .ialu_rd_mask_en(ialu_rd_mask_en),
    .ialu_rd_slice(ialu_rd_slice),
    .ialu_rd_tag(ialu_rd_tag),
    .ialu_rd_mask_idx(ialu_rd_mask_idx),
    .vrf_rd_grant(vrf_rd_grant),
    .ialu_wr_valid(ialu_wr_valid),
    .ialu_wr_slice(ialu_wr_slice),
    .ialu_wr_tag(ialu_wr_tag),
    .ialu_wr_data(ialu_wr_data),
    .ialu_wr_be(ialu_wr_be),
    .vrf_wr_grant(vrf_wr_grant),
    .ialu_rdb_valid(ialu_rdb_valid),
    .ialu_wrb_valid(ialu_wrb_valid),
    .ialu_cmp_valid(ialu_cmp_valid),
    .ialu_cmp_tag(ialu_cmp_tag)
);
