// Assertions on the page queue entries of each op, by access form
module bv_lsu_probe_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        xlt_rst_n,
    input logic        prb_fire,
    input logic        p_elem_q,
    input logic [ 1:0] p_eew_q,
    input logic [63:0] e_addr_q,
    input logic [63:0] e_faddr_q,
    input logic [ 2:0] e_field_q,
    input logic        pageq_push,
    input logic [70:0] pageq_push_data,
    input logic        xlt_req_valid,
    input logic        xlt_req_ready,
    input logic        xlt_rsp_valid,
    input logic        xlt_take
);

  `include "bv_lsu_defs.vh"

  logic       chk_any_q;
  logic [8:0] chk_idx_q;
  logic [2:0] chk_field_q;
  logic [1:0] chk_count_q;
  logic [1:0] chk_xlt_open_q;
  logic [1:0] chk_xlt_own_q;

  wire  [1:0] push_state = pageq_push_data[LSU_PQ_STATE_LSB+:2];
  wire        push_last = pageq_push_data[LSU_PQ_LAST_BIT];
  wire  [8:0] push_idx = pageq_push_data[LSU_PQ_ELEM_LSB+:LSU_ELEM_W];
  wire  [2:0] push_field = pageq_push_data[LSU_PQ_FIELD_LSB+:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_any_q   <= 1'b0;
      chk_idx_q   <= 9'd0;
      chk_field_q <= 3'd0;
      chk_count_q <= 2'd0;
    end else if (prb_fire) begin
      chk_any_q   <= 1'b0;
      chk_count_q <= 2'd0;
    end else if (pageq_push) begin
      chk_any_q   <= 1'b1;
      chk_idx_q   <= push_idx;
      chk_field_q <= push_field;
      if (chk_count_q != 2'd3) chk_count_q <= chk_count_q + 2'd1;
    end
  end

  // Translation requests open at the TLB, and those of them sent since the probe's
  // reset. Answers come in request order, so one is the probe's own only when no
  // older request is open.
  wire xlt_fire = xlt_req_valid && xlt_req_ready;
  wire xlt_own_answer = xlt_rsp_valid && chk_xlt_own_q != 2'd0 && chk_xlt_own_q == chk_xlt_open_q;

  always @(posedge clk or negedge xlt_rst_n) begin
    if (!xlt_rst_n) begin
      chk_xlt_open_q <= 2'd0;
    end else begin
      chk_xlt_open_q <= chk_xlt_open_q + 2'(xlt_fire) - 2'(xlt_rsp_valid);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_xlt_own_q <= 2'd0;
    end else begin
      chk_xlt_own_q <= chk_xlt_own_q + 2'(xlt_fire) - 2'(xlt_own_answer);
    end
  end

  // The probe and the micro-TLB take exactly the answers to the probe's own requests
  xlt_take_own :
  assert property (@(posedge clk) disable iff (!rst_n) xlt_take |-> xlt_own_answer);
  xlt_own_taken :
  assert property (@(posedge clk) disable iff (!rst_n) xlt_own_answer |-> xlt_take);

  // Element forms: elements and their fields in increasing order, ended by a SKIP or
  // STOP entry
  elem_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pageq_push && p_elem_q && push_state == LSU_SLOT_OK && chk_any_q |->
      push_idx > chk_idx_q || (push_idx == chk_idx_q && push_field == chk_field_q + 3'd1));
  elem_fields_from_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      pageq_push && p_elem_q && push_state == LSU_SLOT_OK && (!chk_any_q || push_idx != chk_idx_q)
      |-> push_field == 3'd0);
  elem_ok_not_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      pageq_push && p_elem_q && push_state == LSU_SLOT_OK |-> !push_last);
  elem_end_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      pageq_push && p_elem_q && push_state != LSU_SLOT_OK |-> push_last);

  // The field address register follows the segment address and field
  field_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      e_faddr_q == e_addr_q + (64'(e_field_q) << p_eew_q));

  // Block forms: at most two pages, a stop ends the op
  block_two_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      pageq_push && !p_elem_q |-> chk_count_q < 2'd2 && (chk_count_q == 2'd0 || push_last));
  block_stop_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      pageq_push && !p_elem_q && push_state == LSU_SLOT_STOP |-> push_last);

endmodule

bind bv_lsu_probe bv_lsu_probe_chk u_probe_chk (.*);
