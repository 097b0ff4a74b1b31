// Protocol checks of bv_imul, bound into every instance
module bv_imul_chk #(
    parameter int TAG_W
) (
    input logic clk,
    input logic rst_n,
    input logic seq_imul_valid,
    input logic imul_ready,
    input logic [TAG_W-1:0] seq_alu_tag,
    input logic [3*TAG_W-1:0] imul_rdp_tag,
    input logic [3*64-1:0] seq_rdp_ok,
    input logic [TAG_W-1:0] imul_wrp_tag,
    input logic [63:0] seq_wrp_ok,
    input logic [2:0] imul_rd_valid,
    input logic [2:0] imul_rd_mask_en,
    input logic [3*6-1:0] imul_rd_slice,
    input logic [3*TAG_W-1:0] imul_rd_tag,
    input logic [3*9-1:0] imul_rd_mask_idx,
    input logic [2:0] vrf_rd_grant,
    input logic imul_wr_valid,
    input logic [5:0] imul_wr_slice,
    input logic [TAG_W-1:0] imul_wr_tag,
    input logic [255:0] imul_wr_data,
    input logic [31:0] imul_wr_be,
    input logic vrf_wr_grant,
    input logic imul_rdb_valid,
    input logic imul_wrb_valid,
    input logic imul_cmp_valid,
    input logic [TAG_W-1:0] imul_cmp_tag
);

  logic [TAG_W-1:0] accepted[$];

  function automatic logic held_tag(logic [TAG_W-1:0] tag);
    foreach (accepted[i]) if (accepted[i] == tag) return 1'b1;
    return 1'b0;
  endfunction

  // Read requests
  for (genvar q = 0; q < 3; q++) begin : g_rd
    wire [5:0] slice = imul_rd_slice[q*6+:6];
    wire [TAG_W-1:0] tag = imul_rd_tag[q*TAG_W+:TAG_W];

    assert property (@(posedge clk) disable iff (!rst_n) imul_rd_valid[q] |->
        imul_rdp_tag[q*TAG_W+:TAG_W] == tag && seq_rdp_ok[q*64+slice])
    else $error("imul: read of slice %0d by tag %0d without permission", slice, tag);

    assert property (@(posedge clk) disable iff (!rst_n)
        imul_rd_valid[q] && !vrf_rd_grant[q] |=> imul_rd_valid[q] && $stable(
        imul_rd_slice[q*6+:6]
    ) && $stable(
        imul_rd_tag[q*TAG_W+:TAG_W]
    ) && $stable(
        imul_rd_mask_en[q]
    ) && $stable(
        imul_rd_mask_idx[q*9+:9]
    ))
    else $error("imul: read request %0d dropped or changed before its grant", q);
  end

  // Write request
  assert property (@(posedge clk) disable iff (!rst_n) imul_wr_valid |->
      imul_wrp_tag == imul_wr_tag && seq_wrp_ok[imul_wr_slice])
  else $error("imul: write of slice %0d by tag %0d without permission", imul_wr_slice, imul_wr_tag);

  assert property (@(posedge clk) disable iff (!rst_n)
      imul_wr_valid && !vrf_wr_grant |=> imul_wr_valid && $stable(
      imul_wr_slice
  ) && $stable(
      imul_wr_tag
  ) && $stable(
      imul_wr_data
  ) && $stable(
      imul_wr_be
  ))
  else $error("imul: write request dropped or changed before its grant");

  // A power-on reset can reach the flops only at the first clock edge in
  // simulation, so the quiet checks start at the second edge of a reset.
  reg chk_rst_seen_q;
  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) chk_rst_seen_q <= !rst_n;

  // Quiet outputs in reset
  assert property (@(posedge clk) !rst_n && chk_rst_seen_q |-> !imul_ready &&
                   imul_rd_valid == 3'd0 && !imul_wr_valid && !imul_rdb_valid &&
                   !imul_wrb_valid && !imul_cmp_valid)
  else $error("imul: output active in reset");

  // One completion per accepted micro-op, in order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted.delete();
    end else begin
      // Permission ports name a tag that the unit holds
      for (int q = 0; q < 3; q++) begin
        if (imul_rd_valid[q] && !held_tag(imul_rd_tag[q*TAG_W+:TAG_W])) begin
          $error("imul: permission port %0d names tag %0d, which has no micro-op", q,
                 imul_rd_tag[q*TAG_W+:TAG_W]);
        end
      end
      if (imul_wr_valid && !held_tag(imul_wr_tag)) begin
        $error("imul: write permission port names tag %0d, which has no micro-op", imul_wr_tag);
      end
      if (imul_cmp_valid) begin
        if (accepted.size() == 0) begin
          $error("imul: completion of tag %0d without a micro-op", imul_cmp_tag);
        end else begin
          if (accepted[0] != imul_cmp_tag) begin
            $error("imul: completion of tag %0d, expected tag %0d", imul_cmp_tag, accepted[0]);
          end
          void'(accepted.pop_front());
        end
      end
      if (seq_imul_valid && imul_ready) begin
        accepted.push_back(seq_alu_tag);
      end
    end
  end

endmodule

bind bv_imul bv_imul_chk #(
    .TAG_W(BV_TAG_W)
) u_imul_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_imul_valid(seq_imul_valid),
    .imul_ready(imul_ready),
    .seq_alu_tag(seq_alu_tag),
    .imul_rdp_tag(imul_rdp_tag),
    .seq_rdp_ok(seq_rdp_ok),
    .imul_wrp_tag(imul_wrp_tag),
    .seq_wrp_ok(seq_wrp_ok),
    .imul_rd_valid(imul_rd_valid),
    .imul_rd_mask_en(imul_rd_mask_en),
    .imul_rd_slice(imul_rd_slice),
    .imul_rd_tag(imul_rd_tag),
    .imul_rd_mask_idx(imul_rd_mask_idx),
    .vrf_rd_grant(vrf_rd_grant),
    .imul_wr_valid(imul_wr_valid),
    .imul_wr_slice(imul_wr_slice),
    .imul_wr_tag(imul_wr_tag),
    .imul_wr_data(imul_wr_data),
    .imul_wr_be(imul_wr_be),
    .vrf_wr_grant(vrf_wr_grant),
    .imul_rdb_valid(imul_rdb_valid),
    .imul_wrb_valid(imul_wrb_valid),
    .imul_cmp_valid(imul_cmp_valid),
    .imul_cmp_tag(imul_cmp_tag)
);
