// Original and mutated scan node side by side on the same inputs
module fr_node_miter (
    input wire        clk,
    input wire        rst_in_n,
    input wire [ 4:0] node_index,
    input wire        ri_valid,
    input wire        ri_sop,
    input wire        ri_eop,
    input wire        ri_commit,
    input wire [31:0] ri_data,
    input wire [63:0] core_so
);

  // Both copies start in reset, and later resets come from the free input.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started && rst_in_n;

  wire        gold_ro_valid;
  wire        gold_ro_sop;
  wire        gold_ro_eop;
  wire        gold_ro_commit;
  wire [31:0] gold_ro_data;
  wire        gold_core_shift;
  wire [63:0] gold_core_si;
  wire        gold_node_fail;

  wire        gate_ro_valid;
  wire        gate_ro_sop;
  wire        gate_ro_eop;
  wire        gate_ro_commit;
  wire [31:0] gate_ro_data;
  wire        gate_core_shift;
  wire [63:0] gate_core_si;
  wire        gate_node_fail;

  fr_node u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .node_index(node_index),
      .ri_valid  (ri_valid),
      .ri_sop    (ri_sop),
      .ri_eop    (ri_eop),
      .ri_commit (ri_commit),
      .ri_data   (ri_data),
      .ro_valid  (gold_ro_valid),
      .ro_sop    (gold_ro_sop),
      .ro_eop    (gold_ro_eop),
      .ro_commit (gold_ro_commit),
      .ro_data   (gold_ro_data),
      .core_shift(gold_core_shift),
      .core_si   (gold_core_si),
      .core_so   (core_so),
      .node_fail (gold_node_fail)
  );

  fr_node_mutant u_gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .node_index(node_index),
      .ri_valid  (ri_valid),
      .ri_sop    (ri_sop),
      .ri_eop    (ri_eop),
      .ri_commit (ri_commit),
      .ri_data   (ri_data),
      .ro_valid  (gate_ro_valid),
      .ro_sop    (gate_ro_sop),
      .ro_eop    (gate_ro_eop),
      .ro_commit (gate_ro_commit),
      .ro_data   (gate_ro_data),
      .core_shift(gate_core_shift),
      .core_si   (gate_core_si),
      .core_so   (core_so),
      .node_fail (gate_node_fail)
  );

  // Both copies start from the same state. Registers with a reset take
  // their reset values, the others any value as long as it is the same.
  wire same_unreset =
      (u_gold.word_index_q == u_gate.word_index_q) &&
      (u_gold.rank_q == u_gate.rank_q) &&
      (u_gold.position_hit_q == u_gate.position_hit_q) &&
      (u_gold.rank_hit_q == u_gate.rank_hit_q) &&
      (u_gold.common_hit_q == u_gate.common_hit_q) &&
      (u_gold.node_en_q == u_gate.node_en_q) &&
      (u_gold.width_q == u_gate.width_q) &&
      (u_gold.outs_q == u_gate.outs_q) &&
      (u_gold.compare_q == u_gate.compare_q) &&
      (u_gold.warmup_q == u_gate.warmup_q) &&
      (u_gold.span_q == u_gate.span_q) &&
      (u_gold.prefix_words_q == u_gate.prefix_words_q) &&
      (u_gold.prefix_bits_q == u_gate.prefix_bits_q) &&
      (u_gold.frames_q == u_gate.frames_q) &&
      (u_gold.stride_words_q == u_gate.stride_words_q) &&
      (u_gold.stride_bits_q == u_gate.stride_bits_q) &&
      (u_gold.stim_low_q == u_gate.stim_low_q) &&
      (u_gold.stim_high_q == u_gate.stim_high_q) &&
      (u_gold.resp_even_q == u_gate.resp_even_q) &&
      (u_gold.resp_odd_q == u_gate.resp_odd_q) &&
      (u_gold.g_status.pattern_count_q == u_gate.g_status.pattern_count_q) &&
      (u_gold.g_status.fail_pattern_q == u_gate.g_status.fail_pattern_q) &&
      (u_gold.g_status.fail_shift_q == u_gate.g_status.fail_shift_q) &&
      (u_gold.ro_data_q == u_gate.ro_data_q) &&
      (u_gold.u_ring.skip_q == u_gate.u_ring.skip_q) &&
      (u_gold.u_ring.offset_q == u_gate.u_ring.offset_q) &&
      (u_gold.u_ring.held_offset_q == u_gate.u_ring.held_offset_q) &&
      (u_gold.u_ring.index_q == u_gate.u_ring.index_q) &&
      (u_gold.u_ring.count_q == u_gate.u_ring.count_q) &&
      (u_gold.u_ring.held_data_q == u_gate.u_ring.held_data_q) &&
      (u_gold.u_ring.held_wb_q == u_gate.u_ring.held_wb_q) &&
      (u_gold.u_cmpt.mask_low_q == u_gate.u_cmpt.mask_low_q) &&
      (u_gold.u_cmpt.mask_high_q == u_gate.u_cmpt.mask_high_q) &&
      (u_gold.u_dcmp.ring_q == u_gate.u_dcmp.ring_q);

  always @* begin
    if (!started) assume (same_unreset);
  end

`ifdef MATCH_STATE
  // Strengthening for the induction: every register is the same in both
  // copies, except for the three that M31 may leave apart.
  wire same_reset =
      (u_gold.pkt_config_q == u_gate.pkt_config_q) &&
      (u_gold.pkt_pattern_q == u_gate.pkt_pattern_q) &&
      (u_gold.pkt_status_q == u_gate.pkt_status_q) &&
      (u_gold.pkt_clear_q == u_gate.pkt_clear_q) &&
      (u_gold.pkt_unload_q == u_gate.pkt_unload_q) &&
      (u_gold.pkt_discard_q == u_gate.pkt_discard_q) &&
      (u_gold.cfg_valid_q == u_gate.cfg_valid_q) &&
      (u_gold.restart_q == u_gate.restart_q) &&
      (u_gold.first_q == u_gate.first_q) &&
      (u_gold.second_q == u_gate.second_q) &&
      (u_gold.shift_wait_q == u_gate.shift_wait_q) &&
      (u_gold.core_shift_q == u_gate.core_shift_q) &&
      (u_gold.parity_q == u_gate.parity_q) &&
      (u_gold.pend_valid_q == u_gate.pend_valid_q) &&
      (u_gold.g_status.staged_q == u_gate.g_status.staged_q) &&
      (u_gold.g_status.fail_q == u_gate.g_status.fail_q) &&
      (u_gold.g_status.count_next_q == u_gate.g_status.count_next_q) &&
      (u_gold.g_status.count_due_q == u_gate.g_status.count_due_q) &&
      (u_gold.g_status.count_apply_q == u_gate.g_status.count_apply_q) &&
      (u_gold.g_status.count_clear_q == u_gate.g_status.count_clear_q) &&
      (u_gold.g_status.count_reset_q == u_gate.g_status.count_reset_q) &&
      (u_gold.ro_valid_q == u_gate.ro_valid_q) &&
      (u_gold.ro_sop_q == u_gate.ro_sop_q) &&
      (u_gold.ro_eop_q == u_gate.ro_eop_q) &&
      (u_gold.ro_commit_q == u_gate.ro_commit_q) &&
      (u_gold.u_ring.live_q == u_gate.u_ring.live_q) &&
      (u_gold.u_ring.straddle_q == u_gate.u_ring.straddle_q);
  wire same_mask =
      (u_gold.pkt_mask_q == u_gate.pkt_mask_q) &&
      (u_gold.mask_all_q == u_gate.mask_all_q) &&
      (u_gold.mask_none_q == u_gate.mask_none_q);

  always @* begin
    assert (same_unreset);
    assert (same_reset);
  end

`ifdef M31_MASK
  // The MASK packet flag differs only until the first header after a reset.
  // The mask flags differ only after a trailer in that window, and then stay
  // apart until a MASK trailer or a committed CONFIG, so the node is not
  // configured and runs no slot in the meantime.
  reg seen_header;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_header <= 1'b0;
    else if (ri_valid && ri_sop) seen_header <= 1'b1;
  end

  wire mask_apart = (u_gold.mask_all_q != u_gate.mask_all_q) || (u_gold.mask_none_q != u_gate.mask_none_q);
  wire slots_quiet = !u_gold.cfg_valid_q && !u_gold.u_ring.live_q && !u_gold.u_ring.straddle_q &&
      !u_gold.core_shift_q && !u_gold.shift_wait_q && (u_gold.pend_valid_q == 2'b00);

  always @* begin
    if (seen_header) assert (u_gold.pkt_mask_q == u_gate.pkt_mask_q);
    else assert (slots_quiet && !u_gold.pkt_config_q);
    if (mask_apart) assert (slots_quiet);
  end
`else
  always @* begin
    assert (same_mask);
  end
`endif
`endif

  // every output port, every cycle
  always @* begin
    assert (gold_ro_valid == gate_ro_valid);
    assert (gold_ro_sop == gate_ro_sop);
    assert (gold_ro_eop == gate_ro_eop);
    assert (gold_ro_commit == gate_ro_commit);
    assert (gold_ro_data == gate_ro_data);
    assert (gold_core_shift == gate_core_shift);
    assert (gold_core_si == gate_core_si);
    assert (gold_node_fail == gate_node_fail);
  end

endmodule
