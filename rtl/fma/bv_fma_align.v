// Addend alignment against the product frame, with sticky
module bv_fma_align #(
    parameter integer AW  = 64,
    parameter integer SW  = 162,
    parameter integer SHW = 8
) (
    input wire [AW-1:0] mc,
    input wire [SHW-1:0] sh,
    input wire sh_big,
    output wire [SW-1:0] aligned
);

  wire [SW+AW-1:0] ext = {mc, {SW{1'b0}}};
  wire [SW+AW-1:0] ext_sh = ext >> sh;
  wire sticky = (|ext_sh[AW-1:0]) | (sh_big & (|mc));

  assign aligned = {ext_sh[SW+AW-1:AW+1], ext_sh[AW] | sticky};

endmodule
