// TAP instructions and segment network map

localparam FR_IR_W = 4;
localparam [3:0] FR_IR_CAPTURE = 4'b0001;
localparam [3:0] FR_IR_IDCODE = 4'b0001;
localparam [3:0] FR_IR_SEGNET = 4'b1000;
localparam [3:0] FR_IR_SNAPSHOT = 4'b1001;
localparam [3:0] FR_IR_BYPASS = 4'b1111;

// segments, numbered from the TDO end of the network
localparam FR_SEG_TOP = 0;
localparam FR_SEG_HOST = 1;
localparam FR_SEG_CAP = 2;
localparam FR_SEG_MBIST = 3;
localparam FR_SEG_BIRA = 4;
localparam FR_SEG_FUSE = 5;
localparam FR_SEG_LBIST = 6;
localparam FR_NUM_SEGS = 7;

// segment lengths; write fields sit at the low end of each segment
localparam FR_SEG_TOP_W = 32;
localparam FR_SEG_TOP_WR_W = 1;
localparam FR_SEG_HOST_W = 64;
localparam FR_SEG_HOST_WR_W = 4;
localparam FR_SEG_CAP_W = 64;
localparam FR_SEG_CAP_WR_W = 53;
localparam FR_SEG_MBIST_W = 96;
localparam FR_SEG_MBIST_WR_W = 62;
localparam FR_SEG_BIRA_W = 96;
localparam FR_SEG_BIRA_WR_W = 4;
localparam FR_SEG_FUSE_W = 64;
localparam FR_SEG_FUSE_WR_W = 14;
localparam FR_SEG_LBIST_W = 176;
localparam FR_SEG_LBIST_WR_W = 114;
localparam FR_SEG_WR_MAX = 114;

// top control and status
localparam FR_TOP_CLEAR = 0;
localparam FR_TOP_UPD_COUNT_LSB = 4;
localparam FR_TOP_UPD_COUNT_W = 4;
localparam FR_TOP_CLK_RESET_SEEN = 8;
localparam FR_TOP_REPAIR_DONE = 9;
localparam FR_TOP_MBIST_BUSY = 10;
localparam FR_TOP_MBIST_DONE = 11;
localparam FR_TOP_MBIST_FAIL = 12;
localparam FR_TOP_UNREPAIRABLE = 13;
localparam FR_TOP_FUSE_FULL = 14;
localparam FR_TOP_FUSE_PROG_ERR = 15;
localparam FR_TOP_FUSE_FLAG = 16;
localparam FR_TOP_SCAN_FAIL = 17;
localparam FR_TOP_CAP_FAULT = 18;
localparam FR_TOP_HOST_UNCONFIGURED = 19;
localparam FR_TOP_HOST_RESYNC = 20;
localparam FR_TOP_REFUSED = 21;
localparam FR_TOP_PENDING = 22;
localparam FR_TOP_LBIST_BUSY = 23;
localparam FR_TOP_LBIST_FAIL = 24;

// host
localparam FR_HOST_CLEAR_COUNTERS = 0;
localparam FR_HOST_FORCE_UNCONFIGURED = 1;
localparam FR_HOST_SOURCE = 2;
localparam FR_HOST_KEEP = 3;
localparam FR_HOST_DROP_LSB = 8;
localparam FR_HOST_DROP_W = 8;
localparam FR_HOST_PENDING = 56;
localparam FR_HOST_UNCONFIGURED = 57;
localparam FR_HOST_RESYNC = 58;
localparam FR_HOST_HOLD = 59;
localparam FR_HOST_SOURCE_ACTIVE = 60;
localparam FR_HOST_KEEP_ACTIVE = 61;
localparam FR_HOST_CREDIT_WAIT = 62;

// host SOURCE values
localparam FR_HOST_SOURCE_PADS = 0;
localparam FR_HOST_SOURCE_AXI = 1;

// capture sequencer
localparam FR_CAP_SETTLE_LSB = 0;
localparam FR_CAP_SETTLE_W = 8;
localparam FR_CAP_WINDOW_LSB = 8;
localparam FR_CAP_WINDOW_W = 8;
localparam FR_CAP_TIMEOUT_LSB = 16;
localparam FR_CAP_TIMEOUT_W = 12;
localparam FR_CAP_RELEASE_LSB = 28;
localparam FR_CAP_RELEASE_W = 12;
localparam FR_CAP_DOMAIN_EN_LSB = 40;
localparam FR_CAP_DOMAIN_EN_W = 4;
localparam FR_CAP_PULSES_LSB = 44;
localparam FR_CAP_PULSES_W = 8;
localparam FR_CAP_CLEAR = 52;
localparam FR_CAP_DEAD_LSB = 56;
localparam FR_CAP_DEAD_W = 4;
localparam FR_CAP_TIMEOUT_STICKY = 60;
localparam FR_CAP_PENDING = 61;
localparam FR_CAP_BUSY = 62;

// capture sequencer reset values
localparam FR_CAP_SETTLE_RESET = 1;
localparam FR_CAP_WINDOW_RESET = 1;
localparam FR_CAP_TIMEOUT_RESET = 100;
localparam FR_CAP_RELEASE_RESET = 100;
localparam FR_CAP_DOMAIN_EN_RESET = 15;

// MBIST control, instruction store and background
localparam FR_MB_START = 0;
localparam FR_MB_INS_WRITE = 5;
localparam FR_MB_INS_ADDR_LSB = 6;
localparam FR_MB_INS_ADDR_W = 4;
localparam FR_MB_INS_DATA_LSB = 10;
localparam FR_MB_INS_DATA_W = 16;
localparam FR_MB_BG_WRITE = 26;
localparam FR_MB_BG_INDEX_LSB = 27;
localparam FR_MB_BG_INDEX_W = 3;
localparam FR_MB_BG_DATA_LSB = 30;
localparam FR_MB_BG_DATA_W = 32;
localparam FR_MB_BUSY = 62;
localparam FR_MB_DONE = 63;
localparam FR_MB_FAIL = 64;
localparam FR_MB_REFUSED = 65;
localparam FR_MB_STEP_LSB = 66;
localparam FR_MB_STEP_W = 4;
localparam FR_MB_MEM_FAIL_LSB = 70;
localparam FR_MB_MEM_FAIL_W = 16;

// BIRA results and repair image
localparam FR_BR_MEM_SEL_LSB = 0;
localparam FR_BR_MEM_SEL_W = 4;
localparam FR_BR_STATUS_LSB = 4;
localparam FR_BR_STATUS_W = 32;
localparam FR_BR_REPAIR_LSB = 36;
localparam FR_BR_REPAIR_W = 44;
localparam FR_BR_CHANGED = 80;
localparam FR_BR_FLAG = 81;

// fuse control and status
localparam FR_FU_PROGRAM = 0;
localparam FR_FU_RELOAD = 1;
localparam FR_FU_PULSE_LSB = 2;
localparam FR_FU_PULSE_W = 8;
localparam FR_FU_SENSE_LSB = 10;
localparam FR_FU_SENSE_W = 4;
localparam FR_FU_BUSY = 14;
localparam FR_FU_FULL = 15;
localparam FR_FU_PROG_ERR = 16;
localparam FR_FU_REFUSED = 17;
localparam FR_FU_REPAIR_DONE = 18;
localparam FR_FU_RECORDS_LSB = 19;
localparam FR_FU_RECORDS_W = 6;
localparam FR_FU_FLAGS_LSB = 25;
localparam FR_FU_FLAGS_W = 16;

// fuse reset values
localparam FR_FU_PULSE_RESET = 20;
localparam FR_FU_SENSE_RESET = 2;

// logic BIST
localparam FR_LB_START = 0;
localparam FR_LB_ABORT = 1;
localparam FR_LB_PATTERNS_LSB = 2;
localparam FR_LB_PATTERNS_W = 16;
localparam FR_LB_SEED_LSB = 18;
localparam FR_LB_SEED_W = 64;
localparam FR_LB_EXPECTED_LSB = 82;
localparam FR_LB_EXPECTED_W = 32;
localparam FR_LB_BUSY = 114;
localparam FR_LB_PENDING = 115;
localparam FR_LB_DONE = 116;
localparam FR_LB_PASS = 117;
localparam FR_LB_FAIL = 118;
localparam FR_LB_REFUSED = 119;
localparam FR_LB_ABORTED = 120;
localparam FR_LB_CAP_FAULT = 121;
localparam FR_LB_COMPLETED_LSB = 122;
localparam FR_LB_COMPLETED_W = 16;
localparam FR_LB_SIGNATURE_LSB = 138;
localparam FR_LB_SIGNATURE_W = 32;
