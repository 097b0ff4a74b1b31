// Load/store unit local sizes and encodings

localparam integer LSU_OPS = 8;
localparam integer LSU_OP_W = 3;
localparam integer LSU_LRB_ENTRIES = 32;
localparam integer LSU_LRB_ID_W = 5;
localparam integer LSU_PAGEQ_DEPTH = 16;
localparam integer LSU_UTLB_ENTRIES = 16;
localparam integer LSU_MAX_WRITES = 16;
localparam integer LSU_OFF_W = 12;
localparam integer LSU_BYTES_W = 10;

// page slot of an op
localparam [1:0] LSU_SLOT_PEND = 2'd0;
localparam [1:0] LSU_SLOT_OK = 2'd1;
localparam [1:0] LSU_SLOT_SKIP = 2'd2;
localparam [1:0] LSU_SLOT_STOP = 2'd3;

// load drain descriptor
localparam integer LSU_DESC_W = 38;
// load mask descriptor
localparam integer LSU_MDESC_W = 14;
