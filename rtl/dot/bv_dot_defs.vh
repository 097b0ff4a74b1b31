// bv_dot source formats
localparam integer DOT_FMT_W = 2;
localparam [1:0] DOT_FMT_FP32 = 2'd0;
localparam [1:0] DOT_FMT_FP16 = 2'd1;
localparam [1:0] DOT_FMT_BF16 = 2'd2;

// Trees, operands and the alignment window
localparam integer DOT_TREES = 4;
localparam integer DOT_TERMS = 4;
localparam integer DOT_ELEM_W = 32;
localparam integer DOT_GROUP_W = DOT_TERMS * DOT_ELEM_W;
localparam integer DOT_EXP_W = 10;
localparam integer DOT_SIG_W = 24;
localparam integer DOT_PROD_W = 2 * DOT_SIG_W;
localparam integer DOT_WINDOW_W = 96;
localparam integer DOT_SHIFT_W = 7;
localparam integer DOT_TERM_W = DOT_WINDOW_W + 4;
localparam integer DOT_MAG_W = DOT_TERM_W - 1;
