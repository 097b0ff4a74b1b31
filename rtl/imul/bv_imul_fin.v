// Last multiply step at one element width: select the product half, negate,
// accumulate, and round and saturate vsmul
module bv_imul_fin #(
    parameter integer W = 8
) (
    input wire [127:0] prod,
    input wire [63:0] addend,
    input wire high,
    input wire smul,
    input wire neg,
    input wire acc,
    input wire [1:0] vxrm,
    output reg [63:0] res,
    output reg [7:0] sat
);

  localparam integer N = 64 / W;
  localparam integer NB = W / 8;
  localparam [W-1:0] MAX_POS = {1'b0, {(W - 1) {1'b1}}};

  // vsmul keeps product bits [2W-2:W-1]. Only the most negative value squared
  // overflows, and it is the one product with bit 2W-2 set and bit 2W-1 clear.
  always @(*) begin : elements
    integer e;
    reg [2*W-1:0] p;
    reg [W-1:0] x;
    reg [W-1:0] y;
    reg [W-1:0] sum;
    reg guard;
    reg sticky;
    reg lsb;
    reg round;
    reg over;
    res = 64'd0;
    sat = 8'd0;
    for (e = 0; e < N; e = e + 1) begin
      p = prod[e*2*W+:2*W];
      guard = p[W-2];
      lsb = p[W-1];
      sticky = |p[W-3:0];
      case (vxrm)
        2'd0: round = guard;
        2'd1: round = guard & (sticky | lsb);
        2'd2: round = 1'b0;
        default: round = ~lsb & (guard | sticky);
      endcase
      over = smul & ~p[2*W-1] & p[2*W-2];
      if (smul) begin
        x = p[2*W-2:W-1];
      end else if (high) begin
        x = p[2*W-1:W];
      end else begin
        x = p[W-1:0];
      end
      y = acc ? addend[e*W+:W] : {W{1'b0}};
      sum = (neg ? ~x : x) + y + {{(W - 1) {1'b0}}, neg | (smul & round)};
      res[e*W+:W] = over ? MAX_POS : sum;
      sat[e*NB] = over;
    end
  end

endmodule
