// Protocol checks of bv_dot, bound into every instance
module bv_dot_chk #(
    parameter int TAG_W
) (
    input logic clk,
    input logic rst_n,
    input logic seq_dot_valid,
    input logic dot_ready,
    input logic [TAG_W-1:0] seq_alu_tag,
    input logic [2*TAG_W-1:0] dot_rdp_tag,
    input logic [2*64-1:0] seq_rdp_ok,
    input logic [TAG_W-1:0] dot_wrp_tag,
    input logic [63:0] seq_wrp_ok,
    input logic [1:0] dot_rd_valid,
    input logic [1:0] dot_rd_mask_en,
    input logic [2*6-1:0] dot_rd_slice,
    input logic [2*TAG_W-1:0] dot_rd_tag,
    input logic [2*9-1:0] dot_rd_mask_idx,
    input logic [1:0] vrf_rd_grant,
    input logic dot_wr_valid,
    input logic [5:0] dot_wr_slice,
    input logic [TAG_W-1:0] dot_wr_tag,
    input logic [255:0] dot_wr_data,
    input logic [31:0] dot_wr_be,
    input logic vrf_wr_grant,
    input logic dot_rdb_valid,
    input logic dot_wrb_valid,
    input logic dot_cmp_valid,
    input logic [TAG_W-1:0] dot_cmp_tag,
    input logic mat_pop,
    input logic i_fire,
    input logic i_trv,
    input logic [3:0] wb_count
);

  logic [TAG_W-1:0] accepted[$];

  function automatic logic held_tag(logic [TAG_W-1:0] tag);
    foreach (accepted[i]) if (accepted[i] == tag) return 1'b1;
    return 1'b0;
  endfunction

  // Read requests
  for (genvar q = 0; q < 2; q++) begin : g_rd
    wire [5:0] slice = dot_rd_slice[q*6+:6];
    wire [TAG_W-1:0] tag = dot_rd_tag[q*TAG_W+:TAG_W];

    assert property (@(posedge clk) disable iff (!rst_n) dot_rd_valid[q] |->
        dot_rdp_tag[q*TAG_W+:TAG_W] == tag && seq_rdp_ok[q*64+slice])
    else $error("dot: read of slice %0d by tag %0d without permission", slice, tag);

    assert property (@(posedge clk) disable iff (!rst_n)
        dot_rd_valid[q] && !vrf_rd_grant[q] |=> dot_rd_valid[q] && $stable(
        dot_rd_slice[q*6+:6]
    ) && $stable(
        dot_rd_tag[q*TAG_W+:TAG_W]
    ) && $stable(
        dot_rd_mask_en[q]
    ) && $stable(
        dot_rd_mask_idx[q*9+:9]
    ))
    else $error("dot: read request %0d dropped or changed before its grant", q);

    assert property (@(posedge clk) disable iff (!rst_n) !dot_rd_mask_en[q])
    else $error("dot: mask bits requested on port %0d", q);
  end

  // Write requests
  assert property (@(posedge clk) disable iff (!rst_n) dot_wr_valid |->
      dot_wrp_tag == dot_wr_tag && seq_wrp_ok[dot_wr_slice])
  else $error("dot: write of slice %0d by tag %0d without permission", dot_wr_slice, dot_wr_tag);

  assert property (@(posedge clk) disable iff (!rst_n)
      dot_wr_valid && !vrf_wr_grant |=> dot_wr_valid && $stable(
      dot_wr_slice
  ) && $stable(
      dot_wr_tag
  ) && $stable(
      dot_wr_data
  ) && $stable(
      dot_wr_be
  ))
  else $error("dot: write request dropped or changed before its grant");

  assert property (@(posedge clk) disable iff (!rst_n) dot_wr_valid |-> dot_wr_be != 32'd0)
  else $error("dot: write of slice %0d without byte enables", dot_wr_slice);

  // Internal: one consumer of the vs1 queue a cycle, write buffer never past its depth
  assert property (@(posedge clk) disable iff (!rst_n) !(mat_pop && i_fire && !i_trv))
  else $error("dot: matrix load and vfdot4 issue popped the vs1 queue together");

  assert property (@(posedge clk) disable iff (!rst_n) wb_count <= 4'd8)
  else $error("dot: write buffer overflow");

  // A power-on reset reaches the flops at the first clock edge in simulation, because
  // the synchronizer output can start low with no falling edge, so the quiet checks
  // start at the second edge of a reset.
  reg chk_rst_seen_q;
  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) chk_rst_seen_q <= !rst_n;

  // Quiet outputs in reset
  assert property (@(posedge clk) !rst_n && chk_rst_seen_q |-> !dot_ready && dot_rd_valid == 2'd0 && !dot_wr_valid &&
                   !dot_rdb_valid && !dot_wrb_valid && !dot_cmp_valid)
  else $error("dot: output active in reset");

  // One completion per accepted micro-op, in order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted.delete();
    end else begin
      // Permission ports name a tag that the unit holds
      for (int q = 0; q < 2; q++) begin
        if (dot_rd_valid[q] && !held_tag(dot_rd_tag[q*TAG_W+:TAG_W])) begin
          $error("dot: permission port %0d names tag %0d, which has no micro-op", q,
                 dot_rd_tag[q*TAG_W+:TAG_W]);
        end
      end
      if (dot_wr_valid && !held_tag(dot_wr_tag)) begin
        $error("dot: write permission port names tag %0d, which has no micro-op", dot_wr_tag);
      end
      if (dot_cmp_valid) begin
        if (accepted.size() == 0) begin
          $error("dot: completion of tag %0d without a micro-op", dot_cmp_tag);
        end else begin
          if (accepted[0] != dot_cmp_tag) begin
            $error("dot: completion of tag %0d, expected tag %0d", dot_cmp_tag, accepted[0]);
          end
          void'(accepted.pop_front());
        end
      end
      if (seq_dot_valid && dot_ready) begin
        accepted.push_back(seq_alu_tag);
      end
    end
  end

endmodule

bind bv_dot bv_dot_chk #(
    .TAG_W(BV_TAG_W)
) u_dot_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_dot_valid(seq_dot_valid),
    .dot_ready(dot_ready),
    .seq_alu_tag(seq_alu_tag),
    .dot_rdp_tag(dot_rdp_tag),
    .seq_rdp_ok(seq_rdp_ok),
    .dot_wrp_tag(dot_wrp_tag),
    .seq_wrp_ok(seq_wrp_ok),
    .dot_rd_valid(dot_rd_valid),
    .dot_rd_mask_en(dot_rd_mask_en),
    .dot_rd_slice(dot_rd_slice),
    .dot_rd_tag(dot_rd_tag),
    .dot_rd_mask_idx(dot_rd_mask_idx),
    .vrf_rd_grant(vrf_rd_grant),
    .dot_wr_valid(dot_wr_valid),
    .dot_wr_slice(dot_wr_slice),
    .dot_wr_tag(dot_wr_tag),
    .dot_wr_data(dot_wr_data),
    .dot_wr_be(dot_wr_be),
    .vrf_wr_grant(vrf_wr_grant),
    .dot_rdb_valid(dot_rdb_valid),
    .dot_wrb_valid(dot_wrb_valid),
    .dot_cmp_valid(dot_cmp_valid),
    .dot_cmp_tag(dot_cmp_tag),
    .mat_pop(mat_pop),
    .i_fire(i_fire),
    .i_trv(i_trv),
    .wb_count(u_wb.u_wbuf.wb_count)
);
