// Core TLB model on the translation port, with fault injection
module bv_tb_tlb
  import bv_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        xlt_req_valid,
    output logic        xlt_req_ready,
    input  logic [51:0] xlt_req_vpn,
    input  logic        xlt_req_store,
    output logic        xlt_rsp_valid,
    output logic [43:0] xlt_rsp_ppn,
    output logic [ 1:0] xlt_rsp_fault
);

  bit pending;
  longint unsigned answer_cycle;
  logic [43:0] answer_ppn;
  logic [1:0] answer_fault;
  logic hold_q;
  logic [51:0] vpn_q;
  logic store_q;
  int unsigned requests;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // The answer to a request taken before the reset is dropped
      pending = 0;
      xlt_req_ready <= 1'b0;
      xlt_rsp_valid <= 1'b0;
      xlt_rsp_ppn <= '0;
      xlt_rsp_fault <= '0;
      hold_q <= 1'b0;
    end else begin
      if (hold_q && (!xlt_req_valid || xlt_req_vpn != vpn_q || xlt_req_store != store_q))
        tb_error("xlt: request changed before it was taken");
      hold_q <= xlt_req_valid && !xlt_req_ready;
      vpn_q <= xlt_req_vpn;
      store_q <= xlt_req_store;

      xlt_rsp_valid <= 1'b0;
      if (xlt_req_valid && xlt_req_ready) begin
        automatic longint unsigned vpn = xlt_req_vpn;
        int unsigned fault;
        if (pending) tb_error("xlt: second request before the answer to the first");
        fault = table_fault(vpn, xlt_req_store);
        if (xlt_req_store) last_answer_store[vpn] = fault;
        else last_answer_load[vpn] = fault;
        if (fault == 0 && flip_after_answer.exists(vpn)) begin
          if (xlt_req_store) fault_store[vpn] = 1;
          else fault_load[vpn] = 1;
        end
        answer_ppn = 44'(vpn_to_ppn(vpn));
        answer_fault = 2'(fault);
        answer_cycle = cycle + $urandom_range(xlt_lat_min, xlt_lat_max) - 1;
        pending = 1;
        requests++;
      end
      if (pending && cycle >= answer_cycle) begin
        xlt_rsp_valid <= 1'b1;
        xlt_rsp_ppn   <= answer_ppn;
        xlt_rsp_fault <= answer_fault;
        pending = 0;
      end
      xlt_req_ready <= chance(xlt_ready_pct);
    end
  end

endmodule
