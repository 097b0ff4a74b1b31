// Protocol checks of bv_fma, bound into every instance
module bv_fma_chk #(
    parameter int TAG_W
) (
    input logic clk,
    input logic rst_n,
    input logic seq_fma_valid,
    input logic fma_ready,
    input logic [TAG_W-1:0] seq_alu_tag,
    input logic [3*TAG_W-1:0] fma_rdp_tag,
    input logic [3*64-1:0] seq_rdp_ok,
    input logic [TAG_W-1:0] fma_wrp_tag,
    input logic [63:0] seq_wrp_ok,
    input logic [2:0] fma_rd_valid,
    input logic [2:0] fma_rd_mask_en,
    input logic [3*6-1:0] fma_rd_slice,
    input logic [3*TAG_W-1:0] fma_rd_tag,
    input logic [3*9-1:0] fma_rd_mask_idx,
    input logic [2:0] vrf_rd_grant,
    input logic fma_wr_valid,
    input logic [5:0] fma_wr_slice,
    input logic [TAG_W-1:0] fma_wr_tag,
    input logic [255:0] fma_wr_data,
    input logic [31:0] fma_wr_be,
    input logic vrf_wr_grant,
    input logic fma_rdb_valid,
    input logic fma_wrb_valid,
    input logic fma_cmp_valid,
    input logic [TAG_W-1:0] fma_cmp_tag,
    input logic [23:0] dec_ctl
);

  logic [TAG_W-1:0] accepted[$];

  function automatic logic held_tag(logic [TAG_W-1:0] tag);
    foreach (accepted[i]) if (accepted[i] == tag) return 1'b1;
    return 1'b0;
  endfunction

  // Read requests
  for (genvar q = 0; q < 3; q++) begin : g_rd
    wire [5:0] slice = fma_rd_slice[q*6+:6];
    wire [TAG_W-1:0] tag = fma_rd_tag[q*TAG_W+:TAG_W];

    assert property (@(posedge clk) disable iff (!rst_n) fma_rd_valid[q] |->
        fma_rdp_tag[q*TAG_W+:TAG_W] == tag && seq_rdp_ok[q*64+slice])
    else $error("fma: read of slice %0d by tag %0d without permission", slice, tag);

    assert property (@(posedge clk) disable iff (!rst_n)
        fma_rd_valid[q] && !vrf_rd_grant[q] |=> fma_rd_valid[q] && $stable(
        fma_rd_slice[q*6+:6]
    ) && $stable(
        fma_rd_tag[q*TAG_W+:TAG_W]
    ) && $stable(
        fma_rd_mask_en[q]
    ) && $stable(
        fma_rd_mask_idx[q*9+:9]
    ))
    else $error("fma: read request %0d dropped or changed before its grant", q);
  end

  // Write requests
  assert property (@(posedge clk) disable iff (!rst_n) fma_wr_valid |->
      fma_wrp_tag == fma_wr_tag && seq_wrp_ok[fma_wr_slice])
  else $error("fma: write of slice %0d by tag %0d without permission", fma_wr_slice, fma_wr_tag);

  assert property (@(posedge clk) disable iff (!rst_n)
      fma_wr_valid && !vrf_wr_grant |=> fma_wr_valid && $stable(
      fma_wr_slice
  ) && $stable(
      fma_wr_tag
  ) && $stable(
      fma_wr_data
  ) && $stable(
      fma_wr_be
  ))
  else $error("fma: write request dropped or changed before its grant");

  // A power-on reset reaches the flops at the first clock edge in simulation, because
  // the synchronizer output can start low with no falling edge, so the quiet checks
  // start at the second edge of a reset.
  reg chk_rst_seen_q;
  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) chk_rst_seen_q <= !rst_n;

  // Quiet outputs in reset
  assert property (@(posedge clk) !rst_n && chk_rst_seen_q |-> !fma_ready && fma_rd_valid == 3'd0 && !fma_wr_valid &&
                   !fma_rdb_valid && !fma_wrb_valid && !fma_cmp_valid)
  else $error("fma: output active in reset");

  // A subnormal addend narrower than the result can have its leading one below the
  // product, which the slot alignment does not allow for. The addend is therefore in the
  // result format, or in the format of a product that is multiplied by one.
  wire ctl_fused = dec_ctl[2:0] == 3'd0 && dec_ctl[16] && dec_ctl[17];
  wire ctl_addend_ok = dec_ctl[9:8] == dec_ctl[11:10] || (dec_ctl[18] && dec_ctl[9:8] == dec_ctl[7:6]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_fma_valid && fma_ready && ctl_fused |-> ctl_addend_ok)
  else $error("fma: addend narrower than the result");

  // One completion per accepted micro-op, in order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted.delete();
    end else begin
      // Permission ports name a tag that the unit holds
      for (int q = 0; q < 3; q++) begin
        if (fma_rd_valid[q] && !held_tag(fma_rd_tag[q*TAG_W+:TAG_W])) begin
          $error("fma: permission port %0d names tag %0d, which has no micro-op", q,
                 fma_rd_tag[q*TAG_W+:TAG_W]);
        end
      end
      if (fma_wr_valid && !held_tag(fma_wr_tag)) begin
        $error("fma: write permission port names tag %0d, which has no micro-op", fma_wr_tag);
      end
      if (fma_cmp_valid) begin
        if (accepted.size() == 0) begin
          $error("fma: completion of tag %0d without a micro-op", fma_cmp_tag);
        end else begin
          if (accepted[0] != fma_cmp_tag) begin
            $error("fma: completion of tag %0d, expected tag %0d", fma_cmp_tag, accepted[0]);
          end
          void'(accepted.pop_front());
        end
      end
      if (seq_fma_valid && fma_ready) begin
        accepted.push_back(seq_alu_tag);
      end
    end
  end

endmodule

bind bv_fma bv_fma_chk #(
    .TAG_W(BV_TAG_W)
) u_fma_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_fma_valid(seq_fma_valid),
    .fma_ready(fma_ready),
    .seq_alu_tag(seq_alu_tag),
    .fma_rdp_tag(fma_rdp_tag),
    .seq_rdp_ok(seq_rdp_ok),
    .fma_wrp_tag(fma_wrp_tag),
    .seq_wrp_ok(seq_wrp_ok),
    .fma_rd_valid(fma_rd_valid),
    .fma_rd_mask_en(fma_rd_mask_en),
    .fma_rd_slice(fma_rd_slice),
    .fma_rd_tag(fma_rd_tag),
    .fma_rd_mask_idx(fma_rd_mask_idx),
    .vrf_rd_grant(vrf_rd_grant),
    .fma_wr_valid(fma_wr_valid),
    .fma_wr_slice(fma_wr_slice),
    .fma_wr_tag(fma_wr_tag),
    .fma_wr_data(fma_wr_data),
    .fma_wr_be(fma_wr_be),
    .vrf_wr_grant(vrf_wr_grant),
    .fma_rdb_valid(fma_rdb_valid),
    .fma_wrb_valid(fma_wrb_valid),
    .fma_cmp_valid(fma_cmp_valid),
    .fma_cmp_tag(fma_cmp_tag),
    .dec_ctl(dec_ctl)
);
