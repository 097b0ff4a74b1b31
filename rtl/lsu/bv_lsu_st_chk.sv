// Assertions on the store address generator: no write at or past a fault marker
module bv_lsu_st_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       st_aw_valid,
    input logic       aw_elem,
    input logic       st_elem_valid,
    input logic [2:0] st_elem_entry,
    input logic [2:0] aw_ptr_q,
    input logic [1:0] aw_estate,
    input logic [1:0] aw_slot
);

  `include "bv_lsu_defs.vh"

elem_write_translated :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_aw_valid && aw_elem |-> st_elem_valid && st_elem_entry == aw_ptr_q &&
      aw_estate == LSU_SLOT_OK);
  block_write_translated :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_aw_valid && !aw_elem |-> aw_slot == LSU_SLOT_OK);

endmodule

bind bv_lsu_st bv_lsu_st_chk u_st_chk (.*);
