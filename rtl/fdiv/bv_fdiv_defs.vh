// bv_fdiv widths

// Element slots of one lane, one per FP16 element
localparam integer FDIV_LANE_SLOTS = 4;
localparam integer FDIV_SLOT_IDX_W = 2;

// Unbiased exponent inside the core, wide enough for FP64 subnormal quotients
localparam integer FDIV_EXP_W = 14;
