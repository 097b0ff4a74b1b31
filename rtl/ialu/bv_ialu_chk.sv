// Protocol checks of bv_ialu, bound into every instance
module bv_ialu_chk (
    input logic clk,
    input logic rst_n,
    input logic seq_ialu_valid,
    input logic ialu_ready,
    input logic [3:0] seq_alu_tag,
    input logic [16*64-1:0] seq_rd_ok,
    input logic [16*64-1:0] seq_wr_ok,
    input logic [2:0] ialu_rd_valid,
    input logic [2:0] ialu_rd_mask_en,
    input logic [3*6-1:0] ialu_rd_slice,
    input logic [3*4-1:0] ialu_rd_tag,
    input logic [3*9-1:0] ialu_rd_mask_idx,
    input logic [2:0] vrf_rd_grant,
    input logic ialu_wr_valid,
    input logic [5:0] ialu_wr_slice,
    input logic [3:0] ialu_wr_tag,
    input logic [255:0] ialu_wr_data,
    input logic [31:0] ialu_wr_be,
    input logic vrf_wr_grant,
    input logic ialu_rdb_valid,
    input logic ialu_wrb_valid,
    input logic ialu_cmp_valid,
    input logic [3:0] ialu_cmp_tag
);

  logic [3:0] accepted[$];

  // Read requests
  for (genvar q = 0; q < 3; q++) begin : g_rd
    wire [5:0] slice = ialu_rd_slice[q*6+:6];
    wire [3:0] tag = ialu_rd_tag[q*4+:4];

    assert property (@(posedge clk) disable iff (!rst_n) ialu_rd_valid[q] |-> seq_rd_ok[{
      tag, slice
    }])
    else $error("ialu: read of slice %0d by tag %0d without permission", slice, tag);

    assert property (@(posedge clk) disable iff (!rst_n)
        ialu_rd_valid[q] && !vrf_rd_grant[q] |=> ialu_rd_valid[q] && $stable(
        ialu_rd_slice[q*6+:6]
    ) && $stable(
        ialu_rd_tag[q*4+:4]
    ) && $stable(
        ialu_rd_mask_en[q]
    ) && $stable(
        ialu_rd_mask_idx[q*9+:9]
    ))
    else $error("ialu: read request %0d dropped or changed before its grant", q);
  end

  // Write request
  assert property (@(posedge clk) disable iff (!rst_n) ialu_wr_valid |-> seq_wr_ok[{
    ialu_wr_tag, ialu_wr_slice
  }])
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

bind bv_ialu bv_ialu_chk u_ialu_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_ialu_valid(seq_ialu_valid),
    .ialu_ready(ialu_ready),
    .seq_alu_tag(seq_alu_tag),
    .seq_rd_ok(seq_rd_ok),
    .seq_wr_ok(seq_wr_ok),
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
