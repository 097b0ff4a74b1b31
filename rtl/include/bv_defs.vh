// Shared sizes, encodings and build options

// Vector geometry
localparam integer BV_VLEN = 512;
localparam integer BV_ELEN = 64;
localparam integer BV_LANES = 4;
localparam integer BV_LANE_W = 64;
localparam integer BV_LANE_BYTES = BV_LANE_W / 8;
localparam integer BV_SLICE_W = BV_LANES * BV_LANE_W;
localparam integer BV_SLICE_BYTES = BV_SLICE_W / 8;
localparam integer BV_SLICES_PER_REG = BV_VLEN / BV_SLICE_W;
localparam integer BV_NUM_VREGS = 32;
localparam integer BV_VREG_IDX_W = 5;
localparam integer BV_NUM_SLICES = BV_NUM_VREGS * BV_SLICES_PER_REG;
localparam integer BV_SLICE_IDX_W = 6;
localparam integer BV_MASK_BITS_W = 32;
localparam integer BV_ELEM_IDX_W = 9;
localparam integer BV_VL_W = 10;
localparam integer BV_VSTART_W = 9;
localparam integer BV_VLENB_LOG2 = $clog2(BV_VLEN / 8);

// Sequencer tags
localparam integer BV_NUM_TAGS = 32;
localparam integer BV_TAG_W = $clog2(BV_NUM_TAGS);

// Scalar side and addresses
localparam integer BV_XLEN = 64;
localparam integer BV_XREG_IDX_W = 5;
localparam integer BV_INSN_W = 32;
localparam integer BV_INSN_VD_LSB = 7;
localparam integer BV_INSN_VS1_LSB = 15;
localparam integer BV_INSN_VS2_LSB = 20;
localparam integer BV_INSN_VM_BIT = 25;
localparam integer BV_INSN_OPCODE_LSB = 0;
localparam integer BV_INSN_OPCODE_W = 7;
localparam integer BV_INSN_FUNCT3_LSB = 12;
localparam integer BV_INSN_FUNCT3_W = 3;
localparam integer BV_INSN_FUNCT6_LSB = 26;
localparam integer BV_INSN_FUNCT6_W = 6;
localparam integer BV_INSN_MOP_LSB = 26;
localparam integer BV_INSN_MEW_BIT = 28;
localparam integer BV_INSN_NF_LSB = 29;
localparam integer BV_INSN_IMM5_W = 5;
localparam integer BV_INSN_VSETVL_BIT = 31;
localparam integer BV_INSN_VSETIVLI_BIT = 30;
localparam integer BV_INSN_ZIMM_LSB = 20;
localparam integer BV_INSN_ZIMM11_W = 11;
localparam integer BV_INSN_ZIMM10_W = 10;
localparam integer BV_VADDR_W = 64;
localparam integer BV_PADDR_W = 56;
localparam integer BV_PAGE_OFFSET_W = 12;
localparam integer BV_VPN_W = BV_VADDR_W - BV_PAGE_OFFSET_W;
localparam integer BV_PPN_W = BV_PADDR_W - BV_PAGE_OFFSET_W;

// AXI4 ports
localparam integer BV_AXI_ADDR_W = BV_PADDR_W;
localparam integer BV_AXI_DATA_W = 256;
localparam integer BV_AXI_STRB_W = BV_AXI_DATA_W / 8;
localparam integer BV_AXI_RID_W = 5;
localparam integer BV_AXI_WID_W = 1;
localparam integer BV_AXI_LEN_W = 8;
localparam integer BV_AXI_SIZE_W = 3;
localparam integer BV_AXI_BURST_W = 2;
localparam integer BV_AXI_CACHE_W = 4;
localparam integer BV_AXI_PROT_W = 3;
localparam integer BV_AXI_RESP_W = 2;
localparam [1:0] BV_AXI_RESP_OKAY = 2'd0;
localparam [1:0] BV_AXI_RESP_EXOKAY = 2'd1;
localparam [1:0] BV_AXI_RESP_SLVERR = 2'd2;
localparam [1:0] BV_AXI_RESP_DECERR = 2'd3;
localparam [1:0] BV_AXI_BURST_INCR = 2'd1;

// Dispatch response status
localparam integer BV_RSP_STATUS_W = 2;
localparam [1:0] BV_RSP_ACCEPT = 2'd0;
localparam [1:0] BV_RSP_ILLEGAL = 2'd1;
localparam [1:0] BV_RSP_FAULT = 2'd2;

// Exception causes (privileged architecture numbering)
localparam integer BV_CAUSE_W = 5;
localparam [4:0] BV_CAUSE_ILLEGAL_INSN = 5'd2;
localparam [4:0] BV_CAUSE_LOAD_MISALIGNED = 5'd4;
localparam [4:0] BV_CAUSE_LOAD_ACCESS = 5'd5;
localparam [4:0] BV_CAUSE_STORE_MISALIGNED = 5'd6;
localparam [4:0] BV_CAUSE_STORE_ACCESS = 5'd7;
localparam [4:0] BV_CAUSE_LOAD_PAGE = 5'd13;
localparam [4:0] BV_CAUSE_STORE_PAGE = 5'd15;

// Translation answers
localparam integer BV_XLT_FAULT_W = 2;
localparam [1:0] BV_XLT_OK = 2'd0;
localparam [1:0] BV_XLT_PAGE_FAULT = 2'd1;
localparam [1:0] BV_XLT_ACCESS_FAULT = 2'd2;

// Rounding modes
localparam integer BV_RM_W = 3;
localparam [2:0] BV_RM_RNE = 3'd0;
localparam [2:0] BV_RM_RTZ = 3'd1;
localparam [2:0] BV_RM_RDN = 3'd2;
localparam [2:0] BV_RM_RUP = 3'd3;
localparam [2:0] BV_RM_RMM = 3'd4;
localparam [2:0] BV_RM_DYN = 3'd7;
localparam integer BV_VXRM_W = 2;
localparam [1:0] BV_VXRM_RNU = 2'd0;
localparam [1:0] BV_VXRM_RNE = 2'd1;
localparam [1:0] BV_VXRM_RDN = 2'd2;
localparam [1:0] BV_VXRM_ROD = 2'd3;

// Accrued flags, fflags bit positions
localparam integer BV_FFLAGS_W = 5;
localparam integer BV_FLAG_NX = 0;
localparam integer BV_FLAG_UF = 1;
localparam integer BV_FLAG_OF = 2;
localparam integer BV_FLAG_DZ = 3;
localparam integer BV_FLAG_NV = 4;

// IEEE formats: width, exponent and fraction fields, exponent bias and canonical NaN.
// The sign is the top bit and the exponent field sits just above the fraction.
localparam integer BV_FP16_W = 16;
localparam integer BV_FP16_EXP_W = 5;
localparam integer BV_FP16_FRAC_W = 10;
localparam integer BV_FP16_BIAS = 15;
localparam integer BV_FP32_W = 32;
localparam integer BV_FP32_EXP_W = 8;
localparam integer BV_FP32_FRAC_W = 23;
localparam integer BV_FP32_BIAS = 127;
localparam integer BV_FP64_W = 64;
localparam integer BV_FP64_EXP_W = 11;
localparam integer BV_FP64_FRAC_W = 52;
localparam integer BV_FP64_BIAS = 1023;
localparam [BV_FP16_W-1:0] BV_FP16_QNAN = {
  1'b0, {(BV_FP16_EXP_W + 1) {1'b1}}, {(BV_FP16_FRAC_W - 1) {1'b0}}
};
localparam [BV_FP32_W-1:0] BV_FP32_QNAN = {
  1'b0, {(BV_FP32_EXP_W + 1) {1'b1}}, {(BV_FP32_FRAC_W - 1) {1'b0}}
};
localparam [BV_FP64_W-1:0] BV_FP64_QNAN = {
  1'b0, {(BV_FP64_EXP_W + 1) {1'b1}}, {(BV_FP64_FRAC_W - 1) {1'b0}}
};

// Element widths as log2 of bytes (vtype vsew encoding)
localparam integer BV_SEW_W = 2;
localparam [1:0] BV_SEW_8 = 2'd0;
localparam [1:0] BV_SEW_16 = 2'd1;
localparam [1:0] BV_SEW_32 = 2'd2;
localparam [1:0] BV_SEW_64 = 2'd3;
localparam integer BV_LMUL_W = 3;
localparam integer BV_VTYPE_FIELD_W = 8;
localparam integer BV_VTYPE_VLMUL_LSB = 0;
localparam integer BV_VTYPE_VSEW_LSB = 3;
localparam integer BV_VTYPE_VSEW_W = 3;

// Build options, removed by defining BV_NO_FP64, BV_NO_FP16 or BV_NO_DOT
`ifdef BV_NO_FP64
localparam integer BV_HAS_FP64 = 0;
`else
localparam integer BV_HAS_FP64 = 1;
`endif
`ifdef BV_NO_FP16
localparam integer BV_HAS_FP16 = 0;
`else
localparam integer BV_HAS_FP16 = 1;
`endif
`ifdef BV_NO_DOT
localparam integer BV_HAS_DOT = 0;
`else
localparam integer BV_HAS_DOT = 1;
`endif
