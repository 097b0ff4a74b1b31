// Response queue to the core and the trap window on the request channel
//
// Responses wait in a two-entry queue so that the issue stage never sees the core's
// ready. After a trap decision the request channel stays closed until the core
// acknowledges the trap, and an acknowledge only counts once the trap response is out.
module bv_disp_resp (
    clk,
    rst_n,
    rsp_push,
    rsp_push_status,
    rsp_push_cause,
    rsp_push_tval,
    rsp_push_vstart,
    rsp_push_result,
    rsp_push_vl_valid,
    rsp_push_vl,
    rsp_push_vtype,
    rsp_space,
    rsp_empty,
    rsp_trap_set,
    rsp_upstream_busy,
    rsp_trap_block,
    disp_rsp_valid,
    disp_rsp_ready,
    disp_rsp_status,
    disp_rsp_cause,
    disp_rsp_tval,
    disp_rsp_vstart,
    disp_rsp_result,
    disp_rsp_vl_valid,
    disp_rsp_vl,
    disp_rsp_vtype,
    disp_trap_ack
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire rsp_push;
  input wire [BV_RSP_STATUS_W-1:0] rsp_push_status;
  input wire [BV_CAUSE_W-1:0] rsp_push_cause;
  input wire [BV_XLEN-1:0] rsp_push_tval;
  input wire [BV_VSTART_W-1:0] rsp_push_vstart;
  input wire [BV_XLEN-1:0] rsp_push_result;
  input wire rsp_push_vl_valid;
  input wire [BV_VL_W-1:0] rsp_push_vl;
  input wire [BV_XLEN-1:0] rsp_push_vtype;
  output wire rsp_space;
  output wire rsp_empty;
  input wire rsp_trap_set;
  input wire rsp_upstream_busy;
  output wire rsp_trap_block;
  output wire disp_rsp_valid;
  input wire disp_rsp_ready;
  output wire [BV_RSP_STATUS_W-1:0] disp_rsp_status;
  output wire [BV_CAUSE_W-1:0] disp_rsp_cause;
  output wire [BV_XLEN-1:0] disp_rsp_tval;
  output wire [BV_VSTART_W-1:0] disp_rsp_vstart;
  output wire [BV_XLEN-1:0] disp_rsp_result;
  output wire disp_rsp_vl_valid;
  output wire [BV_VL_W-1:0] disp_rsp_vl;
  output wire [BV_XLEN-1:0] disp_rsp_vtype;
  input wire disp_trap_ack;

  localparam integer RSP_W = BV_RSP_STATUS_W + BV_CAUSE_W + 3 * BV_XLEN + BV_VSTART_W + 1 + BV_VL_W;

  // Two entries, so head and tail are single bits
  localparam integer RSP_DEPTH = 2;
  localparam integer RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam [RSP_COUNT_W-1:0] RSP_NONE = 0;
  localparam [RSP_COUNT_W-1:0] RSP_ONE = 1;
  localparam [RSP_COUNT_W-1:0] RSP_FULL = RSP_DEPTH[RSP_COUNT_W-1:0];

  reg [RSP_W-1:0] rsp_entry_q[0:RSP_DEPTH-1];
  reg rsp_head_q;
  reg rsp_tail_q;
  reg [RSP_COUNT_W-1:0] rsp_count_q;
  reg rsp_trap_block_q;

  wire [RSP_W-1:0] rsp_push_data = {
    rsp_push_status,
    rsp_push_cause,
    rsp_push_tval,
    rsp_push_vstart,
    rsp_push_result,
    rsp_push_vl_valid,
    rsp_push_vl,
    rsp_push_vtype
  };
  wire rsp_pop = disp_rsp_valid && disp_rsp_ready;

  assign rsp_space = (rsp_count_q != RSP_FULL);
  assign rsp_empty = (rsp_count_q == RSP_NONE);
  assign disp_rsp_valid = !rsp_empty;
  assign {disp_rsp_status, disp_rsp_cause, disp_rsp_tval, disp_rsp_vstart, disp_rsp_result,
          disp_rsp_vl_valid, disp_rsp_vl, disp_rsp_vtype} = rsp_entry_q[rsp_head_q];

  // Queue state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_head_q  <= 1'b0;
      rsp_tail_q  <= 1'b0;
      rsp_count_q <= RSP_NONE;
    end else begin
      if (rsp_push) rsp_tail_q <= !rsp_tail_q;
      if (rsp_pop) rsp_head_q <= !rsp_head_q;
      if (rsp_push && !rsp_pop) rsp_count_q <= rsp_count_q + RSP_ONE;
      else if (!rsp_push && rsp_pop) rsp_count_q <= rsp_count_q - RSP_ONE;
    end
  end

  // Payload reset too, so the response port is never unknown after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_entry_q[0] <= {RSP_W{1'b0}};
      rsp_entry_q[1] <= {RSP_W{1'b0}};
    end else if (rsp_push) begin
      rsp_entry_q[rsp_tail_q] <= rsp_push_data;
    end
  end

  // Trap window
  wire rsp_drained = !rsp_upstream_busy && (rsp_empty || (rsp_count_q == RSP_ONE && rsp_pop));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_trap_block_q <= 1'b0;
    else if (rsp_trap_set) rsp_trap_block_q <= 1'b1;
    else if (disp_trap_ack && rsp_drained) rsp_trap_block_q <= 1'b0;
  end

  assign rsp_trap_block = rsp_trap_block_q;

endmodule
