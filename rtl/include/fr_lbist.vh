// Logic BIST pattern generator and signature register

// PRPG: b[n + 64] = b[n] ^ b[n + 1] ^ b[n + 3] ^ b[n + 4], characteristic
// polynomial x^64 + x^4 + x^3 + x + 1 (primitive); the set bits are the taps
// below x^64
localparam FR_PRPG_W = 64;
localparam [63:0] FR_PRPG_TAPS = 64'h0000_0000_0000_001B;

// MISR: m' = (m << 1) ^ (m[31] ? poly : 0) ^ word, polynomial
// x^32 + x^22 + x^2 + x + 1 (primitive); the set bits are the terms below x^32
localparam FR_MISR_W = 32;
localparam [31:0] FR_MISR_POLY = 32'h0040_0007;

// generated PATTERN flags
localparam [3:0] FR_LB_FLAGS_FIRST = 4'b0101;
localparam [3:0] FR_LB_FLAGS_NEXT = 4'b0001;
localparam [3:0] FR_LB_FLAGS_UNLOAD = 4'b0010;
