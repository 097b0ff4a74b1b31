// Assertions on the load reorder buffer: entries allocated and released in order,
// read data only for allocated reads, no beat beyond the burst, nothing owed after an abort
module bv_lsu_lrb_chk #(
    parameter int ENTRIES = 32,
    parameter int ID_W = 5,
    parameter int BEAT_W = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               lrb_alloc_valid,
    input logic               lrb_alloc_ready,
    input logic               lrb_fill_valid,
    input logic [   ID_W-1:0] lrb_fill_id,
    input logic               lrb_abort,
    input logic [ENTRIES-1:0] lrb_valid_q,
    input logic [ENTRIES-1:0] lrb_null_q,
    input logic [   BEAT_W:0] lrb_count_q    [ENTRIES],
    input logic [ BEAT_W-1:0] lrb_beats_m1_q [ENTRIES],
    input logic [   ID_W-1:0] lrb_head_q,
    input logic [   ID_W-1:0] lrb_tail_q
);

  logic in_order;
  logic owed;
  int   used;

  always_comb begin
    owed = 1'b0;
    for (int k = 0; k < ENTRIES; k++)
    if (lrb_valid_q[k] && lrb_count_q[k] != {1'b0, lrb_beats_m1_q[k]} + 1'b1) owed = 1'b1;
  end

  always_comb begin
    used = $countones(lrb_valid_q);
    in_order = 1'b1;
    for (int k = 0; k < ENTRIES; k++)
    if (lrb_valid_q[(int'(lrb_head_q)+k)%ENTRIES] != (k < used)) in_order = 1'b0;
    if (used != ENTRIES && (int'(lrb_head_q) + used) % ENTRIES != int'(lrb_tail_q)) in_order = 1'b0;
  end

  alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) lrb_alloc_valid |-> lrb_alloc_ready);
  entries_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) in_order);
  fill_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrb_fill_valid |-> lrb_valid_q[lrb_fill_id] && !lrb_null_q[lrb_fill_id] &&
      lrb_count_q[lrb_fill_id] <= {1'b0, lrb_beats_m1_q[lrb_fill_id]});

  // Abort: alone in its cycle, and no entry is owed data after it
  abort_without_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrb_abort |-> !lrb_fill_valid);
  nothing_owed_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) lrb_abort |=> !owed);

endmodule

bind bv_lsu_lrb bv_lsu_lrb_chk #(
    .ENTRIES(ENTRIES),
    .ID_W   (ID_W),
    .BEAT_W (BEAT_W)
) u_lrb_chk (.*);
