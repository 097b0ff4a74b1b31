// Last multiply step at one element width: select the product half, negate,
// accumulate, and round and saturate vsmul
module bv_imul_fin #(
    parameter integer W = 8
) (
    prod,
    addend,
    high,
    smul,
    neg,
    acc,
    vxrm,
    res,
    sat
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [2*BV_LANE_W-1:0] prod;
  input wire [BV_LANE_W-1:0] addend;
  input wire high;
  input wire smul;
  input wire neg;
  input wire acc;
  input wire [BV_VXRM_W-1:0] vxrm;
  output reg [BV_LANE_W-1:0] res;
  output reg [BV_LANE_BYTES-1:0] sat;

  localparam integer N = BV_LANE_W / W;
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
    res = {BV_LANE_W{1'b0}};
    sat = {BV_LANE_BYTES{1'b0}};
    for (e = 0; e < N; e = e + 1) begin
      p = prod[e*2*W+:2*W];
      guard = p[W-2];
      lsb = p[W-1];
      sticky = |p[W-3:0];
      case (vxrm)
        BV_VXRM_RNU: round = guard;
        BV_VXRM_RNE: round = guard & (sticky | lsb);
        BV_VXRM_RDN: round = 1'b0;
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
