// bv_dot source formats
localparam integer DOT_FMT_W = 2;
localparam [1:0] DOT_FMT_FP32 = 2'd0;
localparam [1:0] DOT_FMT_FP16 = 2'd1;
localparam [1:0] DOT_FMT_BF16 = 2'd2;
