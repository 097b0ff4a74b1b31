// Addend alignment against the product frame, with sticky
module bv_fma_align #(
    parameter integer AW  = 64,
    parameter integer SW  = 162,
    parameter integer SHW = 8
) (
    input  wire [ AW-1:0] mc,
    input  wire [SHW-1:0] sh,
    output wire [ SW-1:0] aligned
);

  wire [SW-1:0] shifted = {mc, {(SW - AW) {1'b0}}} >> sh;

  // Sticky is taken from the unshifted significand, masking its low sh + AW - SW
  // bits. A subnormal addend has zeros on top, so ORing whatever is left at the
  // shifter's low end would lose bits that passed below it.
  localparam integer TW = SHW + 2;
  localparam signed [TW-1:0] TAIL_OFFSET = AW[TW-1:0] - SW[TW-1:0];

  wire signed [TW-1:0] tail = $signed({2'b00, sh}) + TAIL_OFFSET;
  reg [AW-1:0] tail_mask;
  integer i;

  always @(*) begin
    for (i = 0; i < AW; i = i + 1) begin
      tail_mask[i] = (tail > $signed(i[TW-1:0]));
    end
  end

  wire sticky = |(mc & tail_mask);

  assign aligned = {shifted[SW-1:1], shifted[0] | sticky};

endmodule
