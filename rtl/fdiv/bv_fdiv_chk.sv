// Protocol checks of bv_fdiv, bound into every instance
module bv_fdiv_chk #(
    parameter int TAG_W
) (
    input logic clk,
    input logic rst_n,
    input logic seq_fdiv_valid,
    input logic fdiv_ready,
    input logic [TAG_W-1:0] seq_alu_tag,
    input logic [2*TAG_W-1:0] fdiv_rdp_tag,
    input logic [2*64-1:0] seq_rdp_ok,
    input logic [TAG_W-1:0] fdiv_wrp_tag,
    input logic [63:0] seq_wrp_ok,
    input logic [1:0] fdiv_rd_valid,
    input logic [1:0] fdiv_rd_mask_en,
    input logic [2*6-1:0] fdiv_rd_slice,
    input logic [2*TAG_W-1:0] fdiv_rd_tag,
    input logic [2*9-1:0] fdiv_rd_mask_idx,
    input logic [1:0] vrf_rd_grant,
    input logic fdiv_wr_valid,
    input logic [5:0] fdiv_wr_slice,
    input logic [TAG_W-1:0] fdiv_wr_tag,
    input logic [255:0] fdiv_wr_data,
    input logic [31:0] fdiv_wr_be,
    input logic vrf_wr_grant,
    input logic fdiv_rdb_valid,
    input logic fdiv_wrb_valid,
    input logic fdiv_cmp_valid,
    input logic [TAG_W-1:0] fdiv_cmp_tag
);

  logic [TAG_W-1:0] accepted[$];

  function automatic logic held_tag(logic [TAG_W-1:0] tag);
    foreach (accepted[i]) if (accepted[i] == tag) return 1'b1;
    return 1'b0;
  endfunction

  // Read requests
  for (genvar q = 0; q < 2; q++) begin : g_rd
    wire [5:0] slice = fdiv_rd_slice[q*6+:6];
    wire [TAG_W-1:0] tag = fdiv_rd_tag[q*TAG_W+:TAG_W];

    assert property (@(posedge clk) disable iff (!rst_n) fdiv_rd_valid[q] |->
        fdiv_rdp_tag[q*TAG_W+:TAG_W] == tag && seq_rdp_ok[q*64+slice])
    else $error("fdiv: read of slice %0d by tag %0d without permission", slice, tag);

    assert property (@(posedge clk) disable iff (!rst_n)
        fdiv_rd_valid[q] && !vrf_rd_grant[q] |=> fdiv_rd_valid[q] && $stable(
        fdiv_rd_slice[q*6+:6]
    ) && $stable(
        fdiv_rd_tag[q*TAG_W+:TAG_W]
    ) && $stable(
        fdiv_rd_mask_en[q]
    ) && $stable(
        fdiv_rd_mask_idx[q*9+:9]
    ))
    else $error("fdiv: read request %0d dropped or changed before its grant", q);
  end

  // Write requests
  assert property (@(posedge clk) disable iff (!rst_n) fdiv_wr_valid |->
      fdiv_wrp_tag == fdiv_wr_tag && seq_wrp_ok[fdiv_wr_slice])
  else $error("fdiv: write of slice %0d by tag %0d without permission", fdiv_wr_slice, fdiv_wr_tag);

  assert property (@(posedge clk) disable iff (!rst_n)
      fdiv_wr_valid && !vrf_wr_grant |=> fdiv_wr_valid && $stable(
      fdiv_wr_slice
  ) && $stable(
      fdiv_wr_tag
  ) && $stable(
      fdiv_wr_data
  ) && $stable(
      fdiv_wr_be
  ))
  else $error("fdiv: write request dropped or changed before its grant");

  // A power-on reset reaches the flops at the first clock edge in simulation, because
  // the synchronizer output can start low with no falling edge, so the quiet checks
  // start at the second edge of a reset.
  reg chk_rst_seen_q;
  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) chk_rst_seen_q <= !rst_n;

  // Quiet outputs in reset
  assert property (@(posedge clk) !rst_n && chk_rst_seen_q |-> !fdiv_ready && fdiv_rd_valid == 2'd0 && !fdiv_wr_valid &&
                   !fdiv_rdb_valid && !fdiv_wrb_valid && !fdiv_cmp_valid)
  else $error("fdiv: output active in reset");

  // One completion per accepted micro-op, in order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted.delete();
    end else begin
      // Permission ports name a tag that the unit holds
      for (int q = 0; q < 2; q++) begin
        if (fdiv_rd_valid[q] && !held_tag(fdiv_rd_tag[q*TAG_W+:TAG_W])) begin
          $error("fdiv: permission port %0d names tag %0d, which has no micro-op", q,
                 fdiv_rd_tag[q*TAG_W+:TAG_W]);
        end
      end
      if (fdiv_wr_valid && !held_tag(fdiv_wr_tag)) begin
        $error("fdiv: write permission port names tag %0d, which has no micro-op", fdiv_wr_tag);
      end
      if (fdiv_cmp_valid) begin
        if (accepted.size() == 0) begin
          $error("fdiv: completion of tag %0d without a micro-op", fdiv_cmp_tag);
        end else begin
          if (accepted[0] != fdiv_cmp_tag) begin
            $error("fdiv: completion of tag %0d, expected tag %0d", fdiv_cmp_tag, accepted[0]);
          end
          void'(accepted.pop_front());
        end
      end
      if (seq_fdiv_valid && fdiv_ready) begin
        accepted.push_back(seq_alu_tag);
      end
    end
  end

endmodule

bind bv_fdiv bv_fdiv_chk #(
    .TAG_W(BV_TAG_W)
) u_fdiv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_fdiv_valid(seq_fdiv_valid),
    .fdiv_ready(fdiv_ready),
    .seq_alu_tag(seq_alu_tag),
    .fdiv_rdp_tag(fdiv_rdp_tag),
    .seq_rdp_ok(seq_rdp_ok),
    .fdiv_wrp_tag(fdiv_wrp_tag),
    .seq_wrp_ok(seq_wrp_ok),
    .fdiv_rd_valid(fdiv_rd_valid),
    .fdiv_rd_mask_en(fdiv_rd_mask_en),
    .fdiv_rd_slice(fdiv_rd_slice),
    .fdiv_rd_tag(fdiv_rd_tag),
    .fdiv_rd_mask_idx(fdiv_rd_mask_idx),
    .vrf_rd_grant(vrf_rd_grant),
    .fdiv_wr_valid(fdiv_wr_valid),
    .fdiv_wr_slice(fdiv_wr_slice),
    .fdiv_wr_tag(fdiv_wr_tag),
    .fdiv_wr_data(fdiv_wr_data),
    .fdiv_wr_be(fdiv_wr_be),
    .vrf_wr_grant(vrf_wr_grant),
    .fdiv_rdb_valid(fdiv_rdb_valid),
    .fdiv_wrb_valid(fdiv_wrb_valid),
    .fdiv_cmp_valid(fdiv_cmp_valid),
    .fdiv_cmp_tag(fdiv_cmp_tag)
);
