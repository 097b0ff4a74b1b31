// One 64-bit floating-point lane: one FP64, two FP32 or four FP16 slots
module bv_fma_lane (
    clk,
    rst_n,
    lane_a_s0,
    lane_b_s0,
    lane_c_s0,
    lane_ctl_s0,
    lane_act_s0,
    lane_sel_s0,
    lane_res_s5,
    lane_flags_s5,
    lane_cmp_s5
);

  // Shared constants, most of which this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "bv_defs.vh"
  `include "bv_fma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [BV_LANE_W-1:0] lane_a_s0;
  input wire [BV_LANE_W-1:0] lane_b_s0;
  input wire [BV_LANE_W-1:0] lane_c_s0;
  input wire [FMA_CTL_W-1:0] lane_ctl_s0;
  // Slots 2 and 3 are absent without FP16
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [FMA_LANE_SLOTS-1:0] lane_act_s0;
  input wire [FMA_LANE_SLOTS-1:0] lane_sel_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [BV_LANE_W-1:0] lane_res_s5;
  output wire [BV_FFLAGS_W-1:0] lane_flags_s5;
  output wire [FMA_LANE_SLOTS-1:0] lane_cmp_s5;

  localparam integer CW0 = (BV_HAS_FP64 != 0) ? BV_FP64_W : BV_FP32_W;

  wire [FMA_FMT_W-1:0] lw_s0 = lane_ctl_s0[FMA_CTL_LW_LSB+:FMA_FMT_W];
  reg  [FMA_FMT_W-1:0] lw_s1;
  reg  [FMA_FMT_W-1:0] lw_s2;
  reg  [FMA_FMT_W-1:0] lw_s3;
  reg  [FMA_FMT_W-1:0] lw_s4;
  reg  [FMA_FMT_W-1:0] lw_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lw_s1 <= FMA_FMT_D;
      lw_s2 <= FMA_FMT_D;
      lw_s3 <= FMA_FMT_D;
      lw_s4 <= FMA_FMT_D;
      lw_s5 <= FMA_FMT_D;
    end else begin
      lw_s1 <= lw_s0;
      lw_s2 <= lw_s1;
      lw_s3 <= lw_s2;
      lw_s4 <= lw_s3;
      lw_s5 <= lw_s4;
    end
  end

  // Slot 1 operands sit in the upper word for FP32 and the second halfword for FP16
  wire [BV_FP32_W-1:0] a1 = (lw_s0 == FMA_FMT_H) ?
      {{BV_FP16_W{1'b0}}, lane_a_s0[BV_FP16_W+:BV_FP16_W]} : lane_a_s0[BV_FP32_W+:BV_FP32_W];
  wire [BV_FP32_W-1:0] b1 = (lw_s0 == FMA_FMT_H) ?
      {{BV_FP16_W{1'b0}}, lane_b_s0[BV_FP16_W+:BV_FP16_W]} : lane_b_s0[BV_FP32_W+:BV_FP32_W];
  wire [BV_FP32_W-1:0] c1 = (lw_s0 == FMA_FMT_H) ?
      {{BV_FP16_W{1'b0}}, lane_c_s0[BV_FP16_W+:BV_FP16_W]} : lane_c_s0[BV_FP32_W+:BV_FP32_W];

  wire [CW0-1:0] res0;
  wire [BV_FP32_W-1:0] res1;
  wire [BV_FP16_W-1:0] res2;
  wire [BV_FP16_W-1:0] res3;
  wire [BV_FFLAGS_W-1:0] flags0;
  wire [BV_FFLAGS_W-1:0] flags1;
  wire [BV_FFLAGS_W-1:0] flags2;
  wire [BV_FFLAGS_W-1:0] flags3;

  bv_fma_slot #(
      .CW(CW0),
      .HAS_H(BV_HAS_FP16),
      .HAS_S(1),
      .HAS_D(BV_HAS_FP64)
  ) u_slot0 (
      .clk(clk),
      .rst_n(rst_n),
      .slot_a_s0(lane_a_s0[CW0-1:0]),
      .slot_b_s0(lane_b_s0[CW0-1:0]),
      .slot_c_s0(lane_c_s0[CW0-1:0]),
      .slot_ctl_s0(lane_ctl_s0),
      .slot_act_s0(lane_act_s0[0]),
      .slot_sel_s0(lane_sel_s0[0]),
      .slot_res_s5(res0),
      .slot_flags_s5(flags0),
      .slot_cmp_s5(lane_cmp_s5[0])
  );

  bv_fma_slot #(
      .CW(BV_FP32_W),
      .HAS_H(BV_HAS_FP16),
      .HAS_S(1),
      .HAS_D(0)
  ) u_slot1 (
      .clk(clk),
      .rst_n(rst_n),
      .slot_a_s0(a1),
      .slot_b_s0(b1),
      .slot_c_s0(c1),
      .slot_ctl_s0(lane_ctl_s0),
      .slot_act_s0(lane_act_s0[1]),
      .slot_sel_s0(lane_sel_s0[1]),
      .slot_res_s5(res1),
      .slot_flags_s5(flags1),
      .slot_cmp_s5(lane_cmp_s5[1])
  );

  // FP16 slots
  generate
    if (BV_HAS_FP16 != 0) begin : g_half
      bv_fma_slot #(
          .CW(BV_FP16_W),
          .HAS_H(1),
          .HAS_S(0),
          .HAS_D(0)
      ) u_slot2 (
          .clk(clk),
          .rst_n(rst_n),
          .slot_a_s0(lane_a_s0[2*BV_FP16_W+:BV_FP16_W]),
          .slot_b_s0(lane_b_s0[2*BV_FP16_W+:BV_FP16_W]),
          .slot_c_s0(lane_c_s0[2*BV_FP16_W+:BV_FP16_W]),
          .slot_ctl_s0(lane_ctl_s0),
          .slot_act_s0(lane_act_s0[2]),
          .slot_sel_s0(lane_sel_s0[2]),
          .slot_res_s5(res2),
          .slot_flags_s5(flags2),
          .slot_cmp_s5(lane_cmp_s5[2])
      );

      bv_fma_slot #(
          .CW(BV_FP16_W),
          .HAS_H(1),
          .HAS_S(0),
          .HAS_D(0)
      ) u_slot3 (
          .clk(clk),
          .rst_n(rst_n),
          .slot_a_s0(lane_a_s0[3*BV_FP16_W+:BV_FP16_W]),
          .slot_b_s0(lane_b_s0[3*BV_FP16_W+:BV_FP16_W]),
          .slot_c_s0(lane_c_s0[3*BV_FP16_W+:BV_FP16_W]),
          .slot_ctl_s0(lane_ctl_s0),
          .slot_act_s0(lane_act_s0[3]),
          .slot_sel_s0(lane_sel_s0[3]),
          .slot_res_s5(res3),
          .slot_flags_s5(flags3),
          .slot_cmp_s5(lane_cmp_s5[3])
      );
    end else begin : g_no_half
      assign res2 = {BV_FP16_W{1'b0}};
      assign res3 = {BV_FP16_W{1'b0}};
      assign flags2 = {BV_FFLAGS_W{1'b0}};
      assign flags3 = {BV_FFLAGS_W{1'b0}};
      assign lane_cmp_s5[3:2] = 2'd0;
    end
  endgenerate

  // Result placement
  wire [BV_LANE_W-1:0] res0_wide = {{(BV_LANE_W - CW0) {1'b0}}, res0};

  always @(*) begin
    case (lw_s5)
      FMA_FMT_D: lane_res_s5 = res0_wide;
      FMA_FMT_S: lane_res_s5 = {res1, res0_wide[BV_FP32_W-1:0]};
      default:   lane_res_s5 = {res3, res2, res1[BV_FP16_W-1:0], res0_wide[BV_FP16_W-1:0]};
    endcase
  end

  assign lane_flags_s5 = flags0 | flags1 | flags2 | flags3;

endmodule
