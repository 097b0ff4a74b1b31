// Core TLB model on the translation port, with fault injection
module bv_tb_tlb
  import bv_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        axi_rst_n,
    input  logic        xlt_req_valid,
    output logic        xlt_req_ready,
    input  logic [51:0] xlt_req_vpn,
    input  logic        xlt_req_store,
    output logic        xlt_rsp_valid,
    output logic [43:0] xlt_rsp_ppn,
    output logic [ 1:0] xlt_rsp_fault
);

  // Walks in request order. The unit sends one request at a time, but a second one is
  // still answered in order after the first, as a real TLB would.
  typedef struct {
    longint unsigned due;
    logic [43:0] ppn;
    logic [1:0] fault;
  } walk_t;
  walk_t walks[$];
  longint unsigned request_vpn;
  logic hold_q;
  logic [51:0] vpn_q;
  logic store_q;
  int unsigned requests;
  int unsigned answers;

  // Walk in progress while rst_n alone was low, and the answers of such walks
  bit walk_across_reset;
  int unsigned answers_across_reset;

  // Edges since the last one that sampled rst_n low
  int unsigned unit_reset_age = 3;

  // The TLB belongs to the core. It is reset only at an edge that samples both resets
  // low, and a walk goes on through a reset of the unit alone and is answered after it.
  always @(posedge clk) begin
    if (!rst_n) unit_reset_age = 0;
    else if (unit_reset_age < 3) unit_reset_age++;

    if (!rst_n && !axi_rst_n) begin
      walks.delete();
      walk_across_reset = 0;
      xlt_req_ready <= 1'b0;
      xlt_rsp_valid <= 1'b0;
      xlt_rsp_ppn <= '0;
      xlt_rsp_fault <= '0;
      hold_q <= 1'b0;
    end else begin
      // The unit's reset withdraws a request not yet taken, at the latest at the second
      // edge that samples rst_n low, which the third edge after a short pulse sees
      if (hold_q && unit_reset_age > 2 &&
          (!xlt_req_valid || xlt_req_vpn != vpn_q || xlt_req_store != store_q))
        tb_error("xlt: request changed before it was taken");
      hold_q  <= xlt_req_valid && !xlt_req_ready;
      vpn_q   <= xlt_req_vpn;
      store_q <= xlt_req_store;

      if (!rst_n && walks.size() != 0) walk_across_reset = 1;
      xlt_rsp_valid <= 1'b0;
      if (xlt_req_valid && xlt_req_ready) begin
        automatic longint unsigned vpn = xlt_req_vpn;
        automatic walk_t walk;
        int unsigned fault;
        if (walks.size() != 0) tb_error("xlt: second request before the answer to the first");
        fault = table_fault(vpn, xlt_req_store);
        if (xlt_req_store) last_answer_store[vpn] = fault;
        else last_answer_load[vpn] = fault;
        if (fault == 0 && flip_after_answer.exists(vpn)) begin
          if (xlt_req_store) fault_store[vpn] = 1;
          else fault_load[vpn] = 1;
        end
        walk.ppn   = 44'(vpn_to_ppn(vpn));
        walk.fault = 2'(fault);
        walk.due   = cycle + $urandom_range(xlt_lat_min, xlt_lat_max) - 1;
        walks.push_back(walk);
        request_vpn = vpn;
        requests++;
      end
      if (walks.size() != 0 && cycle >= walks[0].due) begin
        automatic walk_t head = walks.pop_front();
        xlt_rsp_valid <= 1'b1;
        xlt_rsp_ppn   <= head.ppn;
        xlt_rsp_fault <= head.fault;
        answers++;
        if (walk_across_reset) answers_across_reset++;
        walk_across_reset = 0;
      end
      xlt_req_ready <= chance(xlt_ready_pct);
    end
  end

endmodule
