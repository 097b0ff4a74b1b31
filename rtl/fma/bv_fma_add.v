// Product and addend sum or magnitude difference
module bv_fma_add #(
    parameter integer SW = 162
) (
    input wire [SW-1:0] prod,
    input wire [SW-1:0] addend,
    input wire sign_prod,
    input wire sign_add,
    output wire [SW-1:0] mag,
    output wire sign
);

  wire eff_sub = sign_prod ^ sign_add;
  wire [SW:0] diff_pa = {1'b0, prod} - {1'b0, addend};
  wire [SW-1:0] diff_ap = addend - prod;
  wire [SW-1:0] total = prod + addend;
  wire add_wins = eff_sub & diff_pa[SW];

  // The larger operand sets the sign of a difference
  assign mag  = ~eff_sub ? total : (add_wins ? diff_ap : diff_pa[SW-1:0]);
  assign sign = add_wins ? sign_add : sign_prod;

endmodule
