// bv_fma lane control encodings

// Datapath kinds
localparam integer FMA_KIND_W = 3;
localparam [2:0] FMA_KIND_ARITH = 3'd0;
localparam [2:0] FMA_KIND_I2F = 3'd1;
localparam [2:0] FMA_KIND_F2I = 3'd2;
localparam [2:0] FMA_KIND_MINMAX = 3'd3;
localparam [2:0] FMA_KIND_SGNJ = 3'd4;
localparam [2:0] FMA_KIND_CLASS = 3'd5;
localparam [2:0] FMA_KIND_MERGE = 3'd6;
localparam [2:0] FMA_KIND_CMP = 3'd7;

// Formats and integer widths, log2 of bytes
localparam integer FMA_FMT_W = 2;
localparam [1:0] FMA_FMT_B = 2'd0;
localparam [1:0] FMA_FMT_H = 2'd1;
localparam [1:0] FMA_FMT_S = 2'd2;
localparam [1:0] FMA_FMT_D = 2'd3;

// Sub-operation of the simple kinds
localparam integer FMA_MODE_W = 3;
localparam [2:0] FMA_MODE_MIN = 3'd0;
localparam [2:0] FMA_MODE_MAX = 3'd1;
localparam [2:0] FMA_MODE_SGNJ = 3'd0;
localparam [2:0] FMA_MODE_SGNJN = 3'd1;
localparam [2:0] FMA_MODE_SGNJX = 3'd2;
localparam [2:0] FMA_MODE_EQ = 3'd0;
localparam [2:0] FMA_MODE_NE = 3'd1;
localparam [2:0] FMA_MODE_LT = 3'd2;
localparam [2:0] FMA_MODE_LE = 3'd3;
localparam [2:0] FMA_MODE_GT = 3'd4;
localparam [2:0] FMA_MODE_GE = 3'd5;

// Lane control word
localparam integer FMA_CTL_KIND_LSB = 0;
localparam integer FMA_CTL_MODE_LSB = 3;
localparam integer FMA_CTL_FMT_AB_LSB = 6;
localparam integer FMA_CTL_FMT_C_LSB = 8;
localparam integer FMA_CTL_FMT_R_LSB = 10;
localparam integer FMA_CTL_RM_LSB = 12;
localparam integer FMA_CTL_ROD_BIT = 15;
localparam integer FMA_CTL_USE_PROD_BIT = 16;
localparam integer FMA_CTL_USE_ADD_BIT = 17;
localparam integer FMA_CTL_B_ONE_BIT = 18;
localparam integer FMA_CTL_NEG_PROD_BIT = 19;
localparam integer FMA_CTL_NEG_ADD_BIT = 20;
localparam integer FMA_CTL_SIGNED_BIT = 21;
localparam integer FMA_CTL_LW_LSB = 22;
localparam integer FMA_CTL_W = 24;

// Operand sources of the second and third slot inputs
localparam integer FMA_SRC_W = 2;

// Slots of one lane, one per FP16 element
localparam integer FMA_LANE_SLOTS = 4;

// Special-case and rounding controls carried from stage 2 to the rounder
localparam integer FMA_SPEC_ROD_BIT = 0;
localparam integer FMA_SPEC_INT_SIGNED_BIT = 1;
localparam integer FMA_SPEC_TO_INT_BIT = 2;
localparam integer FMA_SPEC_MISC_BIT = 3;
localparam integer FMA_SPEC_ZERO_SIGN_BIT = 4;
localparam integer FMA_SPEC_NV_BIT = 5;
localparam integer FMA_SPEC_INF_SIGN_BIT = 6;
localparam integer FMA_SPEC_INF_BIT = 7;
localparam integer FMA_SPEC_NAN_BIT = 8;
localparam integer FMA_SPEC_W = 9;

// Canonical quiet NaN, infinity and sign bit of each format, in a 64-bit word
localparam [63:0] FMA_QNAN_H = {{(64 - BV_FP16_W) {1'b0}}, BV_FP16_QNAN};
localparam [63:0] FMA_QNAN_S = {{(64 - BV_FP32_W) {1'b0}}, BV_FP32_QNAN};
localparam [63:0] FMA_QNAN_D = BV_FP64_QNAN;
localparam [63:0] FMA_INF_H = {
  {(65 - BV_FP16_W) {1'b0}}, {BV_FP16_EXP_W{1'b1}}, {BV_FP16_FRAC_W{1'b0}}
};
localparam [63:0] FMA_INF_S = {
  {(65 - BV_FP32_W) {1'b0}}, {BV_FP32_EXP_W{1'b1}}, {BV_FP32_FRAC_W{1'b0}}
};
localparam [63:0] FMA_INF_D = {1'b0, {BV_FP64_EXP_W{1'b1}}, {BV_FP64_FRAC_W{1'b0}}};
localparam [63:0] FMA_SIGN_H = 64'd1 << (BV_FP16_W - 1);
localparam [63:0] FMA_SIGN_S = 64'd1 << (BV_FP32_W - 1);
localparam [63:0] FMA_SIGN_D = 64'd1 << (BV_FP64_W - 1);
