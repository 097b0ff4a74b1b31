// bv_imul lane control word, carried down the multiply pipeline
localparam integer IMUL_CTL_VXRM_LSB = 0;
localparam integer IMUL_CTL_ACC_BIT = 2;
localparam integer IMUL_CTL_NEG_BIT = 3;
localparam integer IMUL_CTL_SMUL_BIT = 4;
localparam integer IMUL_CTL_HIGH_BIT = 5;
localparam integer IMUL_CTL_SGN_B_BIT = 6;
localparam integer IMUL_CTL_SGN_A_BIT = 7;
localparam integer IMUL_CTL_LW_LSB = 8;
localparam integer IMUL_CTL_W = 10;
