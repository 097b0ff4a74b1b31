// Product placement in the 96-bit window below the anchor, with sticky
module bv_dot_align (
    aln_prod,
    aln_dist,
    aln_neg,
    aln_term,
    aln_sticky
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_dot_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [DOT_PROD_W-1:0] aln_prod;
  input wire [DOT_SHIFT_W-1:0] aln_dist;
  input wire aln_neg;
  output wire [DOT_TERM_W-1:0] aln_term;
  output wire aln_sticky;

  wire [DOT_WINDOW_W-1:0] placed = {aln_prod, {(DOT_WINDOW_W - DOT_PROD_W) {1'b0}}};
  wire [DOT_WINDOW_W-1:0] window = placed >> aln_dist;
  wire [DOT_WINDOW_W-1:0] below = ~({DOT_WINDOW_W{1'b1}} << aln_dist);
  wire sticky = |(placed & below);
  wire [DOT_TERM_W-1:0] term = {{(DOT_TERM_W - DOT_WINDOW_W - 1) {1'b0}}, window, sticky};

  // Negative terms are inverted here and get their +1 in the final adder
  assign aln_term   = aln_neg ? ~term : term;
  assign aln_sticky = sticky;

endmodule
