// Assertions on the load address generator: no read at or past a fault marker
module bv_lsu_ld_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       ld_ar_valid,
    input logic       ag_elem,
    input logic       ld_elem_valid,
    input logic [3:0] ld_elem_entry,
    input logic [3:0] ag_ptr_q,
    input logic [1:0] ag_estate,
    input logic [1:0] ag_slot,
    input logic       ld_r_valid,
    input logic [4:0] ld_r_id,
    input logic       ord_valid
);

  `include "bv_lsu_defs.vh"

elem_read_translated :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_ar_valid && ag_elem |-> ld_elem_valid && ld_elem_entry == ag_ptr_q &&
      ag_estate == LSU_SLOT_OK);
  block_read_translated :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_ar_valid && !ag_elem |-> ag_slot == LSU_SLOT_OK);

  // ARID 0 data belongs to the oldest queued ARID 0 read
  ord_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_r_valid && ld_r_id == LSU_ORD_ID |-> ord_valid);

endmodule

bind bv_lsu_ld bv_lsu_ld_chk u_ld_chk (.*);
