// Assertions on the store address generator: no write at or past a fault marker,
// staged element entries only of the op being written, no beat of a burst lost at a bus reset
module bv_lsu_st_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       st_aw_valid,
    input logic       aw_elem,
    input logic       es_valid,
    input logic [7:0] op_valid_q,
    input logic [7:0] op_elem_q,
    input logic [7:0] op_gen_q,
    input logic [2:0] aw_ptr_q,
    input logic [1:0] aw_estate,
    input logic [1:0] aw_slot,
    input logic       aw_push,
    input logic       w_burst_done,
    input logic       st_w_valid,
    input logic       st_bus_lost,
    input logic [4:0] burst_count,
    input logic [15:0] wr_valid_q
);

  `include "bv_lsu_defs.vh"

elem_write_translated :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_aw_valid && aw_elem |-> es_valid && aw_estate == LSU_SLOT_OK);
  elem_stage_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      es_valid |-> op_valid_q[aw_ptr_q] && op_elem_q[aw_ptr_q] && !op_gen_q[aw_ptr_q]);
  block_write_translated :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_aw_valid && !aw_elem |-> aw_slot == LSU_SLOT_OK);

  // Every queued burst carries the number of the bus reset period it was queued in,
  // and write data goes out only for a burst of the current one
  int unsigned epoch_q;
  int unsigned burst_epoch_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q = 0;
      burst_epoch_q.delete();
    end else begin
      burst_shadow_count : assert (burst_epoch_q.size() == int'(burst_count));
      if (st_w_valid) begin
        no_beat_of_lost_burst : assert (burst_epoch_q.size() != 0 && burst_epoch_q[0] == epoch_q);
      end
      if (w_burst_done && burst_epoch_q.size() != 0) void'(burst_epoch_q.pop_front());
      if (st_bus_lost) epoch_q = epoch_q + 1;
      if (aw_push) burst_epoch_q.push_back(epoch_q);
    end
  end

  lost_writes_retired :
  assert property (@(posedge clk) disable iff (!rst_n) st_bus_lost |=> wr_valid_q == 16'd0);

endmodule

bind bv_lsu_st bv_lsu_st_chk u_st_chk (.*);
