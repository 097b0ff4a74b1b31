// Assertions on the store address generator: no write at or past a fault marker,
// staged element entries only of the op being written
module bv_lsu_st_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        st_aw_valid,
    input logic        aw_elem,
    input logic        es_valid,
    input logic [15:0] op_valid_q,
    input logic [15:0] op_elem_q,
    input logic [15:0] op_gen_q,
    input logic [ 3:0] aw_ptr_q,
    input logic [ 1:0] aw_estate,
    input logic [ 1:0] aw_slot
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

endmodule

bind bv_lsu_st bv_lsu_st_chk u_st_chk (.*);
