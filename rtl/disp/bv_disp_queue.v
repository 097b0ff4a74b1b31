// Dispatch request queue, flops, flushed on a trap
module bv_disp_queue #(
    parameter integer DEPTH = 16,
    parameter integer PTR_W = 4,
    parameter integer WIDTH = 174
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             queue_flush,
    input  wire             queue_push,
    input  wire [WIDTH-1:0] queue_push_data,
    input  wire             queue_pop,
    output wire [WIDTH-1:0] queue_head_data,
    output wire             queue_empty,
    output wire             queue_full
);

  reg [WIDTH-1:0] queue_entry_q[0:DEPTH-1];
  reg [PTR_W-1:0] queue_head_q;
  reg [PTR_W-1:0] queue_tail_q;
  reg [PTR_W:0] queue_count_q;

  wire queue_do_push = queue_push && !queue_full;
  wire queue_do_pop = queue_pop && !queue_empty;

  assign queue_empty = (queue_count_q == {(PTR_W + 1) {1'b0}});
  assign queue_full = (queue_count_q == DEPTH[PTR_W:0]);
  assign queue_head_data = queue_entry_q[queue_head_q];

  // Pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= {PTR_W{1'b0}};
      queue_tail_q  <= {PTR_W{1'b0}};
      queue_count_q <= {(PTR_W + 1) {1'b0}};
    end else if (queue_flush) begin
      queue_head_q  <= {PTR_W{1'b0}};
      queue_tail_q  <= {PTR_W{1'b0}};
      queue_count_q <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (queue_do_push) queue_tail_q <= queue_tail_q + 1'b1;
      if (queue_do_pop) queue_head_q <= queue_head_q + 1'b1;
      if (queue_do_push && !queue_do_pop) queue_count_q <= queue_count_q + 1'b1;
      else if (!queue_do_push && queue_do_pop) queue_count_q <= queue_count_q - 1'b1;
    end
  end

  // Payload
  always @(posedge clk) begin
    if (queue_do_push) queue_entry_q[queue_tail_q] <= queue_push_data;
  end

endmodule
