// CONFIG payload checker and host geometry.
// Every CONFIG payload word is checked against the word rules and folded into
// the sums the head needs (frame width F, frames per pattern N, enabled count,
// smallest warm-up count, any enabled node in compare mode). Once the last
// word is in, a bit-serial multiply forms the PATTERN length ceil(N x F / 32)
// and the index of the ring word that a capture hold stops. Results are valid while geo_done is high, which
// holds until the next cfg_start.
module fr_host_cfg (
    clk,
    rst_n,
    cfg_start,
    cfg_word_valid,
    cfg_word,
    cfg_word_last,
    geo_done,
    geo_ok,
    geo_compare,
    geo_frame_bits,
    geo_frames,
    geo_enabled,
    geo_pattern_len,
    geo_pattern_tail,
    geo_flush_len,
    geo_hold_word
);

  `include "fr_pkt.vh"
  `include "fr_build.vh"

  localparam FRAMES_W = FR_CFG_C_W + 1;
  localparam ENABLED_W = FR_NODE_IDX_W + 1;
  localparam PRODUCT_W = FRAMES_W + FR_FRAME_W_W;
  localparam WORDS_W = PRODUCT_W - FR_WORD_BITS_W;
  localparam HOLD_W = 8;
  localparam HOLD_PRODUCT_W = FR_WORD_BITS_W + HOLD_W;
  localparam FLUSH_LEN_W = 6;
  localparam STEP_W = $clog2(FR_FRAME_W_W + 1);
  localparam [STEP_W-1:0] MUL_STEPS = FR_FRAME_W_W;
  localparam LAG_BITS_W = FR_FRAME_W_W + $clog2(FR_LAG);
  localparam [LAG_BITS_W-1:0] LAG = FR_LAG;
  localparam [FR_CFG_W_W-1:0] MAX_SLOT = FR_MAX_SLOT_W;

  input wire clk;
  input wire rst_n;

  input wire cfg_start;
  input wire cfg_word_valid;
  input wire [FR_WORD_W-1:0] cfg_word;
  input wire cfg_word_last;

  output wire geo_done;
  output wire geo_ok;
  output wire geo_compare;
  output wire [FR_FRAME_W_W-1:0] geo_frame_bits;
  output wire [FRAMES_W-1:0] geo_frames;
  output wire [ENABLED_W-1:0] geo_enabled;
  output wire [FR_HDR_LEN_W-1:0] geo_pattern_len;
  output wire [FR_WORD_BITS_W-1:0] geo_pattern_tail;
  output wire [FLUSH_LEN_W-1:0] geo_flush_len;
  output wire [HOLD_W-1:0] geo_hold_word;

  // word fields
  wire word_en = cfg_word[FR_CFG_EN];
  wire [FR_CFG_RSVD_W-1:0] word_rsvd = cfg_word[FR_CFG_RSVD_LSB+:FR_CFG_RSVD_W];
  wire [FR_CFG_W_W-1:0] word_width = cfg_word[FR_CFG_W_LSB+:FR_CFG_W_W];
  wire [FR_CFG_O_W-1:0] word_outs_code = cfg_word[FR_CFG_O_LSB+:FR_CFG_O_W];
  wire word_cmp = cfg_word[FR_CFG_CMP];
  wire [FR_CFG_P_W-1:0] word_warmup = cfg_word[FR_CFG_P_LSB+:FR_CFG_P_W];
  wire [FR_CFG_C_W-1:0] word_shifts = cfg_word[FR_CFG_C_LSB+:FR_CFG_C_W];

  // word rules
  wire [FR_CFG_W_W-1:0] word_outs = {{(FR_CFG_W_W - 1) {1'b0}}, 1'b1} << word_outs_code;
  wire [FR_CFG_W_W:0] word_cmp_min = {word_outs, 1'b1};
  wire width_bad = (word_width == {FR_CFG_W_W{1'b0}}) || (word_width > MAX_SLOT);
  wire normal_bad = !word_cmp && (word_outs > word_width);
  wire compare_bad = word_cmp && ((FR_HAS_COMPARE == 0) || ({1'b0, word_width} < word_cmp_min));
  wire enabled_bad = (word_rsvd != {FR_CFG_RSVD_W{1'b0}}) || width_bad ||
      (word_shifts == {FR_CFG_C_W{1'b0}}) || normal_bad || compare_bad;
  // A disabled node may still carry a wrapper mode.
  wire [FR_WORD_W-1:0] mode_field = {{(FR_WORD_W - FR_CFG_MODE_W) {1'b0}}, {FR_CFG_MODE_W{1'b1}}} << FR_CFG_MODE_LSB;
  wire disabled_bad = ((cfg_word & ~mode_field) != {FR_WORD_W{1'b0}});
  wire word_bad = word_en ? enabled_bad : disabled_bad;

  // stage 1: one word
  reg word_valid_s1;
  reg enabled_s1;
  reg compare_s1;
  reg bad_s1;
  reg [FR_CFG_W_W-1:0] width_s1;
  reg [FR_CFG_P_W-1:0] warmup_s1;
  reg [FRAMES_W-1:0] frames_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s1 <= 1'b0;
    end else begin
      word_valid_s1 <= cfg_word_valid;
    end
  end

  always @(posedge clk) begin
    if (cfg_word_valid) begin
      enabled_s1 <= word_en;
      compare_s1 <= word_cmp;
      bad_s1 <= word_bad;
      width_s1 <= word_width;
      warmup_s1 <= word_warmup;
      frames_s1 <= {1'b0, word_shifts} + {{(FRAMES_W - FR_CFG_P_W) {1'b0}}, word_warmup};
    end
  end

  // stage 2: sums over the enabled nodes
  reg acc_bad_q;
  reg acc_compare_q;
  reg [FR_FRAME_W_W-1:0] acc_bits_q;
  reg [FRAMES_W-1:0] acc_frames_q;
  reg [ENABLED_W-1:0] acc_enabled_q;
  reg [FR_CFG_P_W-1:0] acc_min_warmup_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_bad_q <= 1'b0;
      acc_compare_q <= 1'b0;
      acc_bits_q <= {FR_FRAME_W_W{1'b0}};
      acc_frames_q <= {FRAMES_W{1'b0}};
      acc_enabled_q <= {ENABLED_W{1'b0}};
      acc_min_warmup_q <= {FR_CFG_P_W{1'b1}};
    end else if (cfg_start) begin
      acc_bad_q <= 1'b0;
      acc_compare_q <= 1'b0;
      acc_bits_q <= {FR_FRAME_W_W{1'b0}};
      acc_frames_q <= {FRAMES_W{1'b0}};
      acc_enabled_q <= {ENABLED_W{1'b0}};
      acc_min_warmup_q <= {FR_CFG_P_W{1'b1}};
    end else if (word_valid_s1) begin
      acc_bad_q <= acc_bad_q | bad_s1;
      if (enabled_s1) begin
        acc_compare_q <= acc_compare_q | compare_s1;
        acc_bits_q <= acc_bits_q + {{(FR_FRAME_W_W - FR_CFG_W_W) {1'b0}}, width_s1};
        acc_enabled_q <= acc_enabled_q + {{(ENABLED_W - 1) {1'b0}}, 1'b1};
        if (frames_s1 > acc_frames_q) acc_frames_q <= frames_s1;
        if (warmup_s1 < acc_min_warmup_q) acc_min_warmup_q <= warmup_s1;
      end
    end
  end

  // Once the last word is summed, N x F and the smallest warm-up times the
  // ring stride are formed one multiplier bit per cycle, most significant
  // first. The CONFIG decision waits for them, which costs a few cycles once
  // per CONFIG and saves two array multipliers.
  wire stream_frames = (acc_bits_q >= FR_PACE_BITS);
  wire [FR_FRAME_W_W-1:0] paced_stride = {
    acc_bits_q[FR_FRAME_W_W-1:FR_WORD_BITS_W] +
        {{(FR_FRAME_W_W - FR_WORD_BITS_W - 1) {1'b0}}, (acc_bits_q[FR_WORD_BITS_W-1:0] != {FR_WORD_BITS_W{1'b0}})},
    {FR_WORD_BITS_W{1'b0}}
  };

  reg last_s1;
  reg last_s2;
  reg mul_busy_q;
  reg geo_done_q;
  reg [STEP_W-1:0] mul_step_q;
  reg [FR_FRAME_W_W-1:0] mul_bits_q;
  reg [FR_FRAME_W_W-1:0] mul_stride_q;
  reg [PRODUCT_W-1:0] product_q;
  reg [HOLD_PRODUCT_W-1:0] hold_product_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_s1 <= 1'b0;
      last_s2 <= 1'b0;
      mul_busy_q <= 1'b0;
      geo_done_q <= 1'b0;
      mul_step_q <= {STEP_W{1'b0}};
    end else begin
      last_s1 <= cfg_word_valid && cfg_word_last;
      last_s2 <= last_s1;
      if (cfg_start) begin
        mul_busy_q <= 1'b0;
        geo_done_q <= 1'b0;
      end else if (last_s2) begin
        mul_busy_q <= 1'b1;
        mul_step_q <= MUL_STEPS;
      end else if (mul_busy_q) begin
        mul_step_q <= mul_step_q - 1'b1;
        if (mul_step_q == {{(STEP_W - 1) {1'b0}}, 1'b1}) begin
          mul_busy_q <= 1'b0;
          geo_done_q <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (last_s2) begin
      mul_bits_q <= acc_bits_q;
      mul_stride_q <= stream_frames ? acc_bits_q : paced_stride;
      product_q <= {PRODUCT_W{1'b0}};
      hold_product_q <= {HOLD_PRODUCT_W{1'b0}};
    end else if (mul_busy_q) begin
      mul_bits_q <= {mul_bits_q[FR_FRAME_W_W-2:0], 1'b0};
      mul_stride_q <= {mul_stride_q[FR_FRAME_W_W-2:0], 1'b0};
      product_q <= {product_q[PRODUCT_W-2:0], 1'b0} +
          (mul_bits_q[FR_FRAME_W_W-1] ? {{(PRODUCT_W - FRAMES_W) {1'b0}}, acc_frames_q} : {PRODUCT_W{1'b0}});
      hold_product_q <= {hold_product_q[HOLD_PRODUCT_W-2:0], 1'b0} +
          (mul_stride_q[FR_FRAME_W_W-1] ?
           {{(HOLD_PRODUCT_W - FR_CFG_P_W) {1'b0}}, acc_min_warmup_q} : {HOLD_PRODUCT_W{1'b0}});
    end
  end

  // round up to words
  wire [WORDS_W-1:0] pattern_words = product_q[PRODUCT_W-1:FR_WORD_BITS_W] +
      {{(WORDS_W - 1) {1'b0}}, (product_q[FR_WORD_BITS_W-1:0] != {FR_WORD_BITS_W{1'b0}})};
  wire [LAG_BITS_W-1:0] lag_bits = acc_bits_q * LAG;
  wire [FLUSH_LEN_W-1:0] flush_len = lag_bits[FR_WORD_BITS_W+:FLUSH_LEN_W] +
      {{(FLUSH_LEN_W - 1) {1'b0}}, (lag_bits[FR_WORD_BITS_W-1:0] != {FR_WORD_BITS_W{1'b0}})};

  assign geo_done = geo_done_q;
  assign geo_ok = !acc_bad_q && (acc_enabled_q != {ENABLED_W{1'b0}}) &&
      (pattern_words[WORDS_W-1:FR_HDR_LEN_W] == {(WORDS_W - FR_HDR_LEN_W) {1'b0}});
  assign geo_compare = acc_compare_q;
  assign geo_frame_bits = acc_bits_q;
  assign geo_frames = acc_frames_q;
  assign geo_enabled = acc_enabled_q;
  assign geo_pattern_len = pattern_words[FR_HDR_LEN_W-1:0];
  assign geo_pattern_tail = product_q[FR_WORD_BITS_W-1:0];
  assign geo_flush_len = flush_len;
  assign geo_hold_word = hold_product_q[FR_WORD_BITS_W+:HOLD_W];

endmodule
