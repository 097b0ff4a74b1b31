// Decode feeding one integer lane, for the equivalence proofs of decode mutants.
// In bv_ialu the lane control word only passes through the micro-op queue and the
// stage 1 register on its way from the decoder to the four identical lanes, so a
// decode fault that leaves every lane output and every other decode output unchanged
// from reset leaves the unit's ports unchanged too.
module bv_ialu_ctl_lane (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 5:0] op,
    input  wire [ 1:0] sew,
    input  wire        vd_wide,
    input  wire        vs2_wide,
    input  wire        vm,
    input  wire [ 1:0] vxrm,
    input  wire [63:0] lane_a,
    input  wire [63:0] lane_b,
    input  wire [ 7:0] lane_vbit,
    output wire [ 1:0] lw,
    output wire [ 1:0] ratio_a,
    output wire        ratio_b,
    output wire        sgn_a,
    output wire        sgn_b,
    output wire        narrow_out,
    output wire        mask_dst,
    output wire        v0_data,
    output wire [63:0] lane_res,
    output wire [ 7:0] lane_bits,
    output wire [ 7:0] lane_sat
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bv_ialu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [IALU_CTL_W-1:0] ctl;

  bv_ialu_decode u_decode (
      .op        (op),
      .sew       (sew),
      .vd_wide   (vd_wide),
      .vs2_wide  (vs2_wide),
      .vm        (vm),
      .vxrm      (vxrm),
      .ctl       (ctl),
      .lw        (lw),
      .ratio_a   (ratio_a),
      .ratio_b   (ratio_b),
      .sgn_a     (sgn_a),
      .sgn_b     (sgn_b),
      .narrow_out(narrow_out),
      .mask_dst  (mask_dst),
      .v0_data   (v0_data)
  );

  bv_ialu_lane u_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .lane_a_s1   (lane_a),
      .lane_b_s1   (lane_b),
      .lane_vbit_s1(lane_vbit),
      .lane_ctl_s1 (ctl),
      .lane_res_s3 (lane_res),
      .lane_bits_s3(lane_bits),
      .lane_sat_s3 (lane_sat)
  );

endmodule
