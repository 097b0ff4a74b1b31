// Dispatch-internal sizes

// Decode word of the integer and FP forms: twenty flags, the unit, operation and SEW,
// the scalar, the micro-op vl and vstart, three element widths and range kinds, and the
// register count of a whole-register move
localparam integer BV_DISP_DEC_FLAGS = 20;
localparam integer BV_DISP_DEC_W = BV_DISP_DEC_FLAGS + BV_UNIT_W + BV_UOP_OP_W + BV_SEW_W +
    BV_XLEN + BV_VL_W + BV_VSTART_W + 3 * BV_DESC_U_W + 3 * BV_RANGE_W + BV_LMUL_W;

// Register groups: slice offsets inside a group of up to eight registers, a pair of
// them (first and last), register counts up to eight and segment spans up to 64
localparam integer BV_DISP_OFF_W = 4;
localparam integer BV_DISP_OFFS_W = 2 * BV_DISP_OFF_W;
localparam integer BV_DISP_REGS_W = 4;
localparam integer BV_DISP_SPAN_W = 8;

// Micro-op vl of a scalar move, which runs on element 0 only
localparam [BV_VL_W-1:0] BV_DISP_VL_ONE = 1;
