// SIMD adder: one 73-bit add with a separator bit below every byte
//
// A separator either propagates the carry into its byte (inside an element) or
// kills it and injects the element's own carry-in (at an element start). The
// sum bit of a starting separator is then the carry out of the element below,
// so one carry chain serves 8, 16, 32 and 64-bit elements.
module bv_ialu_add (
    add_x,
    add_y,
    add_start,
    add_cin,
    add_sum,
    add_cout
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_ialu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BV_LANE_W-1:0] add_x;
  input wire [BV_LANE_W-1:0] add_y;
  input wire [BV_LANE_BYTES-1:0] add_start;
  input wire [BV_LANE_BYTES-1:0] add_cin;
  output reg [BV_LANE_W-1:0] add_sum;
  output reg [BV_LANE_BYTES-1:0] add_cout;

  localparam integer WIDE_W = BV_LANE_W + BV_LANE_BYTES + 1;

  integer j;

  reg [WIDE_W-1:0] wide_x;
  reg [WIDE_W-1:0] wide_y;
  reg [WIDE_W-1:0] wide_sum;

  always @(*) begin
    wide_x = {WIDE_W{1'b0}};
    wide_y = {WIDE_W{1'b0}};
    for (j = 0; j < BV_LANE_BYTES; j = j + 1) begin
      wide_x[9*j] = add_start[j] ? add_cin[j] : 1'b1;
      wide_y[9*j] = add_start[j] & add_cin[j];
      wide_x[9*j+1+:8] = add_x[8*j+:8];
      wide_y[9*j+1+:8] = add_y[8*j+:8];
    end
    wide_sum = wide_x + wide_y;

    // Carry out of byte j, valid where byte j ends an element
    for (j = 0; j < BV_LANE_BYTES; j = j + 1) begin
      add_sum[8*j+:8] = wide_sum[9*j+1+:8];
      add_cout[j] = (j == BV_LANE_BYTES - 1) ? wide_sum[WIDE_W-1] : wide_sum[9*j+9];
    end
  end

endmodule
