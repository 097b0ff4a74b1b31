// Micro-TLB as bv_lsu_probe sees it, for the equivalence proofs of micro-TLB mutants.
// The probe reads the hit flag only in a cycle with result_valid (the PS_LOOK and
// PS_ELOOK states and the hit push), so a fault that leaves these outputs unchanged
// from reset leaves the LSU's ports unchanged too.
module bv_lsu_utlb_look (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        lookup_valid,
    input  wire [51:0] lookup_vpn,
    input  wire        lookup_store,
    input  wire        fill_valid,
    input  wire [51:0] fill_vpn,
    input  wire        fill_store,
    input  wire [43:0] fill_ppn,
    input  wire        flush,
    output wire        look_valid,
    output wire        look_hit,
    output wire [43:0] look_ppn
);

  wire result_hit;

  bv_lsu_utlb u_utlb (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(lookup_valid),
      .lookup_vpn  (lookup_vpn),
      .lookup_store(lookup_store),
      .result_valid(look_valid),
      .result_hit  (result_hit),
      .result_ppn  (look_ppn),
      .fill_valid  (fill_valid),
      .fill_vpn    (fill_vpn),
      .fill_store  (fill_store),
      .fill_ppn    (fill_ppn),
      .flush       (flush)
  );

  assign look_hit = look_valid & result_hit;

endmodule
