// bv_ialu internal encodings

// Result classes
localparam integer IALU_CLS_W = 4;
localparam [3:0] IALU_CLS_ADD = 4'd0;
localparam [3:0] IALU_CLS_SAT = 4'd1;
localparam [3:0] IALU_CLS_AVG = 4'd2;
localparam [3:0] IALU_CLS_LOGIC = 4'd3;
localparam [3:0] IALU_CLS_SHIFT = 4'd4;
localparam [3:0] IALU_CLS_SSHIFT = 4'd5;
localparam [3:0] IALU_CLS_NARROW = 4'd6;
localparam [3:0] IALU_CLS_MINMAX = 4'd7;
localparam [3:0] IALU_CLS_CMP = 4'd8;
localparam [3:0] IALU_CLS_CARRY = 4'd9;
localparam [3:0] IALU_CLS_MERGE = 4'd10;
localparam [3:0] IALU_CLS_MOVE = 4'd11;

// Sub-operations
localparam integer IALU_SUB_W = 3;
localparam [2:0] IALU_SUB_AND = 3'd0;
localparam [2:0] IALU_SUB_OR = 3'd1;
localparam [2:0] IALU_SUB_XOR = 3'd2;
localparam [2:0] IALU_SUB_LEFT = 3'd0;
localparam [2:0] IALU_SUB_RIGHT = 3'd1;
localparam [2:0] IALU_SUB_MIN = 3'd0;
localparam [2:0] IALU_SUB_MAX = 3'd1;
localparam [2:0] IALU_SUB_EQ = 3'd0;
localparam [2:0] IALU_SUB_NE = 3'd1;
localparam [2:0] IALU_SUB_LT = 3'd2;
localparam [2:0] IALU_SUB_LE = 3'd3;
localparam [2:0] IALU_SUB_GT = 3'd4;

// Carry-in sources
localparam integer IALU_CIN_W = 2;
localparam [1:0] IALU_CIN_ZERO = 2'd0;
localparam [1:0] IALU_CIN_ONE = 2'd1;
localparam [1:0] IALU_CIN_V0 = 2'd2;
localparam [1:0] IALU_CIN_NOT_V0 = 2'd3;

// Fixed-point rounding modes (vxrm)
localparam [1:0] IALU_RM_RNU = 2'd0;
localparam [1:0] IALU_RM_RNE = 2'd1;
localparam [1:0] IALU_RM_RDN = 2'd2;
localparam [1:0] IALU_RM_ROD = 2'd3;

// Lane control word
localparam integer IALU_CTL_CLS_LSB = 0;
localparam integer IALU_CTL_SUB_LSB = 4;
localparam integer IALU_CTL_CIN_LSB = 7;
localparam integer IALU_CTL_LW_LSB = 9;
localparam integer IALU_CTL_VXRM_LSB = 11;
localparam integer IALU_CTL_SGN_BIT = 13;
localparam integer IALU_CTL_INV_BIT = 14;
localparam integer IALU_CTL_SWAP_BIT = 15;
localparam integer IALU_CTL_RND_BIT = 16;
localparam integer IALU_CTL_CLIP_BIT = 17;
localparam integer IALU_CTL_ALL_BIT = 18;
localparam integer IALU_CTL_W = 19;

// Operand routing: log2 of the widening ratio and the part of the source slice
localparam integer IALU_RATIO_W = 2;
localparam integer IALU_PART_W = 3;
