// Leading-zero count and normalize shift, capped at the target minimum exponent
//
// room is the exponent of the frame's top bit minus the smallest exponent the
// result may take (emin of a float result, or width-1 of an integer result). A
// negative room shifts right with sticky instead, which gives subnormal results
// and the integer position of conversions.
module bv_fma_norm #(
    parameter integer SW  = 162,
    parameter integer EXW = 14
) (
    input wire [SW-1:0] mag,
    input wire signed [EXW:0] room,
    output reg [SW-1:0] norm,
    output reg [EXW-1:0] eoff,
    output wire is_zero
);

  localparam integer LZW = $clog2(SW + 1);
  localparam [LZW-1:0] SW_LZ = SW[LZW-1:0];
  localparam [EXW:0] SW_EX = SW[EXW:0];

  reg [LZW-1:0] lzc;
  reg found;
  reg [EXW:0] left;
  reg [EXW:0] right;
  reg [SW-1:0] right_sh;
  reg right_sticky;
  integer i;

  assign is_zero = ~|mag;

  // Leading zeros
  always @(*) begin
    lzc   = SW_LZ;
    found = 1'b0;
    for (i = SW - 1; i >= 0; i = i - 1) begin
      if (!found && mag[i]) begin
        lzc   = SW_LZ - 1'b1 - i[LZW-1:0];
        found = 1'b1;
      end
    end
  end

  // Shift
  always @(*) begin
    right = -room;
    if (right > SW_EX) begin
      right = SW_EX;
    end
    right_sh = mag >> right;
    right_sticky = |(mag & ~({SW{1'b1}} << right));
    if ($signed(room) < 0) begin
      left = 0;
      norm = {right_sh[SW-1:1], right_sh[0] | right_sticky};
      eoff = 0;
    end else begin
      left = ({{(EXW + 1 - LZW) {1'b0}}, lzc} < room) ? {{(EXW + 1 - LZW) {1'b0}}, lzc} : room;
      norm = mag << left;
      eoff = room[EXW-1:0] - left[EXW-1:0];
    end
  end

endmodule
