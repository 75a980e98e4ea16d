// AXI register map, STATUS fields and the update bus spacing

// byte offsets in the 4 KB region
localparam FR_AXI_ADDR_W = 12;
localparam FR_AXI_ID = 12'h000;
localparam FR_AXI_STATUS = 12'h004;
localparam FR_AXI_IN_TAKEN = 12'h008;
localparam FR_AXI_IMAGE = 12'h010;
localparam FR_AXI_IMAGE_WORDS = 4;
localparam FR_AXI_UPDATE = 12'h020;
localparam FR_AXI_SEG_VIEW = 12'h100;
localparam FR_AXI_SEG_STRIDE = 12'h020;
localparam FR_AXI_SEG_WORDS = 8;
localparam FR_AXI_PKT_IN = 12'h800;
localparam FR_AXI_PKT_IN_LAST = 12'hBFC;
localparam FR_AXI_PKT_OUT = 12'hC00;
localparam FR_AXI_PKT_OUT_LAST = 12'hFFC;

// STATUS register
localparam FR_AXI_ST_IN_FREE_LSB = 0;
localparam FR_AXI_ST_IN_FREE_W = 8;
localparam FR_AXI_ST_OUT_HELD_LSB = 8;
localparam FR_AXI_ST_OUT_HELD_W = 9;
localparam FR_AXI_ST_SOURCE = 24;
localparam FR_AXI_ST_KEEP = 25;
localparam FR_AXI_ST_PENDING = 26;
localparam FR_AXI_ST_LBIST_BUSY = 27;
localparam FR_AXI_ST_CREDIT_WAIT = 28;

// IN_TAKEN register
localparam FR_AXI_IN_TAKEN_W = 16;

// UPDATE register: the segment number in the low bits
localparam FR_AXI_UPDATE_SEG_W = 3;

// AXI burst types and responses
localparam FR_AXI_BURST_FIXED = 2'b00;
localparam FR_AXI_BURST_INCR = 2'b01;
localparam FR_AXI_BURST_WRAP = 2'b10;
localparam FR_AXI_SIZE_WORD = 3'b010;
localparam FR_AXI_RESP_OKAY = 2'b00;
localparam FR_AXI_RESP_SLVERR = 2'b10;

// update bus: clk cycles from one update pulse to the next, at least
localparam FR_UPD_GAP = 4;

// PKT_OUT and PKT_IN depths, defaults of the fr_top parameters
localparam FR_AXI_RET_DEPTH = 32;
localparam FR_AXI_RET_MAX = 256;
localparam FR_AXI_RET_W = 9;
localparam FR_AXI_IN_DEPTH = 4;
