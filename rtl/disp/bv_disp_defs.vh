// Dispatch-internal sizes

// Decode word of the integer and FP forms: twenty flags, the unit, operation and SEW,
// the scalar, the micro-op vl and vstart, three element widths and range kinds, and the
// register count of a whole-register move
localparam integer BV_DISP_DEC_FLAGS = 20;
localparam integer BV_DISP_DEC_W = BV_DISP_DEC_FLAGS + BV_UNIT_W + BV_UOP_OP_W + BV_SEW_W +
    BV_XLEN + BV_VL_W + BV_VSTART_W + 3 * BV_DESC_U_W + 3 * BV_RANGE_W + BV_LMUL_W;

// Dispatch queue entries
localparam integer BV_DISP_QUEUE_DEPTH = 16;

// Register groups: slice offsets inside a group of up to eight registers, a pair of
// them (first and last), register counts up to eight and segment spans up to 64
localparam integer BV_DISP_GROUP_MAX = 8;
localparam integer BV_DISP_OFF_W = $clog2(BV_DISP_GROUP_MAX * BV_SLICES_PER_REG);
localparam integer BV_DISP_OFFS_W = 2 * BV_DISP_OFF_W;
localparam integer BV_DISP_REGS_W = $clog2(BV_DISP_GROUP_MAX + 1);
localparam integer BV_DISP_SPAN_W = 8;

// EMUL limits as log2, and the element widths of the operand descriptors: u is log2 of
// the element bytes (BV_DISP_U_MASK for mask bits) and ewb log2 of the element bits
// (BV_DISP_EWB_MASK for a mask)
localparam signed [BV_DESC_EMUL_W-1:0] BV_DISP_EMUL_MIN = -3;
localparam signed [BV_DESC_EMUL_W-1:0] BV_DISP_EMUL_MAX = 3;
localparam [BV_DESC_U_W-1:0] BV_DISP_U_8 = 3'd0;
localparam [BV_DESC_U_W-1:0] BV_DISP_U_16 = 3'd1;
localparam [BV_DESC_U_W-1:0] BV_DISP_U_32 = 3'd2;
localparam [BV_DESC_U_W-1:0] BV_DISP_U_64 = 3'd3;
localparam [BV_DESC_U_W-1:0] BV_DISP_U_MASK = 3'd5;
localparam [BV_DESC_EWB_W-1:0] BV_DISP_EWB_MASK = 3'd0;
localparam integer BV_DISP_BYTE_BITS_LOG2 = 3;

// Slice of an element: its index shifted right by log2(slice bytes) - u, or by log2(slice
// bits) for a mask bit
localparam integer BV_DISP_SLICE_BYTES_LOG2 = $clog2(BV_SLICE_BYTES);
localparam integer BV_DISP_SLICE_BITS_LOG2 = $clog2(BV_SLICE_W);
localparam integer BV_DISP_REG_SLICES_LOG2 = $clog2(BV_SLICES_PER_REG);

// Micro-op vl of a scalar move, which runs on element 0 only
localparam [BV_VL_W-1:0] BV_DISP_VL_ONE = 1;

// Elements in one vfdot4 sum and in one vftrv4 vertex, as log2
localparam integer BV_DISP_DOT_TERMS_LOG2 = 2;
