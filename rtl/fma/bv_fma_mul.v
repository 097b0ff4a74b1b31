// Significand multiplier split over two stages
//
// The operands are cut in halves and the four sub-products are registered at
// the end of stage 1, and stage 2 adds them. Each sub-product is at most
// 27x27 bits, which fits one stage at 2.5 ns beside the operand unpack.
module bv_fma_mul #(
    parameter integer MW = 53
) (
    input wire clk,
    input wire [MW-1:0] mul_a_s0,
    input wire [MW-1:0] mul_b_s0,
    output wire [2*MW-1:0] mul_prod_s1
);

  localparam integer LO_W = (MW + 1) / 2;
  localparam integer HI_W = MW - LO_W;

  wire [LO_W-1:0] a_lo = mul_a_s0[LO_W-1:0];
  wire [HI_W-1:0] a_hi = mul_a_s0[MW-1:LO_W];
  wire [LO_W-1:0] b_lo = mul_b_s0[LO_W-1:0];
  wire [HI_W-1:0] b_hi = mul_b_s0[MW-1:LO_W];

  reg [2*LO_W-1:0] pp_ll_s1;
  reg [LO_W+HI_W-1:0] pp_lh_s1;
  reg [LO_W+HI_W-1:0] pp_hl_s1;
  reg [2*HI_W-1:0] pp_hh_s1;

  // Sub-products
  always @(posedge clk) begin
    pp_ll_s1 <= a_lo * b_lo;
    pp_lh_s1 <= a_lo * b_hi;
    pp_hl_s1 <= a_hi * b_lo;
    pp_hh_s1 <= a_hi * b_hi;
  end

  // Final sum
  wire [2*MW-1:0] sum_ll = {{(2 * MW - 2 * LO_W) {1'b0}}, pp_ll_s1};
  wire [2*MW-1:0] sum_lh = {{(2 * MW - LO_W - HI_W - LO_W) {1'b0}}, pp_lh_s1, {LO_W{1'b0}}};
  wire [2*MW-1:0] sum_hl = {{(2 * MW - LO_W - HI_W - LO_W) {1'b0}}, pp_hl_s1, {LO_W{1'b0}}};
  wire [2*MW-1:0] sum_hh = {pp_hh_s1, {(2 * LO_W) {1'b0}}};

  assign mul_prod_s1 = sum_ll + sum_lh + sum_hl + sum_hh;

endmodule
