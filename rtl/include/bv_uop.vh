// Micro-op layout and unit operation codes, shared by every unit

// Execution units
localparam integer BV_UNIT_W = 3;
localparam [2:0] BV_UNIT_IALU = 3'd0;
localparam [2:0] BV_UNIT_IMUL = 3'd1;
localparam [2:0] BV_UNIT_FMA = 3'd2;
localparam [2:0] BV_UNIT_FDIV = 3'd3;
localparam [2:0] BV_UNIT_DOT = 3'd4;
localparam [2:0] BV_UNIT_PERM = 3'd5;
localparam [2:0] BV_UNIT_LD = 3'd6;
localparam [2:0] BV_UNIT_ST = 3'd7;
localparam integer BV_NUM_ALU_UNITS = 6;

// Field widths
localparam integer BV_UOP_OP_W = 6;
localparam integer BV_UOP_MOP_W = 2;
localparam integer BV_UOP_UMOP_W = 5;
localparam integer BV_UOP_NF_W = 3;

// Field positions
localparam integer BV_UOP_UNIT_LSB = 0;
localparam integer BV_UOP_OP_LSB = 3;
localparam integer BV_UOP_SEW_LSB = 9;
localparam integer BV_UOP_LMUL_LSB = 11;
localparam integer BV_UOP_VD_LSB = 14;
localparam integer BV_UOP_VS1_LSB = 19;
localparam integer BV_UOP_VS2_LSB = 24;
localparam integer BV_UOP_VM_BIT = 29;
localparam integer BV_UOP_VD_WIDE_BIT = 30;
localparam integer BV_UOP_VS2_WIDE_BIT = 31;
localparam integer BV_UOP_VS1_EN_BIT = 32;
localparam integer BV_UOP_VS2_EN_BIT = 33;
localparam integer BV_UOP_VD_RD_BIT = 34;
localparam integer BV_UOP_VD_WR_BIT = 35;
localparam integer BV_UOP_SCALAR_EN_BIT = 36;
localparam integer BV_UOP_XD_BIT = 37;
localparam integer BV_UOP_VL_LSB = 38;
localparam integer BV_UOP_VSTART_LSB = 48;
localparam integer BV_UOP_FRM_LSB = 57;
localparam integer BV_UOP_VXRM_LSB = 60;
localparam integer BV_UOP_MOP_LSB = 62;
localparam integer BV_UOP_UMOP_LSB = 64;
localparam integer BV_UOP_NF_LSB = 69;
localparam integer BV_UOP_EEW_LSB = 72;
localparam integer BV_UOP_SCALAR_LSB = 74;
localparam integer BV_UOP_SCALAR2_LSB = 138;
localparam integer BV_UOP_RDSET_LSB = 202;
localparam integer BV_UOP_WRSET_LSB = 266;
localparam integer BV_UOP_W = 330;

// Memory addressing modes (mop) and unit-stride variants (lumop, sumop)
localparam [1:0] BV_MOP_UNIT = 2'd0;
localparam [1:0] BV_MOP_INDEX_UNORD = 2'd1;
localparam [1:0] BV_MOP_STRIDE = 2'd2;
localparam [1:0] BV_MOP_INDEX_ORD = 2'd3;
localparam [4:0] BV_UMOP_NORMAL = 5'h00;
localparam [4:0] BV_UMOP_WHOLE = 5'h08;
localparam [4:0] BV_UMOP_MASK = 5'h0b;
localparam [4:0] BV_UMOP_FF = 5'h10;

// bv_fma operations
localparam [5:0] BV_FMA_ADD = 6'd0;
localparam [5:0] BV_FMA_SUB = 6'd1;
localparam [5:0] BV_FMA_RSUB = 6'd2;
localparam [5:0] BV_FMA_MUL = 6'd3;
localparam [5:0] BV_FMA_MACC = 6'd4;
localparam [5:0] BV_FMA_NMACC = 6'd5;
localparam [5:0] BV_FMA_MSAC = 6'd6;
localparam [5:0] BV_FMA_NMSAC = 6'd7;
localparam [5:0] BV_FMA_MADD = 6'd8;
localparam [5:0] BV_FMA_NMADD = 6'd9;
localparam [5:0] BV_FMA_MSUB = 6'd10;
localparam [5:0] BV_FMA_NMSUB = 6'd11;
localparam [5:0] BV_FMA_MIN = 6'd12;
localparam [5:0] BV_FMA_MAX = 6'd13;
localparam [5:0] BV_FMA_SGNJ = 6'd14;
localparam [5:0] BV_FMA_SGNJN = 6'd15;
localparam [5:0] BV_FMA_SGNJX = 6'd16;
localparam [5:0] BV_FMA_CLASS = 6'd17;
localparam [5:0] BV_FMA_MERGE = 6'd18;
localparam [5:0] BV_FMA_FEQ = 6'd19;
localparam [5:0] BV_FMA_FNE = 6'd20;
localparam [5:0] BV_FMA_FLT = 6'd21;
localparam [5:0] BV_FMA_FLE = 6'd22;
localparam [5:0] BV_FMA_FGT = 6'd23;
localparam [5:0] BV_FMA_FGE = 6'd24;
localparam [5:0] BV_FMA_CVT_XU_F = 6'd25;
localparam [5:0] BV_FMA_CVT_X_F = 6'd26;
localparam [5:0] BV_FMA_CVT_RTZ_XU_F = 6'd27;
localparam [5:0] BV_FMA_CVT_RTZ_X_F = 6'd28;
localparam [5:0] BV_FMA_CVT_F_XU = 6'd29;
localparam [5:0] BV_FMA_CVT_F_X = 6'd30;
localparam [5:0] BV_FMA_CVT_F_F = 6'd31;
localparam [5:0] BV_FMA_CVT_ROD_F_F = 6'd32;
