/* Froe-DFT segment network and AXI register map: TAP instructions, segments, field positions, AXI offsets */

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
#define FR_SEG_HOST_WR_W 4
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
#define FR_HOST_SOURCE 2
#define FR_HOST_KEEP 3
#define FR_HOST_DROP_LSB 8
#define FR_HOST_DROP_W 8
#define FR_HOST_PENDING 56
#define FR_HOST_UNCONFIGURED 57
#define FR_HOST_RESYNC 58
#define FR_HOST_HOLD 59
#define FR_HOST_SOURCE_ACTIVE 60
#define FR_HOST_KEEP_ACTIVE 61
#define FR_HOST_CREDIT_WAIT 62

/* host SOURCE values */
#define FR_HOST_SOURCE_PADS 0
#define FR_HOST_SOURCE_AXI 1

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

/* AXI register map: byte offsets in the 4 KB region */
#define FR_AXI_ADDR_W 12
#define FR_AXI_ID 0x000
#define FR_AXI_STATUS 0x004
#define FR_AXI_IN_TAKEN 0x008
#define FR_AXI_IMAGE 0x010
#define FR_AXI_IMAGE_WORDS 4
#define FR_AXI_UPDATE 0x020
#define FR_AXI_SEG_VIEW 0x100
#define FR_AXI_SEG_STRIDE 0x020
#define FR_AXI_SEG_WORDS 8
#define FR_AXI_PKT_IN 0x800
#define FR_AXI_PKT_IN_LAST 0xBFC
#define FR_AXI_PKT_OUT 0xC00
#define FR_AXI_PKT_OUT_LAST 0xFFC

/* AXI STATUS register */
#define FR_AXI_ST_IN_FREE_LSB 0
#define FR_AXI_ST_IN_FREE_W 8
#define FR_AXI_ST_OUT_HELD_LSB 8
#define FR_AXI_ST_OUT_HELD_W 9
#define FR_AXI_ST_SOURCE 24
#define FR_AXI_ST_KEEP 25
#define FR_AXI_ST_PENDING 26
#define FR_AXI_ST_LBIST_BUSY 27
#define FR_AXI_ST_CREDIT_WAIT 28

/* AXI IN_TAKEN and UPDATE registers */
#define FR_AXI_IN_TAKEN_W 16
#define FR_AXI_UPDATE_SEG_W 3

/* AXI burst types and responses */
#define FR_AXI_BURST_FIXED 0x0
#define FR_AXI_BURST_INCR 0x1
#define FR_AXI_BURST_WRAP 0x2
#define FR_AXI_SIZE_WORD 0x2
#define FR_AXI_RESP_OKAY 0x0
#define FR_AXI_RESP_SLVERR 0x2

/* update spacing in clk cycles, queue depths */
#define FR_UPD_GAP 4
#define FR_AXI_RET_DEPTH 32
#define FR_AXI_RET_MAX 256
#define FR_AXI_RET_W 9
#define FR_AXI_IN_DEPTH 4

#endif
