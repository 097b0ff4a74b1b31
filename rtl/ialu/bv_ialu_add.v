// SIMD adder: one 73-bit add with a separator bit below every byte
//
// A separator either propagates the carry into its byte (inside an element) or
// kills it and injects the element's own carry-in (at an element start). The
// sum bit of a starting separator is then the carry out of the element below,
// so one carry chain serves 8, 16, 32 and 64-bit elements.
module bv_ialu_add (
    input  wire [63:0] add_x,
    input  wire [63:0] add_y,
    input  wire [ 7:0] add_start,
    input  wire [ 7:0] add_cin,
    output reg  [63:0] add_sum,
    output reg  [ 7:0] add_cout
);

  integer j;

  reg [72:0] wide_x;
  reg [72:0] wide_y;
  reg [72:0] wide_sum;

  always @(*) begin
    wide_x = 73'd0;
    wide_y = 73'd0;
    for (j = 0; j < 8; j = j + 1) begin
      wide_x[9*j] = add_start[j] ? add_cin[j] : 1'b1;
      wide_y[9*j] = add_start[j] & add_cin[j];
      wide_x[9*j+1+:8] = add_x[8*j+:8];
      wide_y[9*j+1+:8] = add_y[8*j+:8];
    end
    wide_sum = wide_x + wide_y;

    // Carry out of byte j, valid where byte j ends an element
    for (j = 0; j < 8; j = j + 1) begin
      add_sum[8*j+:8] = wide_sum[9*j+1+:8];
      add_cout[j] = (j == 7) ? wide_sum[72] : wide_sum[9*j+9];
    end
  end

endmodule
