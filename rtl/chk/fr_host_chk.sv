// Bound checks for the packet bus head and tail
module fr_host_chk #(
    parameter int NUM_NODES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [31:0] in_data,
    input logic out_valid,
    input logic rh_valid,
    input logic rh_sop,
    input logic rh_eop,
    input logic rh_commit,
    input logic [31:0] rh_data,
    input logic cap_start,
    input logic cap_done,
    input logic host_quiet,
    input logic update_stop,
    input logic head_starved,
    input logic queue_empty,
    input logic [63:0] seg_host_rd,
    input logic [3:0] state_q,
    input logic pack_emit,
    input logic [1:0] frame_word,
    input logic hold_hit,
    input logic emit,
    input logic emit_sop,
    input logic emit_eop,
    input logic hold_armed_q,
    input logic clear_counters,
    input logic host_apply,
    input logic clear_action,
    input logic [1:0] fifo_count_q,
    input logic in_word_valid_q,
    input logic fifo_pop,
    input logic inflight_empty,
    input logic trailer_emit,
    input logic trailer_out,
    input logic [16:0] geo_frames_q,
    input logic tail_push,
    input logic tail_sop,
    input logic tail_eop,
    input logic [15:0] tail_length,
    input logic tail_skid_valid,
    input logic tail_push_second,
    input logic tail_packed,
    input logic [5:0] tail_take_bits,
    input logic [31:0] rt_data,
    input logic hunt_end,
    input logic hunt_single,
    input logic hunting_q,
    input logic unconfigured_q,
    input logic [15:0] word_length,
    input logic frame_open_q,
    input logic [15:0] frame_left_q,
    input logic lb_pending,
    input logic lb_active,
    input logic lb_valid,
    input logic lb_pop,
    input logic lb_quiet,
    input logic lb_geo_ok,
    input logic geo_compare_q,
    input logic word_valid_q,
    input logic drop_advance,
    input logic emit_commit,
    input logic pad_in_ready,
    input logic pk_in_ready,
    input logic pk_keep,
    input logic pk_cut,
    input logic [8:0] pk_out_free,
    input logic host_source,
    input logic host_keep,
    input logic credit_stop,
    input logic credit_wait,
    input logic tap_wr_host,
    input logic [3:0] tap_wr_host_data,
    input logic rt_valid,
    input logic rt_sop,
    input logic rt_eop,
    input logic out_sop,
    input logic out_eop,
    input logic tail_pending
);

  `include "fr_pkt.vh"
  `include "fr_seg.vh"

  localparam int SPACING = FR_SHIFT_SPACING;
  localparam int CAUSES = FR_DROP_CAUSES;
  localparam int FRAME_WORDS = FR_PACE_BITS / FR_WORD_W;
  localparam logic [1:0] IN_DEPTH = 2'd3;
  localparam logic [3:0] ST_CFG_FWD = 4'd9;
  localparam logic [3:0] LAST_STATE = 4'd9;
  localparam logic [15:0] RING_CONFIG_WORDS = 16'(1 + 2 * NUM_NODES);

  // The flops are random until the first reset, so checking starts there. A
  // reset that is already low when the simulation starts has no falling edge,
  // so a clock edge in reset arms the checks too. An edge at time zero does not
  // count, because it comes from initial values settling.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n && $time != 0) reset_seen_q <= 1'b1;
  /* verilator lint_on PROCASSINIT */
  wire  checking = rst_n && reset_seen_q;

  // ring packet framing
  logic ring_open_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ring_open_q <= 1'b0;
    else if (rh_valid && rh_sop) ring_open_q <= 1'b1;
    else if (rh_valid && rh_eop) ring_open_q <= 1'b0;
  end

  a_idle_clean :
  assert property (@(posedge clk) disable iff (!checking) !rh_valid |-> !(rh_sop || rh_eop || rh_commit));

  a_sop_when_closed :
  assert property (@(posedge clk) disable iff (!checking) rh_valid && rh_sop |-> !ring_open_q && !rh_eop);

  a_eop_after_sop :
  assert property (@(posedge clk) disable iff (!checking) rh_valid && rh_eop |-> ring_open_q);

  a_commit_on_eop :
  assert property (@(posedge clk) disable iff (!checking) rh_commit |-> rh_eop);

  // ring-side CONFIG: word count, common word, zero geometry of disabled nodes
  logic ring_config_q;
  logic [15:0] ring_words_q;
  logic pad_enabled_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_config_q <= 1'b0;
      ring_words_q  <= '0;
      pad_enabled_q <= 1'b0;
    end else if (rh_valid && rh_sop) begin
      ring_config_q <= (rh_data[FR_HDR_OP_LSB+:FR_HDR_OP_W] == FR_OP_CONFIG);
      ring_words_q  <= '0;
    end else if (rh_valid && !rh_eop) begin
      ring_words_q <= ring_words_q + 16'd1;
      if (ring_words_q[0]) pad_enabled_q <= rh_data[FR_CFG_EN];
    end
  end

  wire ring_config_word = rh_valid && !rh_sop && !rh_eop && ring_config_q;

  a_config_ring_length :
  assert property (@(posedge clk) disable iff (!checking)
      rh_valid && rh_eop && ring_config_q |-> ring_words_q == RING_CONFIG_WORDS);

  a_config_ring_no_overrun :
  assert property (@(posedge clk) disable iff (!checking)
      ring_config_word |-> ring_words_q < RING_CONFIG_WORDS);

  a_config_common_word :
  assert property (@(posedge clk) disable iff (!checking)
      ring_config_word && (ring_words_q == 16'd0) |->
      rh_data[FR_RCFG_N_LSB+:FR_RCFG_N_W] == geo_frames_q && rh_data[31:FR_RCFG_SB_LSB+FR_RCFG_SB_W] == '0);

  a_config_reserved_zero :
  assert property (@(posedge clk) disable iff (!checking)
      ring_config_word && ring_words_q[0] |-> rh_data[FR_CFG_RSVD_LSB+:FR_CFG_RSVD_W] == '0);

  a_config_disabled_geometry :
  assert property (@(posedge clk) disable iff (!checking)
      ring_config_word && (ring_words_q != 16'd0) && !ring_words_q[0] && !pad_enabled_q |-> rh_data == '0);

  a_config_enabled_span :
  assert property (@(posedge clk) disable iff (!checking)
      ring_config_word && (ring_words_q != 16'd0) && !ring_words_q[0] && pad_enabled_q |->
      rh_data[FR_GEO_SPAN_LSB+:FR_GEO_SPAN_W] != '0);

  // pads in reset, sampled once the reset has been low for a whole cycle
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n [* 2] |-> !in_ready && !out_valid);

  // paced frames, each word position of a frame on its own
  genvar w;
  generate
    for (w = 0; w < FRAME_WORDS; w = w + 1) begin : g_pace
      wire word_out = pack_emit && (frame_word == w);
      a_frame_spacing :
      assert property (@(posedge clk) disable iff (!checking) word_out |=> !word_out [* (SPACING - 1)]);
    end
  endgenerate

  a_hold_stops_word :
  assert property (@(posedge clk) disable iff (!checking) hold_hit |-> !(emit && !emit_sop && !emit_eop));

  // drop counters saturate
  wire clear_any = clear_counters || (host_apply && clear_action);
  logic clear_last_q;
  logic [8*CAUSES-1:0] counts_last_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_last_q  <= 1'b1;
      counts_last_q <= '0;
    end else begin
      clear_last_q  <= clear_any;
      counts_last_q <= seg_host_rd[FR_HOST_DROP_LSB+:8*CAUSES];
    end
  end

  genvar c;
  generate
    for (c = 0; c < CAUSES; c = c + 1) begin : g_drop
      wire [7:0] count = seg_host_rd[FR_HOST_DROP_LSB+8*c+:8];
      wire [7:0] count_last = counts_last_q[8*c+:8];
      a_drop_steps :
      assert property (@(posedge clk) disable iff (!checking)
          !clear_last_q |-> (count == count_last) || ((count_last != 8'hFF) && (count == count_last + 8'd1)));
    end
  endgenerate

  // capture hold
  a_done_disarms :
  assert property (@(posedge clk) disable iff (!checking) cap_done && !trailer_emit |=> !hold_armed_q);

  a_cap_start_armed :
  assert property (@(posedge clk) disable iff (!checking) cap_start |-> hold_armed_q);

  a_cap_done_armed :
  assert property (@(posedge clk) disable iff (!checking) cap_done |-> hold_armed_q);

  // A CONFIG goes on the ring only while no capture is armed or running.
  a_config_after_capture :
  assert property (@(posedge clk) disable iff (!checking) state_q == ST_CFG_FWD |-> !hold_armed_q);

  a_quiet_no_traffic :
  assert property (@(posedge clk) disable iff (!checking) host_quiet |-> !rh_valid && !hold_armed_q);

  // Pad framing by the header lengths, with a word that fails the CRC-8 or
  // the opcode and flags check, or a CONFIG, STATUS or CLEAR of the wrong
  // length, taken as a packet of one word. When the head takes a header by its
  // length the framing is set to that packet, and when a hunt finds a header
  // that the framing opened a packet at and the head drops it, that header is
  // a packet of one word. The words taken and not yet decided are then framed
  // again behind it. The head is quiet for an update only at a boundary of
  // this framing and with no word taken in that cycle.
  function automatic logic pad_header_ok(input logic [31:0] word);
    logic [7:0] crc;
    logic [3:0] opcode;
    logic [3:0] flags;
    logic [FR_HDR_LEN_W-1:0] length;
    crc = FR_CRC8_INIT;
    for (int i = 31; i >= 8; i--) begin
      crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ word[i]) ? FR_CRC8_POLY : 8'h00);
    end
    opcode = word[FR_HDR_OP_LSB+:FR_HDR_OP_W];
    flags  = word[FR_HDR_FLAGS_LSB+:FR_HDR_FLAGS_W];
    length = word[FR_HDR_LEN_LSB+:FR_HDR_LEN_W];
    return (crc == word[7:0]) && (opcode >= FR_OP_CONFIG) && (opcode <= FR_OP_CLEAR) &&
        ((flags & ~((opcode == FR_OP_PATTERN) ? FR_FLAGS_PATTERN_MASK : 4'b0000)) == 4'b0000) &&
        !(((opcode == FR_OP_CONFIG) || (opcode == FR_OP_STATUS)) && (32'(length) != NUM_NODES)) &&
        !((opcode == FR_OP_CLEAR) && (length != '0));
  endfunction

  // words a header at a boundary opens, itself excluded
  function automatic logic [16:0] pad_opens(input logic [31:0] word);
    return pad_header_ok(word) ? 17'(word[FR_HDR_LEN_LSB+:FR_HDR_LEN_W]) + 17'd1 : 17'd0;
  endfunction

  localparam int AHEAD = 4;
  logic [16:0] pad_due_q;
  logic [2:0] pad_ahead_q;
  logic [31:0] ahead_word_q[AHEAD];
  logic [AHEAD-1:0] ahead_opened_q;
  logic head_opened_q;
  logic pad_take;
  logic pad_fix;
  logic [16:0] base_due;
  logic [AHEAD-1:0] base_opened;
  assign pad_take = in_valid && in_ready;
  // Generated headers during a logic BIST run do not frame the pads.
  assign pad_fix  = (hunt_end || (hunt_single && head_opened_q)) && !lb_active;

  always_comb begin
    base_due = pad_due_q;
    base_opened = ahead_opened_q;
    if (pad_fix) begin
      base_due = hunt_end ? 17'(word_length) + 17'd1 : 17'd0;
      for (int i = 0; i < AHEAD; i++) begin
        if (i < int'(pad_ahead_q)) begin
          base_opened[i] = (base_due == '0) && pad_header_ok(ahead_word_q[i]);
          base_due = (base_due == '0) ? pad_opens(ahead_word_q[i]) : base_due - 17'd1;
        end
      end
    end
  end

  // words taken from the pads and not yet loaded for the head's decision,
  // oldest first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad_due_q <= '0;
      pad_ahead_q <= '0;
      ahead_opened_q <= '0;
      head_opened_q <= 1'b0;
    end else begin
      int fill;
      fill = int'(pad_ahead_q) - int'(fifo_pop);
      if (fifo_pop) head_opened_q <= base_opened[0];
      for (int i = 0; i < AHEAD; i++) begin
        if (fifo_pop) begin
          ahead_opened_q[i] <= (i + 1 < AHEAD) ? base_opened[(i+1)%AHEAD] : 1'b0;
          ahead_word_q[i]   <= ahead_word_q[(i+1)%AHEAD];
        end else begin
          ahead_opened_q[i] <= base_opened[i];
        end
      end
      if (pad_take && (fill < AHEAD)) begin
        ahead_word_q[fill%AHEAD]   <= in_data;
        ahead_opened_q[fill%AHEAD] <= (base_due == '0) && pad_header_ok(in_data);
      end
      pad_ahead_q <= pad_ahead_q + 3'(pad_take) - 3'(fifo_pop);
      if (pad_take) pad_due_q <= (base_due == '0) ? pad_opens(in_data) : base_due - 17'd1;
      else pad_due_q <= base_due;
    end
  end

  a_pad_ahead_bound :
  assert property (@(posedge clk) disable iff (!checking) pad_ahead_q <= 3'(AHEAD));

  a_quiet_pad_boundary :
  assert property (@(posedge clk) disable iff (!checking) host_quiet |-> (pad_due_q == '0) && !pad_take);

  // With nothing buffered the design's framing stands after the same words.
  a_pad_framing_match :
  assert property (@(posedge clk) disable iff (!checking)
      (pad_ahead_q == '0) && !pad_fix |->
      (frame_open_q == (pad_due_q != '0)) && (!frame_open_q || (17'(frame_left_q) + 17'd1 == pad_due_q)));

  // An unconfigured head never skips a header that a hunt finds.
  a_hunt_no_skip :
  assert property (@(posedge clk) disable iff (!checking)
      (state_q == 4'd0) && hunting_q && unconfigured_q |=> state_q != 4'd1);

  // The tail packs paced frames without masking, so every bit of a packed ring
  // word outside its frame must arrive as zero.
  a_tail_outside_frame_zero :
  assert property (@(posedge clk) disable iff (!checking)
      tail_packed && (tail_take_bits < 6'd32) |-> (rt_data >> tail_take_bits) == '0);

  // A head left inside a packet with nothing buffered and no word coming gets
  // words while an update waits, or the update is never applied.
  a_update_no_starve :
  assert property (@(posedge clk) disable iff (!checking)
      update_stop && head_starved && queue_empty && !(in_valid && in_ready) |=> in_ready);

  // segment read view
  a_seg_view :
  assert property (@(posedge clk) disable iff (!checking)
      seg_host_rd[FR_HOST_HOLD] == hold_armed_q && seg_host_rd[FR_HOST_SOURCE_ACTIVE] == host_source &&
      seg_host_rd[FR_HOST_KEEP_ACTIVE] == host_keep && seg_host_rd[FR_HOST_CREDIT_WAIT] == credit_wait &&
      seg_host_rd[FR_HOST_FORCE_UNCONFIGURED:FR_HOST_CLEAR_COUNTERS] == '0 &&
      seg_host_rd[FR_HOST_DROP_LSB-1:FR_HOST_KEEP+1] == '0 && seg_host_rd[63:FR_HOST_CREDIT_WAIT+1] == '0);

  // SOURCE and KEEP read back as last written. An update without an action
  // bit that writes them back is ignored, and any other one waits, which
  // shows in the read view in the next cycle, well inside the update gap.
  wire [1:0] write_fields = tap_wr_host_data[FR_HOST_KEEP:FR_HOST_SOURCE];
  wire [1:0] read_fields = seg_host_rd[FR_HOST_KEEP:FR_HOST_SOURCE];
  wire read_pending = seg_host_rd[FR_HOST_PENDING];
  wire host_write_ignored = (tap_wr_host_data[FR_HOST_FORCE_UNCONFIGURED:FR_HOST_CLEAR_COUNTERS] == '0) &&
      (write_fields == read_fields);

  logic write_taken_q;
  logic write_ignored_q;
  logic [1:0] fields_expected_q;
  logic pending_before_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_taken_q <= 1'b0;
      write_ignored_q <= 1'b0;
      fields_expected_q <= '0;
      pending_before_q <= 1'b0;
    end else begin
      write_taken_q <= tap_wr_host && !host_write_ignored;
      write_ignored_q <= tap_wr_host && host_write_ignored && !host_apply;
      fields_expected_q <= (tap_wr_host && !host_write_ignored) ? write_fields : read_fields;
      pending_before_q <= read_pending;
    end
  end

  a_host_write_waits :
  assert property (@(posedge clk) disable iff (!checking)
      write_taken_q |-> read_pending && (read_fields == fields_expected_q));

  a_host_write_ignored :
  assert property (@(posedge clk) disable iff (!checking)
      write_ignored_q |-> (read_pending == pending_before_q) && (read_fields == fields_expected_q));

  // SOURCE and KEEP in effect change only where an update is applied, and a
  // burst is cut in the first cycle of the pads source or of a logic BIST run.
  logic source_last_q;
  logic keep_last_q;
  logic apply_last_q;
  logic lb_active_last_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_last_q <= 1'b0;
      keep_last_q <= 1'b0;
      apply_last_q <= 1'b0;
      lb_active_last_q <= 1'b0;
    end else begin
      source_last_q <= host_source;
      keep_last_q <= host_keep;
      apply_last_q <= host_apply;
      lb_active_last_q <= lb_active;
    end
  end

  a_source_at_apply :
  assert property (@(posedge clk) disable iff (!checking)
      (host_source != source_last_q) || (host_keep != keep_last_q) |-> apply_last_q);

  a_cut :
  assert property (@(posedge clk) disable iff (!checking)
      pk_cut == ((source_last_q && !host_source) || (lb_active && !lb_active_last_q)));

  a_keep :
  assert property (@(posedge clk) disable iff (!checking) pk_keep == (host_source && host_keep && !lb_active));

  // one input port ready at a time, the one SOURCE selects
  a_ready_port :
  assert property (@(posedge clk) disable iff (!checking)
      (pad_in_ready || pk_in_ready) == in_ready && !(pad_in_ready && host_source) &&
      !(pk_in_ready && !host_source));

  a_queue_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n [* 2] |-> !pk_in_ready && !pad_in_ready);

  // The tail never returns more words than it took on the ring. Counted per
  // cycle, the words on its output, in its skid register and part-packed
  // grow by no more than the ring word that arrived.
  logic [1:0] tail_limit_q;
  logic tail_limit_valid_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_limit_q <= '0;
      tail_limit_valid_q <= 1'b0;
    end else begin
      tail_limit_q <= 2'(tail_skid_valid) + 2'(tail_pending) + 2'(rt_valid);
      tail_limit_valid_q <= 1'b1;
    end
  end

  a_tail_no_gain :
  assert property (@(posedge clk) disable iff (!checking)
      tail_limit_valid_q |-> 2'(out_valid) + 2'(tail_skid_valid) + 2'(tail_pending) <= tail_limit_q);

  // And per packet: the pad words of every returned packet, trailer
  // included, are at most its ring words.
  localparam int PACKETS = 4;
  logic [15:0] ring_in_q;
  logic [15:0] pad_out_q;
  logic [15:0] ring_taken_q[PACKETS];
  logic [2:0] ring_taken_count_q;
  wire ring_packet_end = rt_valid && rt_eop;
  wire pad_packet_end = out_valid && out_eop;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_in_q <= '0;
      pad_out_q <= '0;
      ring_taken_count_q <= '0;
    end else begin
      if (rt_valid) ring_in_q <= rt_sop ? 16'd1 : ring_in_q + 16'd1;
      if (out_valid) pad_out_q <= out_sop ? 16'd1 : pad_out_q + 16'd1;
      if (pad_packet_end) begin
        for (int i = 0; i < PACKETS - 1; i++) ring_taken_q[i] <= ring_taken_q[i+1];
      end
      if (ring_packet_end) begin
        ring_taken_q[int'(ring_taken_count_q)-int'(pad_packet_end)] <= ring_in_q + 16'd1;
      end
      ring_taken_count_q <= ring_taken_count_q + 3'(ring_packet_end) - 3'(pad_packet_end);
    end
  end

  a_packet_ring_count_bound :
  assert property (@(posedge clk) disable iff (!checking) ring_taken_count_q < 3'(PACKETS));

  a_packet_out_after_ring :
  assert property (@(posedge clk) disable iff (!checking) pad_packet_end |-> ring_taken_count_q != '0);

  a_packet_out_le_ring :
  assert property (@(posedge clk) disable iff (!checking)
      pad_packet_end |-> pad_out_q + 16'd1 <= ring_taken_q[0]);

  // PKT_OUT never overflows, seen from the head: a ring word goes out while
  // words are kept only if the free count, less a write it may not show yet,
  // covers that word, every ring word in flight and every word the tail
  // holds. Between ring words the words owed only fall, by the tail check
  // above, so every kept word finds room.
  logic [5:0] flight_words_q;
  logic out_kept_last_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_words_q  <= '0;
      out_kept_last_q <= 1'b0;
    end else begin
      flight_words_q  <= flight_words_q + 6'(rh_valid) - 6'(rt_valid);
      out_kept_last_q <= out_valid && pk_keep;
    end
  end

  wire [9:0] words_owed = 10'(flight_words_q) + 10'(rh_valid) + 10'(out_valid) + 10'(tail_skid_valid) +
      10'(tail_pending);
  wire [9:0] free_sure = 10'(pk_out_free) - 10'(out_kept_last_q);

  a_ring_words_bound :
  assert property (@(posedge clk) disable iff (!checking) 32'(flight_words_q) <= NUM_NODES);

  a_credit_room :
  assert property (@(posedge clk) disable iff (!checking)
      emit && pk_keep |-> (10'(pk_out_free) >= 10'(out_kept_last_q)) && (free_sure >= words_owed + 10'd1));

  a_credit_stops_ring :
  assert property (@(posedge clk) disable iff (!checking) credit_stop |-> !emit);

  a_credit_wait_stopped :
  assert property (@(posedge clk) disable iff (!checking) credit_wait |-> credit_stop);

  // input queue and packets in flight
  a_state_legal :
  assert property (@(posedge clk) disable iff (!checking) state_q <= LAST_STATE);

  a_in_fifo_pop_nonempty :
  assert property (@(posedge clk) disable iff (!checking) fifo_pop |-> fifo_count_q != 2'd0);

  a_in_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!checking)
      in_word_valid_q && (fifo_count_q == IN_DEPTH) |-> fifo_pop);

  a_inflight_out_nonempty :
  assert property (@(posedge clk) disable iff (!checking) trailer_out |-> !inflight_empty);

  // Every packet leaves the tail with the length in its header, which is the
  // pad length in both directions.
  logic out_open_q;
  logic [15:0] out_length_q;
  logic [15:0] out_words_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open_q   <= 1'b0;
      out_length_q <= '0;
      out_words_q  <= '0;
    end else if (tail_push && tail_sop) begin
      out_open_q   <= 1'b1;
      out_length_q <= tail_length;
      out_words_q  <= '0;
    end else if (tail_push && tail_eop) begin
      out_open_q <= 1'b0;
    end else if (tail_push) begin
      out_words_q <= out_words_q + 16'd1;
    end
  end

  a_out_header_when_closed :
  assert property (@(posedge clk) disable iff (!checking) tail_push && tail_sop |-> !out_open_q);

  a_out_payload_in_packet :
  assert property (@(posedge clk) disable iff (!checking)
      tail_push && !tail_sop |-> out_open_q && (tail_eop || (out_words_q < out_length_q)));

  a_tail_skid_room :
  assert property (@(posedge clk) disable iff (!checking) tail_skid_valid |-> !tail_push_second);

  // logic BIST run
  a_run_quiet_boundary :
  assert property (@(posedge clk) disable iff (!checking)
      lb_quiet |-> lb_pending && !lb_active && (pad_due_q == '0) && !pad_take && !in_ready);

  // From the decision to the end of a run no pad word is taken or loaded.
  a_run_pads_stopped :
  assert property (@(posedge clk) disable iff (!checking) lb_quiet || lb_active |=> !in_ready);

  a_run_no_pad_word :
  assert property (@(posedge clk) disable iff (!checking) lb_active |-> !pad_take && !fifo_pop);

  a_run_no_drop :
  assert property (@(posedge clk) disable iff (!checking) lb_active |-> !drop_advance && !clear_any);

  a_run_commit :
  assert property (@(posedge clk) disable iff (!checking)
      lb_active && trailer_emit |-> emit_commit);

  a_run_no_update :
  assert property (@(posedge clk) disable iff (!checking) lb_active |-> !host_quiet && !host_apply);

  a_run_pop :
  assert property (@(posedge clk) disable iff (!checking) lb_pop |-> lb_active && lb_valid);

  a_run_geo_ok :
  assert property (@(posedge clk) disable iff (!checking)
      lb_geo_ok == (!unconfigured_q && !geo_compare_q));

  // A run ends with every generated packet back on the pads.
  a_run_ends_empty :
  assert property (@(posedge clk) disable iff (!checking)
      lb_active_last_q && !lb_active |->
      (state_q == 4'd0) && !word_valid_q && inflight_empty);

  a_out_pad_length :
  assert property (@(posedge clk) disable iff (!checking)
      tail_push && tail_eop |-> out_words_q == out_length_q);

endmodule

bind fr_host fr_host_chk #(
    .NUM_NODES(NUM_NODES)
) u_chk (
    .*,
    .clear_action    (u_status.host_action_q[FR_HOST_CLEAR_COUNTERS]),
    .host_apply      (u_status.host_apply),
    .pack_emit       (u_pack.pack_emit),
    .frame_word      (u_pack.frame_word_q),
    .fifo_count_q    (u_in.fifo_count_q),
    .in_word_valid_q (u_in.in_word_valid_q),
    .fifo_pop        (u_in.queue_pop),
    .frame_open_q    (u_in.frame_open_q),
    .frame_left_q    (u_in.frame_left_q),
    .queue_empty     (u_in.buffer_empty),
    .tail_push       (u_tail.out_load),
    .tail_sop        (u_tail.load_header),
    .tail_eop        (u_tail.load_trailer),
    .tail_length     (u_tail.load_data[FR_HDR_LEN_LSB+:FR_HDR_LEN_W]),
    .tail_skid_valid (u_tail.skid_valid_q),
    .tail_push_second(u_tail.push_second),
    .tail_packed     (u_tail.rt_packed),
    .tail_take_bits  (u_tail.take_bits),
    .tail_pending    (u_tail.pack_pending),
    .in_valid        (u_in.word_in_valid),
    .in_ready        (u_in.in_ready_q),
    .in_data         (u_in.word_in_data),
    .pad_in_ready    (in_ready)
);
