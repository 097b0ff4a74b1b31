// One four-term dot-product tree, six stages from the operand registers
//
// Stage 1 unpacks the eight operands and settles NaN and infinity cases. Stages 2
// and 3 form the exact products as two 24x12 halves and their sum, beside the anchor
// (the largest exponent sum of the nonzero products) and the alignment distances.
// Stage 4 places each product in the 96-bit window with its sticky bit and reduces
// the four terms to carry-save form, stage 5 adds them and takes the magnitude and
// its leading zeros, and stage 6 rounds once to FP32.
module bv_dot_tree (
    clk,
    rst_n,
    tree_valid_s0,
    tree_fmt_s0,
    tree_a_s0,
    tree_b_s0,
    tree_res_s6,
    tree_flags_s6
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_dot_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire tree_valid_s0;
  input wire [DOT_FMT_W-1:0] tree_fmt_s0;
  input wire [DOT_GROUP_W-1:0] tree_a_s0;
  input wire [DOT_GROUP_W-1:0] tree_b_s0;
  output reg [DOT_ELEM_W-1:0] tree_res_s6;
  output reg [BV_FFLAGS_W-1:0] tree_flags_s6;

  localparam integer HALF_SIG_W = DOT_SIG_W / 2;
  localparam integer HALF_PROD_W = DOT_SIG_W + HALF_SIG_W;
  localparam integer DEC_W = 4;
  localparam [DOT_ELEM_W-1:0] CANONICAL_NAN = 32'h7fc0_0000;
  localparam [DOT_SHIFT_W-1:0] WINDOW_END = DOT_WINDOW_W[DOT_SHIFT_W-1:0];

  integer j;
  genvar g;

  // Stage valids
  reg [5:1] valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= 5'd0;
    end else begin
      valid <= {valid[4:1], tree_valid_s0};
    end
  end

  // Stage 1: unpack
  wire [DOT_TERMS-1:0] a_sign;
  wire [DOT_TERMS-1:0] b_sign;
  wire signed [DOT_EXP_W-1:0] a_exp[0:DOT_TERMS-1];
  wire signed [DOT_EXP_W-1:0] b_exp[0:DOT_TERMS-1];
  wire [DOT_SIG_W-1:0] a_sig[0:DOT_TERMS-1];
  wire [DOT_SIG_W-1:0] b_sig[0:DOT_TERMS-1];
  wire [DOT_TERMS-1:0] a_zero;
  wire [DOT_TERMS-1:0] b_zero;
  wire [DOT_TERMS-1:0] a_inf;
  wire [DOT_TERMS-1:0] b_inf;
  wire [DOT_TERMS-1:0] a_nan;
  wire [DOT_TERMS-1:0] b_nan;
  wire [DOT_TERMS-1:0] a_snan;
  wire [DOT_TERMS-1:0] b_snan;

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_unpack
      bv_dot_unpack u_unpack_a (
          .unp_elem(tree_a_s0[g*DOT_ELEM_W+:DOT_ELEM_W]),
          .unp_fmt (tree_fmt_s0),
          .unp_sign(a_sign[g]),
          .unp_exp (a_exp[g]),
          .unp_sig (a_sig[g]),
          .unp_zero(a_zero[g]),
          .unp_inf (a_inf[g]),
          .unp_nan (a_nan[g]),
          .unp_snan(a_snan[g])
      );
      bv_dot_unpack u_unpack_b (
          .unp_elem(tree_b_s0[g*DOT_ELEM_W+:DOT_ELEM_W]),
          .unp_fmt (tree_fmt_s0),
          .unp_sign(b_sign[g]),
          .unp_exp (b_exp[g]),
          .unp_sig (b_sig[g]),
          .unp_zero(b_zero[g]),
          .unp_inf (b_inf[g]),
          .unp_nan (b_nan[g]),
          .unp_snan(b_snan[g])
      );
    end
  endgenerate

  // NaN, infinity times zero and infinities of both signs
  reg spec_nan;
  reg spec_pinf;
  reg spec_ninf;
  reg spec_nv;
  reg [DOT_TERMS-1:0] pair_nan;
  reg [DOT_TERMS-1:0] pair_invalid;
  reg [DOT_TERMS-1:0] pair_inf;

  always @(*) begin
    pair_nan = a_nan | b_nan;
    pair_invalid = ~pair_nan & ((a_inf & b_zero) | (a_zero & b_inf));
    pair_inf = ~pair_nan & ~pair_invalid & (a_inf | b_inf);
    spec_pinf = |(pair_inf & ~(a_sign ^ b_sign));
    spec_ninf = |(pair_inf & (a_sign ^ b_sign));
    spec_nan = (|pair_nan) | (|pair_invalid) | (spec_pinf & spec_ninf);
    spec_nv = (|a_snan) | (|b_snan) | (|pair_invalid) | (spec_pinf & spec_ninf);
  end

  reg [DOT_SIG_W-1:0] a_sig_s1[0:DOT_TERMS-1];
  reg [DOT_SIG_W-1:0] b_sig_s1[0:DOT_TERMS-1];
  reg signed [DOT_EXP_W-1:0] esum_s1[0:DOT_TERMS-1];
  reg [DOT_TERMS-1:0] live_s1;
  reg [DOT_TERMS-1:0] neg_s1;
  reg spec_s1;
  reg [DOT_ELEM_W-1:0] spec_res_s1;
  reg spec_nv_s1;
  reg all_neg_s1;

  always @(posedge clk) begin
    if (tree_valid_s0) begin
      for (j = 0; j < 4; j = j + 1) begin
        a_sig_s1[j] <= a_sig[j];
        b_sig_s1[j] <= b_sig[j];
        esum_s1[j]  <= a_exp[j] + b_exp[j];
      end
      live_s1 <= ~a_zero & ~b_zero;
      neg_s1 <= a_sign ^ b_sign;
      spec_s1 <= spec_nan | spec_pinf | spec_ninf;
      spec_res_s1 <= spec_nan ? CANONICAL_NAN : {spec_ninf, 8'hff, 23'd0};
      spec_nv_s1 <= spec_nv;
      all_neg_s1 <= &(a_sign ^ b_sign);
    end
  end

  // Stage 2: product halves, anchor and distances
  reg signed [DOT_EXP_W-1:0] max_01;
  reg signed [DOT_EXP_W-1:0] max_23;
  reg signed [DOT_EXP_W-1:0] anchor;
  reg signed [DOT_EXP_W-1:0] esum_live[0:DOT_TERMS-1];

  always @(*) begin
    for (j = 0; j < 4; j = j + 1) begin
      esum_live[j] = live_s1[j] ? esum_s1[j] : -10'sd512;
    end
    max_01 = (esum_live[0] > esum_live[1]) ? esum_live[0] : esum_live[1];
    max_23 = (esum_live[2] > esum_live[3]) ? esum_live[2] : esum_live[3];
    anchor = (max_01 > max_23) ? max_01 : max_23;
  end

  reg [HALF_PROD_W-1:0] prod_hi_s2[0:DOT_TERMS-1];
  reg [HALF_PROD_W-1:0] prod_lo_s2[0:DOT_TERMS-1];
  reg [DOT_EXP_W-1:0] dist_s2[0:DOT_TERMS-1];
  reg signed [DOT_EXP_W-1:0] anchor_s2;
  reg [DOT_TERMS-1:0] live_s2;
  reg [DOT_TERMS-1:0] neg_s2;
  reg spec_s2;
  reg [DOT_ELEM_W-1:0] spec_res_s2;
  reg spec_nv_s2;
  reg all_neg_s2;

  always @(posedge clk) begin
    if (valid[1]) begin
      for (j = 0; j < 4; j = j + 1) begin
        prod_hi_s2[j] <= a_sig_s1[j] * b_sig_s1[j][DOT_SIG_W-1:HALF_SIG_W];
        prod_lo_s2[j] <= a_sig_s1[j] * b_sig_s1[j][HALF_SIG_W-1:0];
        dist_s2[j] <= anchor - esum_s1[j];
      end
      anchor_s2 <= anchor;
      live_s2 <= live_s1;
      neg_s2 <= neg_s1;
      spec_s2 <= spec_s1;
      spec_res_s2 <= spec_res_s1;
      spec_nv_s2 <= spec_nv_s1;
      all_neg_s2 <= all_neg_s1;
    end
  end

  // Stage 3: product sum, distances capped at the window
  reg [DOT_PROD_W-1:0] prod_s3[0:DOT_TERMS-1];
  reg [DOT_SHIFT_W-1:0] dist_s3[0:DOT_TERMS-1];
  reg signed [DOT_EXP_W-1:0] anchor_s3;
  reg [DOT_TERMS-1:0] live_s3;
  reg [DOT_TERMS-1:0] neg_s3;
  reg spec_s3;
  reg [DOT_ELEM_W-1:0] spec_res_s3;
  reg spec_nv_s3;
  reg all_neg_s3;

  always @(posedge clk) begin
    if (valid[2]) begin
      for (j = 0; j < 4; j = j + 1) begin
        prod_s3[j] <= {prod_hi_s2[j], {HALF_SIG_W{1'b0}}} + {{HALF_SIG_W{1'b0}}, prod_lo_s2[j]};
        dist_s3[j] <= (dist_s2[j] >= {{(DOT_EXP_W - DOT_SHIFT_W) {1'b0}}, WINDOW_END}) ? WINDOW_END : dist_s2[j][DOT_SHIFT_W-1:0];
      end
      anchor_s3 <= anchor_s2;
      live_s3 <= live_s2;
      neg_s3 <= neg_s2;
      spec_s3 <= spec_s2;
      spec_res_s3 <= spec_res_s2;
      spec_nv_s3 <= spec_nv_s2;
      all_neg_s3 <= all_neg_s2;
    end
  end

  // Stage 4: window placement and carry-save reduction
  wire [DOT_TERM_W-1:0] term[0:DOT_TERMS-1];
  wire [DOT_TERMS-1:0] sticky;
  wire [DOT_TERMS-1:0] inv = neg_s3 & live_s3;

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_align
      bv_dot_align u_align (
          .aln_prod(live_s3[g] ? prod_s3[g] : {DOT_PROD_W{1'b0}}),
          .aln_dist(dist_s3[g]),
          .aln_neg(inv[g]),
          .aln_term(term[g]),
          .aln_sticky(sticky[g])
      );
    end
  endgenerate

  wire [DOT_TERM_W-1:0] csa1_sum = term[0] ^ term[1] ^ term[2];
  wire [DOT_TERM_W-1:0] csa1_carry = {
    (term[0][DOT_MAG_W-1:0] & term[1][DOT_MAG_W-1:0]) | (term[0][DOT_MAG_W-1:0] & term[2][DOT_MAG_W-1:0]) |
        (term[1][DOT_MAG_W-1:0] & term[2][DOT_MAG_W-1:0]),
    1'b0
  };
  wire [DOT_TERM_W-1:0] csa2_sum = csa1_sum ^ csa1_carry ^ term[3];
  wire [DOT_TERM_W-1:0] csa2_carry = {
    (csa1_sum[DOT_MAG_W-1:0] & csa1_carry[DOT_MAG_W-1:0]) | (csa1_sum[DOT_MAG_W-1:0] & term[3][DOT_MAG_W-1:0]) |
        (csa1_carry[DOT_MAG_W-1:0] & term[3][DOT_MAG_W-1:0]),
    1'b0
  };
  wire [2:0] inv_count = {2'd0, inv[0]} + {2'd0, inv[1]} + {2'd0, inv[2]} + {2'd0, inv[3]};

  reg [DOT_TERM_W-1:0] sum_s4;
  reg [DOT_TERM_W-1:0] carry_s4;
  reg [2:0] inv_count_s4;
  reg sticky_s4;
  reg signed [DOT_EXP_W-1:0] anchor_s4;
  reg live_s4;
  reg spec_s4;
  reg [DOT_ELEM_W-1:0] spec_res_s4;
  reg spec_nv_s4;
  reg all_neg_s4;

  always @(posedge clk) begin
    if (valid[3]) begin
      sum_s4 <= csa2_sum;
      carry_s4 <= csa2_carry;
      inv_count_s4 <= inv_count;
      sticky_s4 <= |(sticky & live_s3);
      anchor_s4 <= anchor_s3;
      live_s4 <= |live_s3;
      spec_s4 <= spec_s3;
      spec_res_s4 <= spec_res_s3;
      spec_nv_s4 <= spec_nv_s3;
      all_neg_s4 <= all_neg_s3;
    end
  end

  // Stage 5: sum and sum minus one side by side, so the magnitude of a negative sum
  // is an inversion rather than a second carry chain
  wire [DEC_W-1:0] dec_count = {1'b0, inv_count_s4} - 4'd1;
  wire [DOT_TERM_W-1:0] total = sum_s4 + carry_s4 + {{(DOT_TERM_W - 3) {1'b0}}, inv_count_s4};
  wire [DOT_MAG_W-1:0] total_m1 = sum_s4[DOT_MAG_W-1:0] + carry_s4[DOT_MAG_W-1:0] + {{(DOT_MAG_W - DEC_W) {dec_count[DEC_W-1]}}, dec_count};
  wire negative = total[DOT_TERM_W-1];
  wire [DOT_MAG_W-1:0] magnitude = negative ? ~total_m1 : total[DOT_MAG_W-1:0];

  function automatic [DOT_SHIFT_W-1:0] lead_zeros_mag;
    input [DOT_MAG_W-1:0] value;
    integer k;
    reg found;
    begin
      lead_zeros_mag = DOT_MAG_W[DOT_SHIFT_W-1:0];
      found = 1'b0;
      for (k = DOT_MAG_W - 1; k >= 0; k = k - 1) begin
        if (value[k] && !found) begin
          lead_zeros_mag = DOT_MAG_W[DOT_SHIFT_W-1:0] - 1'b1 - k[DOT_SHIFT_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  reg [DOT_MAG_W-1:0] mag_s5;
  reg [DOT_SHIFT_W-1:0] lzc_s5;
  reg neg_s5;
  reg sticky_s5;
  reg signed [DOT_EXP_W-1:0] anchor_s5;
  reg live_s5;
  reg spec_s5;
  reg [DOT_ELEM_W-1:0] spec_res_s5;
  reg spec_nv_s5;
  reg all_neg_s5;

  always @(posedge clk) begin
    if (valid[4]) begin
      mag_s5 <= magnitude;
      lzc_s5 <= lead_zeros_mag(magnitude);
      neg_s5 <= negative;
      sticky_s5 <= sticky_s4;
      anchor_s5 <= anchor_s4;
      live_s5 <= live_s4;
      spec_s5 <= spec_s4;
      spec_res_s5 <= spec_res_s4;
      spec_nv_s5 <= spec_nv_s4;
      all_neg_s5 <= all_neg_s4;
    end
  end

  // Stage 6: rounding and result selection
  wire [ DOT_ELEM_W-1:0] round_res;
  wire [BV_FFLAGS_W-1:0] round_flags;

  bv_dot_round u_round (
      .rnd_mag(mag_s5),
      .rnd_lzc(lzc_s5),
      .rnd_neg(neg_s5),
      .rnd_anchor(anchor_s5),
      .rnd_sticky(sticky_s5),
      .rnd_res(round_res),
      .rnd_flags(round_flags)
  );

  always @(posedge clk) begin
    if (valid[5]) begin
      if (spec_s5) begin
        tree_res_s6   <= spec_res_s5;
        tree_flags_s6 <= {spec_nv_s5, {(BV_FFLAGS_W - 1) {1'b0}}};
      end else if (!live_s5) begin
        tree_res_s6   <= {all_neg_s5, {(DOT_ELEM_W - 1) {1'b0}}};
        tree_flags_s6 <= {BV_FFLAGS_W{1'b0}};
      end else if (lzc_s5 == DOT_MAG_W[DOT_SHIFT_W-1:0]) begin
        tree_res_s6   <= {DOT_ELEM_W{1'b0}};
        tree_flags_s6 <= {{(BV_FFLAGS_W - 1) {1'b0}}, sticky_s5};
      end else begin
        tree_res_s6   <= round_res;
        tree_flags_s6 <= round_flags;
      end
    end
  end

endmodule
