// Original and mutated bus head side by side on the same inputs
module fr_host_miter #(
    parameter NUM_NODES = 2
) (
    input wire        clk,
    input wire        rst_in_n,
    input wire        in_valid,
    input wire [31:0] in_data,
    input wire        tail_valid,
    input wire        tail_sop,
    input wire        tail_eop,
    input wire        tail_commit,
    input wire [31:0] tail_data,
    input wire        cap_done,
    input wire        cap_fault,
    input wire        cap_upd_pending,
    input wire        tap_wr_host,
    input wire [ 3:0] tap_wr_host_data,
    input wire        lb_pending_in,
    input wire        lb_active_in,
    input wire        lb_valid_in,
    input wire [31:0] lb_data_in,
    input wire        cap_hs_idle_in,
    input wire        pk_in_valid,
    input wire [31:0] pk_in_data,
    input wire [ 8:0] pk_out_free
);

  // Both copies start in reset, and later resets come from the free input.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started && rst_in_n;

  wire        gold_in_ready;
  wire        gold_out_valid;
  wire [31:0] gold_out_data;
  wire        gold_rh_valid;
  wire        gold_rh_sop;
  wire        gold_rh_eop;
  wire        gold_rh_commit;
  wire [31:0] gold_rh_data;
  wire        gold_cap_start;
  wire        gold_host_quiet;
  wire [63:0] gold_seg_host_rd;
  wire        gold_host_unconfigured;
  wire        gold_host_resync;
  wire        gold_out_sop;
  wire        gold_out_eop;
  wire        gold_lb_quiet;
  wire        gold_lb_geo_ok;
  wire [15:0] gold_lb_pattern_len;
  wire [15:0] gold_lb_flush_len;
  wire        gold_lb_pop;
  wire        gold_pk_in_ready;
  wire        gold_pk_cut;
  wire        gold_pk_keep;

  wire        gate_in_ready;
  wire        gate_out_valid;
  wire [31:0] gate_out_data;
  wire        gate_rh_valid;
  wire        gate_rh_sop;
  wire        gate_rh_eop;
  wire        gate_rh_commit;
  wire [31:0] gate_rh_data;
  wire        gate_cap_start;
  wire        gate_host_quiet;
  wire [63:0] gate_seg_host_rd;
  wire        gate_host_unconfigured;
  wire        gate_host_resync;
  wire        gate_out_sop;
  wire        gate_out_eop;
  wire        gate_lb_quiet;
  wire        gate_lb_geo_ok;
  wire [15:0] gate_lb_pattern_len;
  wire [15:0] gate_lb_flush_len;
  wire        gate_lb_pop;
  wire        gate_pk_in_ready;
  wire        gate_pk_cut;
  wire        gate_pk_keep;

  // Ring tail. Without RING_RETURN it is a free input. With it, the ring is
  // NUM_NODES register stages that return every word the head sent, with the
  // same sideband, header and trailer, and any payload data (nodes overwrite
  // their slots and STATUS words). The stages reset with the host.
  wire        rt_valid;
  wire        rt_sop;
  wire        rt_eop;
  wire        rt_commit;
  wire [31:0] rt_data;

`ifdef RING_RETURN
  reg [NUM_NODES-1:0] ring_valid_q;
  reg [NUM_NODES-1:0] ring_sop_q;
  reg [NUM_NODES-1:0] ring_eop_q;
  reg [NUM_NODES-1:0] ring_commit_q;
  reg [31:0] ring_data_q[0:NUM_NODES-1];
  integer n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_valid_q  <= {NUM_NODES{1'b0}};
      ring_sop_q    <= {NUM_NODES{1'b0}};
      ring_eop_q    <= {NUM_NODES{1'b0}};
      ring_commit_q <= {NUM_NODES{1'b0}};
    end else begin
      ring_valid_q  <= {ring_valid_q[NUM_NODES-2:0], gold_rh_valid};
      ring_sop_q    <= {ring_sop_q[NUM_NODES-2:0], gold_rh_sop};
      ring_eop_q    <= {ring_eop_q[NUM_NODES-2:0], gold_rh_eop};
      ring_commit_q <= {ring_commit_q[NUM_NODES-2:0], gold_rh_commit};
    end
  end

  always @(posedge clk) begin
    ring_data_q[0] <= gold_rh_data;
    for (n = 1; n < NUM_NODES; n = n + 1) ring_data_q[n] <= ring_data_q[n-1];
  end

  wire ring_payload = ring_valid_q[NUM_NODES-1] && !ring_sop_q[NUM_NODES-1] && !ring_eop_q[NUM_NODES-1];

  assign rt_valid  = ring_valid_q[NUM_NODES-1];
  assign rt_sop    = ring_sop_q[NUM_NODES-1];
  assign rt_eop    = ring_eop_q[NUM_NODES-1];
  assign rt_commit = ring_commit_q[NUM_NODES-1];
  assign rt_data   = ring_payload ? tail_data : ring_data_q[NUM_NODES-1];
  wire unused_tail = ^{tail_valid, tail_sop, tail_eop, tail_commit};
`else
  assign rt_valid  = tail_valid;
  assign rt_sop    = tail_sop;
  assign rt_eop    = tail_eop;
  assign rt_commit = tail_commit;
  assign rt_data   = tail_data;
`endif

  // Logic BIST generator inputs, tied low so that the heads take pad words
  // only. With LB_FREE both copies share free generator and capture-idle
  // inputs instead, which allows any generated word, a CONFIG included.
`ifdef LB_FREE
  wire        lb_pending = lb_pending_in;
  wire        lb_active = lb_active_in;
  wire        lb_valid = lb_valid_in;
  wire [31:0] lb_data = lb_data_in;
  wire        cap_hs_idle = cap_hs_idle_in;
`else
  wire        lb_pending = 1'b0;
  wire        lb_active = 1'b0;
  wire        lb_valid = 1'b0;
  wire [31:0] lb_data = 32'd0;
  wire        cap_hs_idle = 1'b0;
  wire        unused_lb = ^{lb_pending_in, lb_active_in, lb_valid_in, lb_data_in, cap_hs_idle_in};
`endif

  fr_host #(
      .NUM_NODES(NUM_NODES)
  ) u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_ready         (gold_in_ready),
      .in_data          (in_data),
      .out_valid        (gold_out_valid),
      .out_data         (gold_out_data),
      .out_sop          (gold_out_sop),
      .out_eop          (gold_out_eop),
      .rh_valid         (gold_rh_valid),
      .rh_sop           (gold_rh_sop),
      .rh_eop           (gold_rh_eop),
      .rh_commit        (gold_rh_commit),
      .rh_data          (gold_rh_data),
      .rt_valid         (rt_valid),
      .rt_sop           (rt_sop),
      .rt_eop           (rt_eop),
      .rt_commit        (rt_commit),
      .rt_data          (rt_data),
      .cap_start        (gold_cap_start),
      .cap_done         (cap_done),
      .cap_fault        (cap_fault),
      .cap_upd_pending  (cap_upd_pending),
      .cap_hs_idle      (cap_hs_idle),
      .host_quiet       (gold_host_quiet),
      .lb_pending       (lb_pending),
      .lb_quiet         (gold_lb_quiet),
      .lb_geo_ok        (gold_lb_geo_ok),
      .lb_pattern_len   (gold_lb_pattern_len),
      .lb_flush_len     (gold_lb_flush_len),
      .lb_active        (lb_active),
      .lb_valid         (lb_valid),
      .lb_data          (lb_data),
      .lb_pop           (gold_lb_pop),
      .pk_in_valid      (pk_in_valid),
      .pk_in_ready      (gold_pk_in_ready),
      .pk_in_data       (pk_in_data),
      .pk_cut           (gold_pk_cut),
      .pk_keep          (gold_pk_keep),
      .pk_out_free      (pk_out_free),
      .tap_wr_host      (tap_wr_host),
      .tap_wr_host_data (tap_wr_host_data),
      .seg_host_rd      (gold_seg_host_rd),
      .host_unconfigured(gold_host_unconfigured),
      .host_resync      (gold_host_resync)
  );

  fr_host_mutant #(
      .NUM_NODES(NUM_NODES)
  ) u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_ready         (gate_in_ready),
      .in_data          (in_data),
      .out_valid        (gate_out_valid),
      .out_data         (gate_out_data),
      .out_sop          (gate_out_sop),
      .out_eop          (gate_out_eop),
      .rh_valid         (gate_rh_valid),
      .rh_sop           (gate_rh_sop),
      .rh_eop           (gate_rh_eop),
      .rh_commit        (gate_rh_commit),
      .rh_data          (gate_rh_data),
      .rt_valid         (rt_valid),
      .rt_sop           (rt_sop),
      .rt_eop           (rt_eop),
      .rt_commit        (rt_commit),
      .rt_data          (rt_data),
      .cap_start        (gate_cap_start),
      .cap_done         (cap_done),
      .cap_fault        (cap_fault),
      .cap_upd_pending  (cap_upd_pending),
      .cap_hs_idle      (cap_hs_idle),
      .host_quiet       (gate_host_quiet),
      .lb_pending       (lb_pending),
      .lb_quiet         (gate_lb_quiet),
      .lb_geo_ok        (gate_lb_geo_ok),
      .lb_pattern_len   (gate_lb_pattern_len),
      .lb_flush_len     (gate_lb_flush_len),
      .lb_active        (lb_active),
      .lb_valid         (lb_valid),
      .lb_data          (lb_data),
      .lb_pop           (gate_lb_pop),
      .pk_in_valid      (pk_in_valid),
      .pk_in_ready      (gate_pk_in_ready),
      .pk_in_data       (pk_in_data),
      .pk_cut           (gate_pk_cut),
      .pk_keep          (gate_pk_keep),
      .pk_out_free      (pk_out_free),
      .tap_wr_host      (tap_wr_host),
      .tap_wr_host_data (tap_wr_host_data),
      .seg_host_rd      (gate_seg_host_rd),
      .host_unconfigured(gate_host_unconfigured),
      .host_resync      (gate_host_resync)
  );

  // Both copies start from the same state. Registers with a reset take
  // their reset values, the others any value as long as it is the same.
  wire same_unreset =
      (u_gold.crc_q == u_gate.crc_q) &&
      (u_gold.rh_data_q == u_gate.rh_data_q) &&
      (u_gold.word_crc_ok_q == u_gate.word_crc_ok_q) &&
      (u_gold.word_data_q == u_gate.word_data_q) &&
      (u_gold.word_format_ok_q == u_gate.word_format_ok_q) &&
      (u_gold.cfg_store_q[0] == u_gate.cfg_store_q[0]) &&
      (u_gold.cfg_store_q[1] == u_gate.cfg_store_q[1]) &&
      (u_gold.u_cfg.bad_s1 == u_gate.u_cfg.bad_s1) &&
      (u_gold.u_cfg.enabled_s1 == u_gate.u_cfg.enabled_s1) &&
      (u_gold.u_cfg.compare_s1 == u_gate.u_cfg.compare_s1) &&
      (u_gold.u_cfg.frames_s1 == u_gate.u_cfg.frames_s1) &&
      (u_gold.u_cfg.hold_product_q == u_gate.u_cfg.hold_product_q) &&
      (u_gold.u_cfg.mul_bits_q == u_gate.u_cfg.mul_bits_q) &&
      (u_gold.u_cfg.mul_stride_q == u_gate.u_cfg.mul_stride_q) &&
      (u_gold.u_cfg.product_q == u_gate.u_cfg.product_q) &&
      (u_gold.u_cfg.warmup_s1 == u_gate.u_cfg.warmup_s1) &&
      (u_gold.u_cfg.width_s1 == u_gate.u_cfg.width_s1) &&
      (u_gold.u_in.in_word_q == u_gate.u_in.in_word_q) &&
      (u_gold.u_in.fifo_q[0] == u_gate.u_in.fifo_q[0]) &&
      (u_gold.u_in.fifo_q[1] == u_gate.u_in.fifo_q[1]) &&
      (u_gold.u_in.fifo_q[2] == u_gate.u_in.fifo_q[2]) &&
      (u_gold.u_pack.window_q[0] == u_gate.u_pack.window_q[0]) &&
      (u_gold.u_pack.window_q[1] == u_gate.u_pack.window_q[1]) &&
      (u_gold.u_pack.window_q[2] == u_gate.u_pack.window_q[2]) &&
      (u_gold.u_tail.out_data_q == u_gate.u_tail.out_data_q) &&
      (u_gold.u_tail.pack_q == u_gate.u_tail.pack_q) &&
      (u_gold.u_tail.skid_commit_q == u_gate.u_tail.skid_commit_q) &&
      (u_gold.u_tail.skid_data_q == u_gate.u_tail.skid_data_q) &&
      (u_gold.u_tail.skid_header_q == u_gate.u_tail.skid_header_q) &&
      (u_gold.u_tail.skid_trailer_q == u_gate.u_tail.skid_trailer_q);

  always @* begin
    if (!started) assume (same_unreset && (u_gold.word_length_ok_q == u_gate.word_length_ok_q));
  end

`ifdef MATCH_STATE
  // Strengthening for the induction: every register is the same in both
  // copies, except for the geometry register under test and the few that
  // copy it, each kept apart only where the head does not use it.
  localparam [3:0] ST_PAYLOAD = 4'd2;
  localparam [3:0] ST_PACK = 4'd3;
  localparam [3:0] ST_CFG_FWD = 4'd9;
  localparam [3:0] OP_CONFIG = 4'd1;
  localparam [3:0] OP_PATTERN = 4'd3;

  wire same_reset =
      (u_gold.cfg_crc_ok_q == u_gate.cfg_crc_ok_q) &&
      (u_gold.dropped_q == u_gate.dropped_q) &&
      (u_gold.fwd_prefix_q == u_gate.fwd_prefix_q) &&
      (u_gold.fwd_rank_q == u_gate.fwd_rank_q) &&
      (u_gold.fwd_step_q == u_gate.fwd_step_q) &&
      (u_gold.geo_enabled_q == u_gate.geo_enabled_q) &&
      (u_gold.geo_flush_len_q == u_gate.geo_flush_len_q) &&
      (u_gold.geo_compare_q == u_gate.geo_compare_q) &&
      (u_gold.geo_frames_q == u_gate.geo_frames_q) &&
      (u_gold.geo_hold_word_q == u_gate.geo_hold_word_q) &&
      (u_gold.geo_pattern_tail_q == u_gate.geo_pattern_tail_q) &&
      (u_gold.geo_stream_q == u_gate.geo_stream_q) &&
      (u_gold.hold_armed_q == u_gate.hold_armed_q) &&
      (u_gold.hold_index_q == u_gate.hold_index_q) &&
      (u_gold.hunting_q == u_gate.hunting_q) &&
      (u_gold.lb_active_last_q == u_gate.lb_active_last_q) &&
      (u_gold.hunt_counted_q == u_gate.hunt_counted_q) &&
      (u_gold.packet_capture_q == u_gate.packet_capture_q) &&
      (u_gold.packet_opcode_q == u_gate.packet_opcode_q) &&
      (u_gold.resync_q == u_gate.resync_q) &&
      (u_gold.rh_commit_q == u_gate.rh_commit_q) &&
      (u_gold.rh_eop_q == u_gate.rh_eop_q) &&
      (u_gold.rh_sop_q == u_gate.rh_sop_q) &&
      (u_gold.rh_valid_q == u_gate.rh_valid_q) &&
      (u_gold.ring_index_q == u_gate.ring_index_q) &&
      (u_gold.state_q == u_gate.state_q) &&
      (u_gold.u_cfg.acc_bad_q == u_gate.u_cfg.acc_bad_q) &&
      (u_gold.u_cfg.acc_compare_q == u_gate.u_cfg.acc_compare_q) &&
      (u_gold.u_cfg.acc_bits_q == u_gate.u_cfg.acc_bits_q) &&
      (u_gold.u_cfg.acc_enabled_q == u_gate.u_cfg.acc_enabled_q) &&
      (u_gold.u_cfg.acc_frames_q == u_gate.u_cfg.acc_frames_q) &&
      (u_gold.u_cfg.acc_min_warmup_q == u_gate.u_cfg.acc_min_warmup_q) &&
      (u_gold.u_cfg.last_s1 == u_gate.u_cfg.last_s1) &&
      (u_gold.u_cfg.last_s2 == u_gate.u_cfg.last_s2) &&
      (u_gold.u_cfg.mul_busy_q == u_gate.u_cfg.mul_busy_q) &&
      (u_gold.u_cfg.mul_step_q == u_gate.u_cfg.mul_step_q) &&
      (u_gold.u_cfg.word_valid_s1 == u_gate.u_cfg.word_valid_s1) &&
      (u_gold.u_in.fifo_count_q == u_gate.u_in.fifo_count_q) &&
      (u_gold.u_in.fifo_opened_q == u_gate.u_in.fifo_opened_q) &&
      (u_gold.u_in.frame_left_q == u_gate.u_in.frame_left_q) &&
      (u_gold.u_in.frame_open_q == u_gate.u_in.frame_open_q) &&
      (u_gold.u_in.in_ready_q == u_gate.u_in.in_ready_q) &&
      (u_gold.u_in.pad_ready_q == u_gate.u_in.pad_ready_q) &&
      (u_gold.u_in.queue_ready_q == u_gate.u_in.queue_ready_q) &&
      (u_gold.u_in.in_word_valid_q == u_gate.u_in.in_word_valid_q) &&
      (u_gold.u_pack.frame_word_q == u_gate.u_pack.frame_word_q) &&
      (u_gold.u_pack.frames_left_q == u_gate.u_pack.frames_left_q) &&
      (u_gold.u_pack.space_q[0] == u_gate.u_pack.space_q[0]) &&
      (u_gold.u_pack.space_q[1] == u_gate.u_pack.space_q[1]) &&
      (u_gold.u_pack.space_q[2] == u_gate.u_pack.space_q[2]) &&
      (u_gold.u_pack.space_q[3] == u_gate.u_pack.space_q[3]) &&
      (u_gold.u_pack.window_count_q == u_gate.u_pack.window_count_q) &&
      (u_gold.u_pack.window_offset_q == u_gate.u_pack.window_offset_q) &&
      (u_gold.u_src.geo_ok_q == u_gate.u_src.geo_ok_q) &&
      (u_gold.u_status.drop_count_q[0] == u_gate.u_status.drop_count_q[0]) &&
      (u_gold.u_status.drop_count_q[1] == u_gate.u_status.drop_count_q[1]) &&
      (u_gold.u_status.drop_count_q[2] == u_gate.u_status.drop_count_q[2]) &&
      (u_gold.u_status.drop_count_q[3] == u_gate.u_status.drop_count_q[3]) &&
      (u_gold.u_status.drop_count_q[4] == u_gate.u_status.drop_count_q[4]) &&
      (u_gold.u_status.drop_count_q[5] == u_gate.u_status.drop_count_q[5]) &&
      (u_gold.u_status.host_action_q == u_gate.u_status.host_action_q) &&
      (u_gold.u_status.host_pending_q == u_gate.u_status.host_pending_q) &&
      (u_gold.u_status.inflight_count_q == u_gate.u_status.inflight_count_q) &&
      (u_gold.u_status.host_source_written_q == u_gate.u_status.host_source_written_q) &&
      (u_gold.u_status.host_keep_written_q == u_gate.u_status.host_keep_written_q) &&
      (u_gold.u_status.host_source_q == u_gate.u_status.host_source_q) &&
      (u_gold.u_status.host_keep_q == u_gate.u_status.host_keep_q) &&
      (u_gold.u_status.host_source_cut_q == u_gate.u_status.host_source_cut_q) &&
      (u_gold.u_status.ring_count_q == u_gate.u_status.ring_count_q) &&
      (u_gold.u_status.out_sent_last_q == u_gate.u_status.out_sent_last_q) &&
      (u_gold.u_status.credit_ok_q == u_gate.u_status.credit_ok_q) &&
      (u_gold.u_tail.config_keep_q == u_gate.u_tail.config_keep_q) &&
      (u_gold.u_tail.crc_q == u_gate.u_tail.crc_q) &&
      (u_gold.u_tail.fault_q == u_gate.u_tail.fault_q) &&
      (u_gold.u_tail.frame_left_q == u_gate.u_tail.frame_left_q) &&
      (u_gold.u_tail.out_header_q == u_gate.u_tail.out_header_q) &&
      (u_gold.u_tail.out_trailer_q == u_gate.u_tail.out_trailer_q) &&
      (u_gold.u_tail.out_valid_q == u_gate.u_tail.out_valid_q) &&
      (u_gold.u_tail.pack_bits_q == u_gate.u_tail.pack_bits_q) &&
      (u_gold.u_tail.packet_capture_q == u_gate.u_tail.packet_capture_q) &&
      (u_gold.u_tail.packet_config_q == u_gate.u_tail.packet_config_q) &&
      (u_gold.u_tail.packet_paced_q == u_gate.u_tail.packet_paced_q) &&
      (u_gold.u_tail.skid_valid_q == u_gate.u_tail.skid_valid_q) &&
      (u_gold.u_tail.tail_bits_q == u_gate.u_tail.tail_bits_q) &&
      (u_gold.unconfigured_q == u_gate.unconfigured_q) &&
      (u_gold.word_valid_q == u_gate.word_valid_q) &&
      (u_gold.word_opened_q == u_gate.word_opened_q) &&
      (u_gold.word_generated_q == u_gate.word_generated_q) &&
      (u_gold.words_left_q == u_gate.words_left_q);

  wire unconfigured = u_gold.unconfigured_q;
  wire [3:0] state = u_gold.state_q;
  wire same_bits = (u_gold.geo_bits_q == u_gate.geo_bits_q);
  wire same_pattern_len = (u_gold.geo_pattern_len_q == u_gate.geo_pattern_len_q);
  wire same_length_ok = (u_gold.word_length_ok_q == u_gate.word_length_ok_q);
  wire same_tail = (u_gold.packet_tail_q == u_gate.packet_tail_q);
  wire same_frame_left = (u_gold.u_pack.frame_left_q == u_gate.u_pack.frame_left_q);
  wire same_done = (u_gold.u_cfg.geo_done_q == u_gate.u_cfg.geo_done_q);

  always @* begin
    assert (same_unreset);
    assert (same_reset);
    assert (u_gold.u_src.geo_ok_q == (!u_gold.unconfigured_q && !u_gold.geo_compare_q));
  end

`ifdef GEO_BITS
  // The frame width is loaded by an accepted CONFIG only, and is read by a
  // packed PATTERN or FLUSH, the forwarded CONFIG and a CONFIG header coming
  // back on the ring, all of which need the head configured.
  wire head_config = u_gold.rh_valid_q && u_gold.rh_sop_q && (u_gold.rh_data_q[31:28] == OP_CONFIG);
  reg ring_config;
  integer k;
  always @* begin
    ring_config = 1'b0;
    for (k = 0; k < NUM_NODES; k = k + 1) begin
      if (ring_valid_q[k] && ring_sop_q[k] && (ring_data_q[k][31:28] == OP_CONFIG)) ring_config = 1'b1;
    end
  end

  always @* begin
    assert (same_pattern_len && same_length_ok && same_done);
    if (!same_bits) assert (unconfigured && (state != ST_PACK) && (state != ST_CFG_FWD));
    if (!same_bits) assert (!head_config && !ring_config);
    if (!same_tail) assert (state != ST_PAYLOAD);
    if (!same_frame_left) assert (state != ST_PACK);
  end
`elsif GEO_PATTERN_LEN
  // The pattern length is loaded by an accepted CONFIG only and is checked
  // against PATTERN headers only while the head is configured. A header
  // checked against the old length can sit in the decision register across
  // the accept only as the CONFIG trailer, which is never length-checked.
  wire word_pattern = (u_gold.word_data_q[31:28] == OP_PATTERN);

  always @* begin
    assert (same_bits && same_tail && same_frame_left && same_done);
    if (!same_pattern_len) assert (unconfigured);
    if (!same_length_ok) assert (word_pattern && (unconfigured || (state == ST_CFG_FWD) || !u_gold.word_valid_q));
  end
`elsif GEO_DONE
  // The CONFIG checker's done flag is read only in the check state. The head
  // reaches that state only through an accepted CONFIG header, whose start
  // clears the flag in both copies, and until then the mutant holds 1 where
  // the original holds 0.
  localparam [3:0] ST_CFG_STORE = 4'd6;
  localparam [3:0] ST_CFG_TRAILER = 4'd7;
  localparam [3:0] ST_CFG_CHECK = 4'd8;

  always @* begin
    assert (same_bits && same_pattern_len && same_length_ok && same_tail && same_frame_left);
    if (!same_done) assert (!u_gold.u_cfg.geo_done_q && u_gate.u_cfg.geo_done_q);
    if (!same_done) assert ((state != ST_CFG_STORE) && (state != ST_CFG_TRAILER) && (state != ST_CFG_CHECK));
  end
`else
  always @* begin
    assert (same_bits && same_pattern_len && same_length_ok && same_tail && same_frame_left && same_done);
  end
`endif
`endif

  // every output port, every cycle
  always @* begin
    assert (gold_in_ready == gate_in_ready);
    assert (gold_out_valid == gate_out_valid);
    assert (gold_out_data == gate_out_data);
    assert (gold_rh_valid == gate_rh_valid);
    assert (gold_rh_sop == gate_rh_sop);
    assert (gold_rh_eop == gate_rh_eop);
    assert (gold_rh_commit == gate_rh_commit);
    assert (gold_rh_data == gate_rh_data);
    assert (gold_cap_start == gate_cap_start);
    assert (gold_host_quiet == gate_host_quiet);
    assert (gold_seg_host_rd == gate_seg_host_rd);
    assert (gold_host_unconfigured == gate_host_unconfigured);
    assert (gold_host_resync == gate_host_resync);
    assert (gold_out_sop == gate_out_sop);
    assert (gold_out_eop == gate_out_eop);
    assert (gold_lb_quiet == gate_lb_quiet);
    assert (gold_lb_geo_ok == gate_lb_geo_ok);
    assert (gold_lb_pop == gate_lb_pop);
    assert (gold_pk_in_ready == gate_pk_in_ready);
    assert (gold_pk_cut == gate_pk_cut);
    assert (gold_pk_keep == gate_pk_keep);
    // The generator takes the lengths only at a grant, which needs lb_geo_ok.
    if (gold_lb_geo_ok) begin
      assert (gold_lb_pattern_len == gate_lb_pattern_len);
      assert (gold_lb_flush_len == gate_lb_flush_len);
    end
  end

endmodule
