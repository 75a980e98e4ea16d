// Assertions of the scan node
module fr_node_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       core_shift,
    input logic       ri_valid,
    input logic       word_header,
    input logic       word_payload,
    input logic       header_config,
    input logic       trailer_abort,
    input logic       live_q,
    input logic       slot_start,
    input logic       slot_finish,
    input logic       slot_straddles,
    input logic       straddle_q,
    input logic [4:0] skip_q,
    input logic [4:0] offset_q,
    input logic [4:0] width_q,
    input logic [8:0] prefix_q,
    input logic [9:0] stride,
    input logic       slot_go_q,
    input logic       go_shift,
    input logic       pkt_discard_q,
    input logic [1:0] pend_valid_q,
    input logic       mask_all_q,
    input logic       mask_none_q
);

  localparam int LAG = 2;

  // Random initial state can present a clock edge before the first reset,
  // so the properties only run once a reset has been seen.
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // stream position of the next slot, kept apart from the node's arithmetic
  logic [21:0] words_seen;
  logic [21:0] expected_bit;
  logic [ 2:0] pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_seen   <= '0;
      expected_bit <= '0;
    end else if (word_header) begin
      words_seen   <= '0;
      expected_bit <= 22'(prefix_q);
    end else if (word_payload) begin
      words_seen <= words_seen + 1'b1;
      if (slot_start) expected_bit <= expected_bit + 22'(stride);
    end
  end

  // responses owed: pushed with a shift and not yet written back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= '0;
    else if (header_config | trailer_abort) pending <= '0;
    else if (slot_go_q) pending <= pending + 3'(go_shift & !pkt_discard_q) - 3'(pend_valid_q[1]);
  end

  a_shift_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) core_shift |=> !core_shift [* 3]);

  a_offset_tracks_stream :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      slot_start |-> {words_seen[16:0], offset_q} == expected_bit);

  a_one_slot_per_word :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      slot_finish |-> !(live_q && skip_q == 5'd0 && offset_q + width_q <= 6'd32));

  a_straddle_needed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      straddle_q |-> ({1'b0, offset_q} + {1'b0, width_q} > 6'd32) && offset_q >= 5'd17);

  a_straddle_entered :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) slot_start |=> straddle_q == $past(
      slot_straddles
  ));

  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      pending <= 3'(LAG) && pending == 3'(pend_valid_q[0]) + 3'(pend_valid_q[1]));

  a_mask_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !(mask_all_q && mask_none_q));

  a_payload_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (slot_start | slot_finish) |-> ri_valid);

endmodule

bind fr_node fr_node_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .core_shift    (core_shift),
    .ri_valid      (ri_valid),
    .word_header   (word_header),
    .word_payload  (word_payload),
    .header_config (header_config),
    .trailer_abort (trailer_abort),
    .live_q        (live_q),
    .slot_start    (slot_start),
    .slot_finish   (slot_finish),
    .slot_straddles(slot_straddles),
    .straddle_q    (straddle_q),
    .skip_q        (skip_q),
    .offset_q      (offset_q),
    .width_q       (width_q),
    .prefix_q      (prefix_q),
    .stride        (stride),
    .slot_go_q     (slot_go_q),
    .go_shift      (go_shift),
    .pkt_discard_q (pkt_discard_q),
    .pend_valid_q  (pend_valid_q),
    .mask_all_q    (mask_all_q),
    .mask_none_q   (mask_none_q)
);
