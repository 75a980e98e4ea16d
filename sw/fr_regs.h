/* Froe-DFT segment network: TAP instructions, segments and field positions */

#ifndef FR_REGS_H
#define FR_REGS_H

/* TAP instructions, 4-bit codes */

#define FR_IR_W 4
#define FR_IR_CAPTURE 0x1
#define FR_IR_IDCODE 0x1
#define FR_IR_SEGNET 0x8
#define FR_IR_SNAPSHOT 0x9
#define FR_IR_BYPASS 0xF

/* segments, numbered from the TDO end of the network */
#define FR_SEG_TOP 0
#define FR_SEG_HOST 1
#define FR_SEG_CAP 2
#define FR_SEG_MBIST 3
#define FR_SEG_BIRA 4
#define FR_SEG_FUSE 5
#define FR_SEG_LBIST 6
#define FR_NUM_SEGS 7

/* segment lengths in bits, with the write fields at the low end */
#define FR_SEG_TOP_W 32
#define FR_SEG_TOP_WR_W 1
#define FR_SEG_HOST_W 64
#define FR_SEG_HOST_WR_W 2
#define FR_SEG_CAP_W 64
#define FR_SEG_CAP_WR_W 53
#define FR_SEG_MBIST_W 96
#define FR_SEG_MBIST_WR_W 62
#define FR_SEG_BIRA_W 96
#define FR_SEG_BIRA_WR_W 4
#define FR_SEG_FUSE_W 64
#define FR_SEG_FUSE_WR_W 14
#define FR_SEG_LBIST_W 176
#define FR_SEG_LBIST_WR_W 114
#define FR_SEG_WR_MAX 114

/* top control and status */
#define FR_TOP_CLEAR 0
#define FR_TOP_UPD_COUNT_LSB 4
#define FR_TOP_UPD_COUNT_W 4
#define FR_TOP_CLK_RESET_SEEN 8
#define FR_TOP_REPAIR_DONE 9
#define FR_TOP_MBIST_BUSY 10
#define FR_TOP_MBIST_DONE 11
#define FR_TOP_MBIST_FAIL 12
#define FR_TOP_UNREPAIRABLE 13
#define FR_TOP_FUSE_FULL 14
#define FR_TOP_FUSE_PROG_ERR 15
#define FR_TOP_FUSE_FLAG 16
#define FR_TOP_SCAN_FAIL 17
#define FR_TOP_CAP_FAULT 18
#define FR_TOP_HOST_UNCONFIGURED 19
#define FR_TOP_HOST_RESYNC 20
#define FR_TOP_REFUSED 21
#define FR_TOP_PENDING 22
#define FR_TOP_LBIST_BUSY 23
#define FR_TOP_LBIST_FAIL 24

/* host */
#define FR_HOST_CLEAR_COUNTERS 0
#define FR_HOST_FORCE_UNCONFIGURED 1
#define FR_HOST_DROP_LSB 8
#define FR_HOST_DROP_W 8
#define FR_HOST_PENDING 56
#define FR_HOST_UNCONFIGURED 57
#define FR_HOST_RESYNC 58
#define FR_HOST_HOLD 59

/* capture sequencer */
#define FR_CAP_SETTLE_LSB 0
#define FR_CAP_SETTLE_W 8
#define FR_CAP_WINDOW_LSB 8
#define FR_CAP_WINDOW_W 8
#define FR_CAP_TIMEOUT_LSB 16
#define FR_CAP_TIMEOUT_W 12
#define FR_CAP_RELEASE_LSB 28
#define FR_CAP_RELEASE_W 12
#define FR_CAP_DOMAIN_EN_LSB 40
#define FR_CAP_DOMAIN_EN_W 4
#define FR_CAP_PULSES_LSB 44
#define FR_CAP_PULSES_W 8
#define FR_CAP_CLEAR 52
#define FR_CAP_DEAD_LSB 56
#define FR_CAP_DEAD_W 4
#define FR_CAP_TIMEOUT_STICKY 60
#define FR_CAP_PENDING 61
#define FR_CAP_BUSY 62

/* capture sequencer reset values */
#define FR_CAP_SETTLE_RESET 1
#define FR_CAP_WINDOW_RESET 1
#define FR_CAP_TIMEOUT_RESET 100
#define FR_CAP_RELEASE_RESET 100
#define FR_CAP_DOMAIN_EN_RESET 15

/* MBIST control, instruction store and background */
#define FR_MB_START 0
#define FR_MB_INS_WRITE 5
#define FR_MB_INS_ADDR_LSB 6
#define FR_MB_INS_ADDR_W 4
#define FR_MB_INS_DATA_LSB 10
#define FR_MB_INS_DATA_W 16
#define FR_MB_BG_WRITE 26
#define FR_MB_BG_INDEX_LSB 27
#define FR_MB_BG_INDEX_W 3
#define FR_MB_BG_DATA_LSB 30
#define FR_MB_BG_DATA_W 32
#define FR_MB_BUSY 62
#define FR_MB_DONE 63
#define FR_MB_FAIL 64
#define FR_MB_REFUSED 65
#define FR_MB_STEP_LSB 66
#define FR_MB_STEP_W 4
#define FR_MB_MEM_FAIL_LSB 70
#define FR_MB_MEM_FAIL_W 16

/* BIRA results and repair image */
#define FR_BR_MEM_SEL_LSB 0
#define FR_BR_MEM_SEL_W 4
#define FR_BR_STATUS_LSB 4
#define FR_BR_STATUS_W 32
#define FR_BR_REPAIR_LSB 36
#define FR_BR_REPAIR_W 44
#define FR_BR_CHANGED 80
#define FR_BR_FLAG 81

/* fuse control and status */
#define FR_FU_PROGRAM 0
#define FR_FU_RELOAD 1
#define FR_FU_PULSE_LSB 2
#define FR_FU_PULSE_W 8
#define FR_FU_SENSE_LSB 10
#define FR_FU_SENSE_W 4
#define FR_FU_BUSY 14
#define FR_FU_FULL 15
#define FR_FU_PROG_ERR 16
#define FR_FU_REFUSED 17
#define FR_FU_REPAIR_DONE 18
#define FR_FU_RECORDS_LSB 19
#define FR_FU_RECORDS_W 6
#define FR_FU_FLAGS_LSB 25
#define FR_FU_FLAGS_W 16

/* fuse reset values */
#define FR_FU_PULSE_RESET 20
#define FR_FU_SENSE_RESET 2

/* logic BIST */
#define FR_LB_START 0
#define FR_LB_ABORT 1
#define FR_LB_PATTERNS_LSB 2
#define FR_LB_PATTERNS_W 16
#define FR_LB_SEED_LSB 18
#define FR_LB_SEED_W 64
#define FR_LB_EXPECTED_LSB 82
#define FR_LB_EXPECTED_W 32
#define FR_LB_BUSY 114
#define FR_LB_PENDING 115
#define FR_LB_DONE 116
#define FR_LB_PASS 117
#define FR_LB_FAIL 118
#define FR_LB_REFUSED 119
#define FR_LB_ABORTED 120
#define FR_LB_CAP_FAULT 121
#define FR_LB_COMPLETED_LSB 122
#define FR_LB_COMPLETED_W 16
#define FR_LB_SIGNATURE_LSB 138
#define FR_LB_SIGNATURE_W 32

#endif
