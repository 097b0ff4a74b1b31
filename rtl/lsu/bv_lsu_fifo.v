// Flop FIFO of the load/store unit, power-of-two depth, with a synchronous flush
module bv_lsu_fifo #(
    parameter integer DEPTH = 4,
    parameter integer WIDTH = 8
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,
    input  wire                   push,
    input  wire [      WIDTH-1:0] push_data,
    input  wire                   pop,
    output wire                   head_valid,
    output wire [      WIDTH-1:0] head_data,
    output wire [$clog2(DEPTH):0] count
);

  localparam integer PTR_W = $clog2(DEPTH);

  reg [WIDTH-1:0] fifo_data_q  [0:DEPTH-1];
  reg [PTR_W-1:0] fifo_rd_q;
  reg [PTR_W-1:0] fifo_wr_q;
  reg [  PTR_W:0] fifo_count_q;

  assign head_valid = fifo_count_q != {(PTR_W + 1) {1'b0}};
  assign head_data  = fifo_data_q[fifo_rd_q];
  assign count      = fifo_count_q;

  // Pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_rd_q    <= {PTR_W{1'b0}};
      fifo_wr_q    <= {PTR_W{1'b0}};
      fifo_count_q <= {(PTR_W + 1) {1'b0}};
    end else if (flush) begin
      fifo_rd_q    <= {PTR_W{1'b0}};
      fifo_wr_q    <= {PTR_W{1'b0}};
      fifo_count_q <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        fifo_wr_q <= fifo_wr_q + 1'b1;
      end
      if (pop) begin
        fifo_rd_q <= fifo_rd_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + {{PTR_W{1'b0}}, push} - {{PTR_W{1'b0}}, pop};
    end
  end

  // Entries
  always @(posedge clk) begin
    if (push) begin
      fifo_data_q[fifo_wr_q] <= push_data;
    end
  end

endmodule
