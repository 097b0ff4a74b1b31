// In-order launch queue of the sequencer, flops with a registered room flag

module bv_seq_queue #(
    parameter integer DEPTH = 8,
    parameter integer WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push_valid,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_data,
    output reg              room,
    output wire             empty
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer COUNT_W = PTR_W + 1;
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];
  localparam [PTR_W-1:0] LAST = DEPTH[PTR_W-1:0] - 1'b1;

  reg [WIDTH-1:0] queue_data_q[0:DEPTH-1];
  reg [PTR_W-1:0] queue_rd_q;
  reg [PTR_W-1:0] queue_wr_q;
  reg [COUNT_W-1:0] queue_count_q;
  wire [COUNT_W-1:0] queue_count_next;

  assign head_valid = queue_count_q != {COUNT_W{1'b0}};
  assign empty = !head_valid;
  assign head_data = queue_data_q[queue_rd_q];
  assign queue_count_next = queue_count_q + {{PTR_W{1'b0}}, push_valid} - {{PTR_W{1'b0}}, pop};

  // Pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_rd_q    <= {PTR_W{1'b0}};
      queue_wr_q    <= {PTR_W{1'b0}};
      queue_count_q <= {COUNT_W{1'b0}};
      room          <= 1'b0;
    end else begin
      if (push_valid) begin
        queue_wr_q <= queue_wr_q == LAST ? {PTR_W{1'b0}} : queue_wr_q + 1'b1;
      end
      if (pop) begin
        queue_rd_q <= queue_rd_q == LAST ? {PTR_W{1'b0}} : queue_rd_q + 1'b1;
      end
      queue_count_q <= queue_count_next;
      room          <= queue_count_next != FULL;
    end
  end

  // Entries
  always @(posedge clk) begin
    if (push_valid) begin
      queue_data_q[queue_wr_q] <= push_data;
    end
  end

endmodule
