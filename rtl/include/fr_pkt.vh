// Scan delivery formats: packets, ring, CONFIG, node status

// ring word
localparam FR_WORD_W = 32;
localparam FR_WORD_BITS_W = 5;

// header word
localparam FR_HDR_CRC_LSB = 0;
localparam FR_HDR_CRC_W = 8;
localparam FR_HDR_LEN_LSB = 8;
localparam FR_HDR_LEN_W = 16;
localparam FR_HDR_FLAGS_LSB = 24;
localparam FR_HDR_FLAGS_W = 4;
localparam FR_HDR_OP_LSB = 28;
localparam FR_HDR_OP_W = 4;

// header CRC-8: poly x^8+x^2+x+1, header bits 31 down to 8, MSB first
localparam [7:0] FR_CRC8_POLY = 8'h07;
localparam [7:0] FR_CRC8_INIT = 8'hFF;

// packet CRC-16/CCITT: header and payload words, bit 31 first
localparam [15:0] FR_CRC16_POLY = 16'h1021;
localparam [15:0] FR_CRC16_INIT = 16'hFFFF;

// opcodes
localparam [3:0] FR_OP_CONFIG = 4'd1;
localparam [3:0] FR_OP_MASK = 4'd2;
localparam [3:0] FR_OP_PATTERN = 4'd3;
localparam [3:0] FR_OP_FLUSH = 4'd4;
localparam [3:0] FR_OP_STATUS = 4'd5;
localparam [3:0] FR_OP_CLEAR = 4'd6;

// PATTERN flag bits
localparam FR_FLAG_CAPTURE = 0;
localparam FR_FLAG_UNLOAD_ONLY = 1;
localparam FR_FLAG_DISCARD = 2;
localparam [3:0] FR_FLAGS_PATTERN_MASK = 4'b0111;

// trailer word
localparam FR_TRL_CRC_LSB = 0;
localparam FR_TRL_CRC_W = 16;
localparam FR_TRL_STS_LSB = 16;
localparam FR_TRL_STS_W = 16;

// trailer status bits, within the status field
localparam FR_TST_COMMIT = 0;
localparam FR_TST_CRC_ERR = 1;
localparam FR_TST_DROPPED = 2;
localparam FR_TST_RESYNC = 3;
localparam FR_TST_UNCONFIGURED = 4;
localparam FR_TST_CAP_FAULT = 5;

// CONFIG word
localparam FR_CFG_EN = 0;
localparam FR_CFG_MODE_LSB = 1;
localparam FR_CFG_MODE_W = 2;
localparam FR_CFG_RSVD_LSB = 3;
localparam FR_CFG_RSVD_W = 1;
localparam FR_CFG_W_LSB = 4;
localparam FR_CFG_W_W = 5;
localparam FR_CFG_O_LSB = 9;
localparam FR_CFG_O_W = 2;
localparam FR_CFG_CMP = 11;
localparam FR_CFG_P_LSB = 12;
localparam FR_CFG_P_W = 4;
localparam FR_CFG_C_LSB = 16;
localparam FR_CFG_C_W = 16;

// ring-side CONFIG payload: the common word, then per node position its pad
// CONFIG word and its geometry word (payload words 0, 1 + 2n, 2 + 2n)
localparam FR_RCFG_N_LSB = 0;
localparam FR_RCFG_N_W = 17;
localparam FR_RCFG_SW_LSB = 17;
localparam FR_RCFG_SW_W = 5;
localparam FR_RCFG_SB_LSB = 22;
localparam FR_RCFG_SB_W = 5;

// ring-side geometry word of one node, all zero for a disabled node
localparam FR_GEO_SPAN_LSB = 0;
localparam FR_GEO_SPAN_W = 17;
localparam FR_GEO_PW_LSB = 17;
localparam FR_GEO_PW_W = 5;
localparam FR_GEO_PB_LSB = 22;
localparam FR_GEO_PB_W = 5;
localparam FR_GEO_RANK_LSB = 27;
localparam FR_GEO_RANK_W = 5;

// node STATUS word
localparam FR_NST_SHIFT_LSB = 0;
localparam FR_NST_SHIFT_W = 16;
localparam FR_NST_PAT_LSB = 16;
localparam FR_NST_PAT_W = 12;
localparam FR_NST_FAIL = 31;

// slot geometry
localparam FR_MAX_SLOT_W = 16;
localparam FR_SLOT_W_W = 5;
localparam FR_FRAME_W_W = 10;
localparam FR_NODE_IDX_W = 5;
localparam FR_MAX_NODES = 32;

// response lag D, in slots of one node
localparam FR_LAG = 2;

// a node shifts its core at most once per FR_SHIFT_SPACING clk cycles
localparam FR_SHIFT_SPACING = 4;

// frames narrower than this are word aligned on the ring and paced
localparam FR_PACE_BITS = 128;

// decompressor and compactor
localparam FR_CHAINS = 64;
localparam FR_RING_BITS = 48;
localparam FR_INJECTORS = 8;
localparam FR_CMPT_OUTS = 8;
localparam FR_PS_INPUTS = 3;

// host drop counters, in segment order
localparam FR_DROP_HDR_CRC = 0;
localparam FR_DROP_LENGTH = 1;
localparam FR_DROP_PAYLOAD_CRC = 2;
localparam FR_DROP_CFG_REJECT = 3;
localparam FR_DROP_UNCONFIGURED = 4;
localparam FR_DROP_RESYNC = 5;
localparam FR_DROP_CAUSES = 6;
localparam FR_DROP_CTR_W = 8;

// capture
localparam FR_CAP_PULSE_W = 2;

// core wrapper modes (CONFIG MODE field)
localparam [1:0] FR_MODE_FUNCTIONAL = 2'd0;
localparam [1:0] FR_MODE_INWARD = 2'd1;
localparam [1:0] FR_MODE_OUTWARD = 2'd2;
localparam [1:0] FR_MODE_SAFE = 2'd3;
localparam FR_WRAP_MAX_PORTS = 512;
