// Assertions of the scan node
module fr_node_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        core_shift,
    input logic        word_header,
    input logic        word_payload,
    input logic        word_trailer,
    input logic        trailer_commit,
    input logic        pkt_clear_q,
    input logic        pkt_status_q,
    input logic        pkt_pattern_q,
    input logic        pkt_discard_q,
    input logic        pkt_mask_q,
    input logic        slot_live,
    input logic [16:0] slot_count,
    input logic        slot_start,
    input logic        slot_done,
    input logic [16:0] slot_index,
    input logic        slot_shift,
    input logic [ 4:0] width_q,
    input logic [ 4:0] prefix_words_q,
    input logic [ 4:0] prefix_bits_q,
    input logic [ 4:0] stride_words_q,
    input logic [ 4:0] stride_bits_q,
    input logic        consume,
    input logic [ 1:0] pend_valid_q,
    input logic [ 7:0] wb_response,
    input logic        mask_all_q,
    input logic        mask_none_q,
    input logic        mask_word,
    input logic        mask_high,
    input logic [31:0] mask_low_q,
    input logic [31:0] mask_high_q,
    input logic [31:0] ro_data,
    input logic        node_fail,
    input logic        pkt_config_q,
    input logic        own_word,
    input logic [31:0] ri_data,
    input logic        scan_en,
    input logic        core_se,
    input logic [ 1:0] core_mode
);

  `include "fr_pkt.vh"


  // Properties run once a clock edge has been seen in reset, because the state
  // before it is random. Edges at time zero do not count. They come from
  // initial values settling, and a reset net that starts low leaves the flops
  // behind it unreset until a real clock edge.
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && $time != 0) armed <= 1'b1;
  end

  // slot positions from the geometry, kept apart from the slot engine
  logic        live;
  logic [16:0] count;
  logic [16:0] done_count;
  logic [21:0] words_seen;
  logic [21:0] next_bit;
  logic        open;
  logic [21:0] open_bit;
  wire  [21:0] stride = {12'd0, stride_words_q, stride_bits_q};
  wire  [21:0] done_bit = open ? open_bit : next_bit;
  wire  [21:0] done_end = done_bit + 22'(width_q) - 22'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
      open <= 1'b0;
    end else if (word_header) begin
      live <= slot_live;
      count <= slot_count;
      done_count <= '0;
      words_seen <= '0;
      next_bit <= {12'd0, prefix_words_q, prefix_bits_q};
      open <= 1'b0;
    end else if (word_payload) begin
      words_seen <= words_seen + 1'b1;
      if (slot_start) next_bit <= next_bit + stride;
      if (slot_done) done_count <= done_count + 1'b1;
      if (slot_start && !(slot_done && !open)) begin
        open <= 1'b1;
        open_bit <= next_bit;
      end else if (slot_done) begin
        open <= 1'b0;
      end
    end
  end

  a_shift_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) core_shift |=> !core_shift [* 3]);

  a_slot_in_payload :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (slot_start || slot_done) |-> word_payload && live);

  a_slot_start_word :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      slot_start |-> words_seen == next_bit >> 5);

  a_slot_done_word :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      slot_done |-> words_seen == done_end >> 5 && slot_index == done_count);

  a_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      word_trailer && live |-> done_count == count && !open);

  a_shift_in_pattern :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) slot_shift |-> pkt_pattern_q);

  a_response_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) wb_response != 8'd0 |-> consume);

  a_discard_leaves_none :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      word_trailer && pkt_pattern_q && pkt_discard_q |-> pend_valid_q == 2'b00);

  // pending entries one cycle back
  logic [1:0] pend_last;

  always_ff @(posedge clk) pend_last <= pend_valid_q;

  a_abort_drops_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      word_trailer && !trailer_commit && !pkt_status_q && !pkt_clear_q |=> pend_valid_q == 2'b00);

  a_status_abort_keeps_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      word_trailer && !trailer_commit && (pkt_status_q || pkt_clear_q) |=> pend_valid_q == pend_last);

  a_mask_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !(mask_all_q && mask_none_q));

  // A MASK word passes the ring stage unchanged, and the masks in use at a
  // shift are the node's two words of the last MASK.
  logic [31:0] mask_low_expect;
  logic [31:0] mask_high_expect;

  always_ff @(posedge clk) begin
    if (mask_word && !mask_high) mask_low_expect <= ri_data;
    if (mask_word && mask_high) mask_high_expect <= ri_data;
  end

  a_mask_word_passes :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      word_payload && pkt_mask_q |=> ro_data == $past(
      ri_data
  ));

  a_masks_at_shift :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      core_shift && !mask_all_q && !mask_none_q |->
      mask_low_q == mask_low_expect && mask_high_q == mask_high_expect);

  // Wrapper mode and scan-enable gate follow the node's own CONFIG word, taken
  // over only at a committed CONFIG trailer.
  logic [1:0] mode_staged;
  logic       enable_staged;
  logic [1:0] mode_expect;
  logic       enable_expect;

  always_ff @(posedge clk) begin
    if (own_word) begin
      mode_staged   <= ri_data[FR_CFG_MODE_LSB+:FR_CFG_MODE_W];
      enable_staged <= ri_data[FR_CFG_EN];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_expect   <= FR_MODE_FUNCTIONAL;
      enable_expect <= 1'b0;
    end else if (trailer_commit && pkt_config_q) begin
      mode_expect   <= mode_staged;
      enable_expect <= enable_staged;
    end
  end

  a_mode_follows_config :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) core_mode == mode_expect);

  a_se_follows_config :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) core_se == (scan_en && enable_expect));

  a_mode_changes_at_config :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $changed(
      core_mode
  ) |-> $past(
      trailer_commit && pkt_config_q
  ));

  a_mode_reset :
  assert property (@(posedge clk) disable iff (!armed)
      !rst_n |-> core_mode == FR_MODE_FUNCTIONAL && !core_se);

  a_fail_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      node_fail && !(trailer_commit && pkt_clear_q) |=> node_fail);

endmodule

bind fr_node fr_node_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .core_shift    (core_shift),
    .word_header   (word_header),
    .word_payload  (word_payload),
    .word_trailer  (word_trailer),
    .trailer_commit(trailer_commit),
    .pkt_clear_q   (pkt_clear_q),
    .pkt_status_q  (pkt_status_q),
    .pkt_pattern_q (pkt_pattern_q),
    .pkt_discard_q (pkt_discard_q),
    .pkt_mask_q    (pkt_mask_q),
    .slot_live     (slot_live),
    .slot_count    (slot_count),
    .slot_start    (slot_start),
    .slot_done     (slot_done),
    .slot_index    (slot_index),
    .slot_shift    (slot_shift),
    .width_q       (width_q),
    .prefix_words_q(prefix_words_q),
    .prefix_bits_q (prefix_bits_q),
    .stride_words_q(stride_words_q),
    .stride_bits_q (stride_bits_q),
    .consume       (consume),
    .pend_valid_q  (pend_valid_q),
    .wb_response   (wb_response),
    .mask_all_q    (mask_all_q),
    .mask_none_q   (mask_none_q),
    .mask_word     (mask_word),
    .mask_high     (word_index_q[0]),
    .mask_low_q    (u_cmpt.mask_low_q),
    .mask_high_q   (u_cmpt.mask_high_q),
    .ro_data       (ro_data),
    .node_fail     (node_fail),
    .pkt_config_q  (pkt_config_q),
    .own_word      (own_word),
    .ri_data       (ri_data),
    .scan_en       (scan_en),
    .core_se       (core_se),
    .core_mode     (core_mode)
);
