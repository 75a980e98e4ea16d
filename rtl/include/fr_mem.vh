// Memory test and repair formats: memory list, March instruction,
// repair image, fuse record, OTP interface

localparam FR_NUM_GROUPS = 4;
localparam FR_GROUP_W = 2;
localparam FR_MAX_MEMS = 16;
localparam FR_MEM_IDX_W = 4;
localparam FR_MAX_STEPS = 16;
localparam FR_STEP_W = 4;

// largest memory
localparam FR_DATA_MAX = 144;
localparam FR_ROW_W = 11;
localparam FR_COL_W = 4;
localparam FR_ADDR_W = 13;
localparam FR_PCOL_W = 8;
localparam FR_SPARE_ROWS = 2;
localparam FR_SPARE_COLS = 2;

// memory list entry, one 32-bit entry per memory, entry i at [32*i +: 32]
localparam FR_ML_ENTRY_W = 32;
localparam FR_ML_ROWS_LSB = 0;
localparam FR_ML_ROWS_W = 12;
localparam FR_ML_COLB_LSB = 12;
localparam FR_ML_COLB_W = 3;
localparam FR_ML_WIDTH_LSB = 16;
localparam FR_ML_WIDTH_W = 8;
localparam FR_ML_LAT2 = 24;
localparam FR_ML_GROUP_LSB = 25;
localparam FR_ML_GROUP_W = 2;

// March instruction
localparam FR_INS_W = 16;
localparam FR_INS_DEPTH = 16;
localparam FR_INS_ADDR_W = 4;
localparam FR_INS_NOPS_LSB = 0;
localparam FR_INS_NOPS_W = 2;
localparam FR_INS_OPS_LSB = 2;
localparam FR_INS_MAX_OPS = 4;
localparam FR_INS_OP_READ = 0;
localparam FR_INS_OP_INV = 1;
localparam FR_INS_DOWN = 10;
localparam FR_INS_COLFAST = 11;
localparam FR_INS_BG_LSB = 12;
localparam FR_INS_BG_W = 2;
localparam FR_INS_END = 14;

// background kinds
localparam [1:0] FR_BG_SOLID = 2'd0;
localparam [1:0] FR_BG_CHECKER = 2'd1;
localparam [1:0] FR_BG_ROW_STRIPE = 2'd2;
localparam [1:0] FR_BG_COL_STRIPE = 2'd3;
localparam FR_BG_WORDS = 5;
localparam FR_BG_WORD_IDX_W = 3;

// repair image of one memory, sized for the largest memory
localparam FR_REP_C0_VALID = 0;
localparam FR_REP_C0_LSB = 1;
localparam FR_REP_C1_VALID = 9;
localparam FR_REP_C1_LSB = 10;
localparam FR_REP_R0_VALID = 18;
localparam FR_REP_R0_LSB = 19;
localparam FR_REP_R1_VALID = 30;
localparam FR_REP_R1_LSB = 31;
localparam FR_REP_R0_BAD = 42;
localparam FR_REP_R1_BAD = 43;
localparam FR_REP_W = 44;

// BIRA result per memory
localparam [1:0] FR_BR_UNTESTED = 2'd0;
localparam [1:0] FR_BR_CLEAN = 2'd1;
localparam [1:0] FR_BR_REPAIRED = 2'd2;
localparam [1:0] FR_BR_UNREPAIRABLE = 2'd3;

// fuse record, packed from array bit 0 in FR_REC_W slots
localparam FR_REC_START = 0;
localparam FR_REC_PASS = 1;
localparam FR_REC_SKIP_LSB = 2;
localparam FR_REC_SKIP_W = 4;
localparam FR_REC_HCHK_LSB = 6;
localparam FR_REC_HCHK_W = 4;
localparam FR_REC_REP_LSB = 10;
localparam FR_REC_CRC_LSB = 54;
localparam FR_REC_W = 70;
localparam FR_REC_SLOTS = 58;
localparam FR_REC_SLOT_W = 6;
localparam FR_REC_HDR_BITS = 6;
localparam FR_REC_CRC_MSG_BITS = 58;

// header check CRC-4: poly x^4+x+1, init 0, record bits 0 to 5 in order
localparam [3:0] FR_CRC4_POLY = 4'h3;
localparam [3:0] FR_CRC4_INIT = 4'h0;

// record CRC-16: record bits 0 to 53 then memory index bits 0 to 3
localparam [15:0] FR_REC_CRC_POLY = 16'h1021;
localparam [15:0] FR_REC_CRC_INIT = 16'hFFFF;

// OTP array
localparam FR_FUSE_BITS = 4096;
localparam FR_OTP_WORD_W = 32;
localparam FR_OTP_WORDS = 128;
localparam FR_OTP_ADDR_W = 7;
localparam FR_OTP_BIT_W = 5;
localparam FR_OTP_PULSE_W = 8;
localparam FR_OTP_SENSE_W = 4;
