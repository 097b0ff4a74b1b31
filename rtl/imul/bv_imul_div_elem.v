// Divider arithmetic at one element width: operand magnitudes, one restoring
// step, and the RVV sign, zero-divisor and overflow results
module bv_imul_div_elem #(
    parameter integer W = 8
) (
    sgn,
    rem_sel,
    a,
    b,
    quo,
    rem,
    dvs,
    a_mag,
    b_mag,
    quo_next,
    rem_next,
    res
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire sgn;
  input wire rem_sel;
  input wire [BV_LANE_W-1:0] a;
  input wire [BV_LANE_W-1:0] b;
  input wire [BV_LANE_W-1:0] quo;
  input wire [BV_LANE_W-1:0] rem;
  input wire [BV_LANE_W-1:0] dvs;
  output reg [BV_LANE_W-1:0] a_mag;
  output reg [BV_LANE_W-1:0] b_mag;
  output reg [BV_LANE_W-1:0] quo_next;
  output reg [BV_LANE_W-1:0] rem_next;
  output reg [BV_LANE_W-1:0] res;

  localparam integer N = BV_LANE_W / W;

  always @(*) begin : elements
    integer e;
    reg [W-1:0] ae;
    reg [W-1:0] be;
    reg [W-1:0] qe;
    reg [W-1:0] re;
    reg [W:0] trial;
    reg [W:0] diff;
    reg neg_a;
    reg neg_b;
    a_mag = {BV_LANE_W{1'b0}};
    b_mag = {BV_LANE_W{1'b0}};
    quo_next = {BV_LANE_W{1'b0}};
    rem_next = {BV_LANE_W{1'b0}};
    res = {BV_LANE_W{1'b0}};
    for (e = 0; e < N; e = e + 1) begin
      ae = a[e*W+:W];
      be = b[e*W+:W];
      neg_a = sgn & ae[W-1];
      neg_b = sgn & be[W-1];
      a_mag[e*W+:W] = neg_a ? -ae : ae;
      b_mag[e*W+:W] = neg_b ? -be : be;

      // Restoring step
      qe = quo[e*W+:W];
      re = rem[e*W+:W];
      trial = {re, qe[W-1]};
      diff = trial - {1'b0, dvs[e*W+:W]};
      rem_next[e*W+:W] = diff[W] ? trial[W-1:0] : diff[W-1:0];
      quo_next[e*W+:W] = {qe[W-2:0], ~diff[W]};

      // Signs and special cases. The most negative value divided by -1 needs no
      // case of its own: its magnitude quotient is already the most negative value.
      if (be == {W{1'b0}}) begin
        res[e*W+:W] = rem_sel ? ae : {W{1'b1}};
      end else if (rem_sel) begin
        res[e*W+:W] = neg_a ? -re : re;
      end else begin
        res[e*W+:W] = (neg_a ^ neg_b) ? -qe : qe;
      end
    end
  end

endmodule
