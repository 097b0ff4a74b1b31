// Product placement in the 96-bit window below the anchor, with sticky
module bv_dot_align (
    input  wire [47:0] aln_prod,
    input  wire [ 6:0] aln_dist,
    input  wire        aln_neg,
    output wire [99:0] aln_term,
    output wire        aln_sticky
);

  wire [95:0] placed = {aln_prod, 48'd0};
  wire [95:0] window = placed >> aln_dist;
  wire [95:0] below = ~({96{1'b1}} << aln_dist);
  wire sticky = |(placed & below);
  wire [99:0] term = {3'd0, window, sticky};

  // Negative terms are inverted here and get their +1 in the final adder
  assign aln_term   = aln_neg ? ~term : term;
  assign aln_sticky = sticky;

endmodule
