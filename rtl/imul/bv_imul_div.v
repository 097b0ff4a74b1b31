// One lane of the SIMD divider: every element of the lane divides at once, one
// quotient bit a cycle, so a slice takes its element width in cycles plus two
module bv_imul_div (
    clk,
    div_load,
    div_step,
    div_fix,
    div_lw,
    div_sgn,
    div_rem,
    div_a,
    div_b,
    div_res
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire div_load;
  input wire div_step;
  input wire div_fix;
  input wire [BV_SEW_W-1:0] div_lw;
  input wire div_sgn;
  input wire div_rem;
  input wire [BV_LANE_W-1:0] div_a;
  input wire [BV_LANE_W-1:0] div_b;
  output reg [BV_LANE_W-1:0] div_res;

  reg [BV_LANE_W-1:0] a_q;
  reg [BV_LANE_W-1:0] b_q;
  reg [BV_LANE_W-1:0] quo_q;
  reg [BV_LANE_W-1:0] rem_q;
  reg [BV_LANE_W-1:0] dvs_q;

  wire [BV_LANE_W-1:0] a_mag[0:3];
  wire [BV_LANE_W-1:0] b_mag[0:3];
  wire [BV_LANE_W-1:0] quo_next[0:3];
  wire [BV_LANE_W-1:0] rem_next[0:3];
  wire [BV_LANE_W-1:0] res[0:3];

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_width
      bv_imul_div_elem #(
          .W(8 << g)
      ) u_elem (
          .sgn(div_sgn),
          .rem_sel(div_rem),
          .a(div_load ? div_a : a_q),
          .b(div_load ? div_b : b_q),
          .quo(quo_q),
          .rem(rem_q),
          .dvs(dvs_q),
          .a_mag(a_mag[g]),
          .b_mag(b_mag[g]),
          .quo_next(quo_next[g]),
          .rem_next(rem_next[g]),
          .res(res[g])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (div_load) begin
      a_q   <= div_a;
      b_q   <= div_b;
      quo_q <= a_mag[div_lw];
      dvs_q <= b_mag[div_lw];
      rem_q <= {BV_LANE_W{1'b0}};
    end else if (div_step) begin
      quo_q <= quo_next[div_lw];
      rem_q <= rem_next[div_lw];
    end
    if (div_fix) begin
      div_res <= res[div_lw];
    end
  end

endmodule
