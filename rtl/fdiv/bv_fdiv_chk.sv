// Protocol checks of bv_fdiv, bound into every instance
module bv_fdiv_chk (
    input logic clk,
    input logic rst_n,
    input logic seq_fdiv_valid,
    input logic fdiv_ready,
    input logic [3:0] seq_alu_tag,
    input logic [16*64-1:0] seq_rd_ok,
    input logic [16*64-1:0] seq_wr_ok,
    input logic [1:0] fdiv_rd_valid,
    input logic [1:0] fdiv_rd_mask_en,
    input logic [2*6-1:0] fdiv_rd_slice,
    input logic [2*4-1:0] fdiv_rd_tag,
    input logic [2*9-1:0] fdiv_rd_mask_idx,
    input logic [1:0] vrf_rd_grant,
    input logic fdiv_wr_valid,
    input logic [5:0] fdiv_wr_slice,
    input logic [3:0] fdiv_wr_tag,
    input logic [255:0] fdiv_wr_data,
    input logic [31:0] fdiv_wr_be,
    input logic vrf_wr_grant,
    input logic fdiv_rdb_valid,
    input logic fdiv_wrb_valid,
    input logic fdiv_cmp_valid,
    input logic [3:0] fdiv_cmp_tag
);

  logic [3:0] accepted[$];

  // Read requests
  for (genvar q = 0; q < 2; q++) begin : g_rd
    wire [5:0] slice = fdiv_rd_slice[q*6+:6];
    wire [3:0] tag = fdiv_rd_tag[q*4+:4];

    assert property (@(posedge clk) disable iff (!rst_n) fdiv_rd_valid[q] |-> seq_rd_ok[{
      tag, slice
    }])
    else $error("fdiv: read of slice %0d by tag %0d without permission", slice, tag);

    assert property (@(posedge clk) disable iff (!rst_n)
        fdiv_rd_valid[q] && !vrf_rd_grant[q] |=> fdiv_rd_valid[q] && $stable(
        fdiv_rd_slice[q*6+:6]
    ) && $stable(
        fdiv_rd_tag[q*4+:4]
    ) && $stable(
        fdiv_rd_mask_en[q]
    ) && $stable(
        fdiv_rd_mask_idx[q*9+:9]
    ))
    else $error("fdiv: read request %0d dropped or changed before its grant", q);
  end

  // Write requests
  assert property (@(posedge clk) disable iff (!rst_n) fdiv_wr_valid |-> seq_wr_ok[{
    fdiv_wr_tag, fdiv_wr_slice
  }])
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

bind bv_fdiv bv_fdiv_chk u_fdiv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_fdiv_valid(seq_fdiv_valid),
    .fdiv_ready(fdiv_ready),
    .seq_alu_tag(seq_alu_tag),
    .seq_rd_ok(seq_rd_ok),
    .seq_wr_ok(seq_wr_ok),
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
