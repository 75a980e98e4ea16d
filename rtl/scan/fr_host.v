// Packet bus head and tail.
// The head takes pad words through a short queue and decides on one word per
// cycle: headers are checked and either accepted, skipped by length or dropped
// into a word-by-word hunt, CONFIG is stored whole and checked before it is
// forwarded, and other packets are cut through with COMMIT set on the trailer
// only when the CRC-16 matches. Frames below FR_PACE_BITS are repacked one per
// ring word group and paced, and the tail packs them back and rebuilds the
// trailer.
module fr_host (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_data,
    rh_valid,
    rh_sop,
    rh_eop,
    rh_commit,
    rh_data,
    rt_valid,
    rt_sop,
    rt_eop,
    rt_commit,
    rt_data,
    cap_start,
    cap_done,
    cap_fault,
    cap_upd_pending,
    host_quiet,
    tap_wr_host,
    tap_wr_host_data,
    seg_host_rd,
    host_unconfigured,
    host_resync
);

  `include "fr_pkt.vh"
  `include "fr_seg.vh"

  parameter NUM_NODES = 16;

  input wire clk;
  input wire rst_n;

  // pads
  input wire in_valid;
  output wire in_ready;
  input wire [FR_WORD_W-1:0] in_data;
  output wire out_valid;
  output wire [FR_WORD_W-1:0] out_data;

  // ring head
  output wire rh_valid;
  output wire rh_sop;
  output wire rh_eop;
  output wire rh_commit;
  output wire [FR_WORD_W-1:0] rh_data;

  // ring tail
  input wire rt_valid;
  input wire rt_sop;
  input wire rt_eop;
  input wire rt_commit;
  input wire [FR_WORD_W-1:0] rt_data;

  // capture sequencer
  output wire cap_start;
  input wire cap_done;
  input wire cap_fault;
  input wire cap_upd_pending;
  output wire host_quiet;

  // segment network
  input wire tap_wr_host;
  input wire [FR_SEG_HOST_WR_W-1:0] tap_wr_host_data;
  output wire [FR_SEG_HOST_W-1:0] seg_host_rd;

  output wire host_unconfigured;
  output wire host_resync;

  localparam FRAMES_W = FR_CFG_C_W + 1;
  localparam ENABLED_W = FR_NODE_IDX_W + 1;
  localparam FLUSH_LEN_W = 6;
  localparam HOLD_W = 8;
  localparam FRAME_LEFT_W = 7;
  localparam CHECK_WAIT = 3;
  localparam FWD_W = FR_NODE_IDX_W + 1;
  localparam CFG_INDEX_W = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1;
  localparam integer NODE_COUNT = NUM_NODES;
  localparam [FR_HDR_LEN_W-1:0] NODE_WORDS = NODE_COUNT[FR_HDR_LEN_W-1:0];
  localparam integer FWD_LAST = NUM_NODES + 1;
  localparam [FWD_W-1:0] FWD_TRAILER = FWD_LAST[FWD_W-1:0];
  localparam [FRAMES_W-1:0] FLUSH_FRAMES = FR_LAG;
  localparam [1:0] CHECK_RELOAD = CHECK_WAIT;

  // head states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] ST_HEADER = 4'd0;
  localparam [STATE_W-1:0] ST_SKIP = 4'd1;
  localparam [STATE_W-1:0] ST_PAYLOAD = 4'd2;
  localparam [STATE_W-1:0] ST_PACK = 4'd3;
  localparam [STATE_W-1:0] ST_PAD = 4'd4;
  localparam [STATE_W-1:0] ST_TRAILER = 4'd5;
  localparam [STATE_W-1:0] ST_CFG_STORE = 4'd6;
  localparam [STATE_W-1:0] ST_CFG_TRAILER = 4'd7;
  localparam [STATE_W-1:0] ST_CFG_CHECK = 4'd8;
  localparam [STATE_W-1:0] ST_CFG_FWD = 4'd9;


  // geometry in use
  reg [FR_FRAME_W_W-1:0] geo_bits_q;
  reg [FRAMES_W-1:0] geo_frames_q;
  reg [ENABLED_W-1:0] geo_enabled_q;
  reg [FR_HDR_LEN_W-1:0] geo_pattern_len_q;
  reg [FR_WORD_BITS_W-1:0] geo_pattern_tail_q;
  reg [FLUSH_LEN_W-1:0] geo_flush_len_q;
  reg [HOLD_W-1:0] geo_hold_word_q;
  reg geo_stream_q;

  // input register, header pre-checks and queue
  wire queue_valid;
  wire queue_pop;
  wire [FR_WORD_W-1:0] queue_word;
  wire queue_crc_ok;
  wire queue_format_ok;

  fr_host_in u_in (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .in_data        (in_data),
      .queue_pop      (queue_pop),
      .queue_valid    (queue_valid),
      .queue_word     (queue_word),
      .queue_crc_ok   (queue_crc_ok),
      .queue_format_ok(queue_format_ok)
  );

  // length check against the geometry
  wire [FR_HDR_OP_W-1:0] queue_opcode = queue_word[FR_HDR_OP_LSB+:FR_HDR_OP_W];
  wire [FR_HDR_LEN_W-1:0] queue_length = queue_word[FR_HDR_LEN_LSB+:FR_HDR_LEN_W];
  reg queue_length_ok;

  always @(*) begin
    case (queue_opcode)
      FR_OP_CONFIG, FR_OP_STATUS: queue_length_ok = (queue_length == NODE_WORDS);
      FR_OP_MASK:
      queue_length_ok = (queue_length == {{(FR_HDR_LEN_W - ENABLED_W - 1) {1'b0}}, geo_enabled_q, 1'b0});
      FR_OP_PATTERN: queue_length_ok = (queue_length == geo_pattern_len_q);
      FR_OP_FLUSH:
      queue_length_ok = (queue_length == {{(FR_HDR_LEN_W - FLUSH_LEN_W) {1'b0}}, geo_flush_len_q});
      default: queue_length_ok = (queue_length == {FR_HDR_LEN_W{1'b0}});
    endcase
  end

  // word under decision
  reg [STATE_W-1:0] state_q;
  reg word_valid_q;
  reg [FR_WORD_W-1:0] word_data_q;
  reg word_crc_ok_q;
  reg word_format_ok_q;
  reg word_length_ok_q;

  wire word_take;

  // The length check uses the geometry at load time, so no word is loaded
  // between a CONFIG trailer and the decision on that CONFIG.
  wire word_block = (state_q == ST_CFG_CHECK) || ((state_q == ST_CFG_TRAILER) && word_valid_q);
  wire word_load = queue_valid && (!word_valid_q || word_take) && !word_block;
  assign queue_pop = word_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
    end else if (word_load) begin
      word_valid_q <= 1'b1;
    end else if (word_take) begin
      word_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (word_load) begin
      word_data_q <= queue_word;
      word_crc_ok_q <= queue_crc_ok;
      word_format_ok_q <= queue_format_ok;
      word_length_ok_q <= queue_length_ok;
    end
  end

  // header fields of the word under decision
  wire [FR_HDR_OP_W-1:0] word_opcode = word_data_q[FR_HDR_OP_LSB+:FR_HDR_OP_W];
  wire [FR_HDR_FLAGS_W-1:0] word_flags = word_data_q[FR_HDR_FLAGS_LSB+:FR_HDR_FLAGS_W];
  wire [FR_HDR_LEN_W-1:0] word_length = word_data_q[FR_HDR_LEN_LSB+:FR_HDR_LEN_W];
  wire word_is_config = (word_opcode == FR_OP_CONFIG);
  wire word_is_pattern = (word_opcode == FR_OP_PATTERN);
  wire word_is_flush = (word_opcode == FR_OP_FLUSH);
  wire word_is_framed = (word_opcode == FR_OP_MASK) || word_is_pattern || word_is_flush;
  wire word_discard = word_is_pattern && word_flags[FR_FLAG_DISCARD];

  // head state
  reg header_accept;
  reg unconfigured_q;
  reg resync_q;
  reg hunting_q;
  reg hold_armed_q;
  reg [FR_HDR_LEN_W-1:0] words_left_q;
  reg [FR_HDR_OP_W-1:0] packet_opcode_q;
  reg packet_capture_q;
  reg [FR_HDR_LEN_W-1:0] ring_index_q;
  reg hold_index_q;
  reg [1:0] check_wait_q;
  reg [FWD_W-1:0] fwd_step_q;
  reg [FR_TRL_CRC_W-1:0] crc_q;
  reg cfg_crc_ok_q;
  reg [FR_WORD_W-1:0] cfg_header_q;
  reg [FR_WORD_W-1:0] cfg_trailer_q;
  reg [FR_WORD_W-1:0] cfg_words_q[0:NUM_NODES-1];
  reg cfg_store_valid_q;
  reg [FR_WORD_W-1:0] cfg_store_word_q;
  reg [CFG_INDEX_W-1:0] cfg_store_index_q;
  reg [CFG_INDEX_W-1:0] cfg_read_index_q;
  wire trailer_out;
  wire host_pending;
  wire host_force_unconfigured;
  wire inflight_empty;
  wire drop_advance;
  wire trailer_resync;
  wire trailer_unconfigured;

  wire packet_is_pattern = (packet_opcode_q == FR_OP_PATTERN);
  wire packet_is_framed = (packet_opcode_q == FR_OP_MASK) || packet_is_pattern ||
      (packet_opcode_q == FR_OP_FLUSH);
  wire update_stop = host_pending || cap_upd_pending;
  wire [FR_HDR_LEN_W-1:0] words_left_dec = words_left_q - 1'b1;
  wire words_last = (words_left_q == {{(FR_HDR_LEN_W - 1) {1'b0}}, 1'b1});
  wire crc_match = (crc_q == word_data_q[FR_TRL_CRC_LSB+:FR_TRL_CRC_W]);
  wire hold_hit = hold_armed_q && packet_is_pattern && hold_index_q;
  wire hold_next = (ring_index_q + 1'b1 == {{(FR_HDR_LEN_W - HOLD_W) {1'b0}}, geo_hold_word_q});

  // paced frame repack
  wire pack_pull;
  wire pack_emit;
  wire pack_last;
  wire [FR_WORD_W-1:0] pack_word;

  fr_host_pack u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .pack_start (header_accept),
      .pack_frames(word_is_pattern ? geo_frames_q : FLUSH_FRAMES),
      .pack_active(state_q == ST_PACK),
      .pack_hold  (hold_hit),
      .frame_bits (geo_bits_q[FRAME_LEFT_W-1:0]),
      .word_valid (word_valid_q && (words_left_q != {FR_HDR_LEN_W{1'b0}})),
      .word_data  (word_data_q),
      .pack_pull  (pack_pull),
      .pack_emit  (pack_emit),
      .pack_last  (pack_last),
      .pack_word  (pack_word)
  );

  // CONFIG checker
  wire cfg_start = header_accept && word_is_config;
  wire cfg_word_valid = (state_q == ST_CFG_STORE) && word_take;
  wire cfg_ok;
  wire [FR_FRAME_W_W-1:0] cfg_bits;
  wire [FRAMES_W-1:0] cfg_frames;
  wire [ENABLED_W-1:0] cfg_enabled;
  wire [FR_HDR_LEN_W-1:0] cfg_pattern_len;
  wire [FR_WORD_BITS_W-1:0] cfg_pattern_tail;
  wire [FLUSH_LEN_W-1:0] cfg_flush_len;
  wire [HOLD_W-1:0] cfg_hold_word;

  fr_host_cfg u_cfg (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_start       (cfg_start),
      .cfg_word_valid  (cfg_word_valid),
      .cfg_word        (word_data_q),
      .geo_ok          (cfg_ok),
      .geo_frame_bits  (cfg_bits),
      .geo_frames      (cfg_frames),
      .geo_enabled     (cfg_enabled),
      .geo_pattern_len (cfg_pattern_len),
      .geo_pattern_tail(cfg_pattern_tail),
      .geo_flush_len   (cfg_flush_len),
      .geo_hold_word   (cfg_hold_word)
  );

  wire cfg_decide = (state_q == ST_CFG_CHECK) && (check_wait_q == 2'd0);
  wire cfg_accept = cfg_decide && cfg_crc_ok_q && cfg_ok;

  // head decisions, one word per cycle
  reg take;
  reg [STATE_W-1:0] state_d;
  reg emit;
  reg emit_sop;
  reg emit_eop;
  reg emit_commit;
  reg [FR_WORD_W-1:0] emit_data;
  reg [FR_DROP_CAUSES-1:0] drop;
  reg set_unconfigured;
  reg set_resync;
  reg clear_resync;
  reg hunt_start;
  reg hunt_end;
  reg skip_start;
  reg arm_hold;
  reg clear_counters;

  always @(*) begin
    take = 1'b0;
    state_d = state_q;
    emit = 1'b0;
    emit_sop = 1'b0;
    emit_eop = 1'b0;
    emit_commit = 1'b0;
    emit_data = word_data_q;
    drop = {FR_DROP_CAUSES{1'b0}};
    set_unconfigured = 1'b0;
    set_resync = 1'b0;
    clear_resync = 1'b0;
    hunt_start = 1'b0;
    hunt_end = 1'b0;
    header_accept = 1'b0;
    skip_start = 1'b0;
    arm_hold = 1'b0;
    clear_counters = 1'b0;

    case (state_q)
      ST_HEADER: begin
        // Stop at the packet boundary while a segment update waits. A bad
        // CRC-8 is counted once, not again for every word of the hunt, and a
        // framed packet is skipped unchecked while unconfigured because there
        // is no geometry to check its length against.
        take = word_valid_q && !update_stop;
        if (take) begin
          if (!word_crc_ok_q) begin
            if (!hunting_q) begin
              drop[FR_DROP_HDR_CRC] = 1'b1;
              set_unconfigured = 1'b1;
              set_resync = 1'b1;
              hunt_start = 1'b1;
            end
          end else if (!word_format_ok_q) begin
            drop[FR_DROP_LENGTH] = 1'b1;
            set_unconfigured = word_is_config;
            set_resync = word_is_framed;
            hunt_start = 1'b1;
          end else if (word_is_framed && unconfigured_q) begin
            drop[FR_DROP_UNCONFIGURED] = 1'b1;
            skip_start = 1'b1;
          end else if (!word_length_ok_q) begin
            drop[FR_DROP_LENGTH] = 1'b1;
            set_unconfigured = word_is_config;
            set_resync = word_is_framed;
            hunt_start = 1'b1;
          end else if (word_is_framed && resync_q && !word_discard) begin
            drop[FR_DROP_RESYNC] = 1'b1;
            skip_start = 1'b1;
          end else begin
            header_accept = 1'b1;
            clear_resync  = word_discard;
            if (word_is_config) begin
              state_d = ST_CFG_STORE;
            end else begin
              emit = 1'b1;
              emit_sop = 1'b1;
              if (word_length == {FR_HDR_LEN_W{1'b0}}) begin
                state_d = ST_TRAILER;
              end else if ((word_is_pattern || word_is_flush) && !geo_stream_q) begin
                state_d = ST_PACK;
              end else begin
                state_d = ST_PAYLOAD;
              end
            end
          end
          if (skip_start) state_d = ST_SKIP;
          hunt_end = skip_start || header_accept;
        end
      end

      ST_SKIP: begin
        take = word_valid_q;
        if (take && (words_left_q == {FR_HDR_LEN_W{1'b0}})) state_d = ST_HEADER;
      end

      ST_PAYLOAD: begin
        take = word_valid_q && !hold_hit;
        emit = take;
        if (take && words_last) state_d = ST_TRAILER;
      end

      ST_PACK: begin
        take = pack_pull;
        emit = pack_emit;
        emit_data = pack_word;
        if (pack_last) begin
          if ((words_left_q == {FR_HDR_LEN_W{1'b0}}) || (pack_pull && words_last)) begin
            state_d = ST_TRAILER;
          end else begin
            state_d = ST_PAD;
          end
        end
      end

      ST_PAD: begin
        take = word_valid_q;
        if (take && words_last) state_d = ST_TRAILER;
      end

      ST_TRAILER: begin
        take = word_valid_q;
        if (take) begin
          emit = 1'b1;
          emit_eop = 1'b1;
          emit_commit = crc_match;
          if (!crc_match) begin
            drop[FR_DROP_PAYLOAD_CRC] = 1'b1;
            set_resync = packet_is_framed;
          end
          arm_hold = crc_match && packet_capture_q;
          clear_counters = crc_match && (packet_opcode_q == FR_OP_CLEAR);
          state_d = ST_HEADER;
        end
      end

      ST_CFG_STORE: begin
        take = word_valid_q;
        if (take && words_last) state_d = ST_CFG_TRAILER;
      end

      ST_CFG_TRAILER: begin
        take = word_valid_q;
        if (take) state_d = ST_CFG_CHECK;
      end

      ST_CFG_CHECK: begin
        if (cfg_decide) begin
          if (!cfg_crc_ok_q) begin
            drop[FR_DROP_PAYLOAD_CRC] = 1'b1;
            set_unconfigured = 1'b1;
            state_d = ST_HEADER;
          end else if (!cfg_ok) begin
            drop[FR_DROP_CFG_REJECT] = 1'b1;
            set_unconfigured = 1'b1;
            state_d = ST_HEADER;
          end else begin
            state_d = ST_CFG_FWD;
          end
        end
      end

      ST_CFG_FWD: begin
        emit = 1'b1;
        if (fwd_step_q == {FWD_W{1'b0}}) begin
          emit_sop  = 1'b1;
          emit_data = cfg_header_q;
        end else if (fwd_step_q == FWD_TRAILER) begin
          emit_eop = 1'b1;
          emit_commit = 1'b1;
          emit_data = cfg_trailer_q;
          state_d = ST_HEADER;
        end else begin
          emit_data = cfg_words_q[cfg_read_index_q];
        end
      end

      default: state_d = ST_HEADER;
    endcase
  end

  assign word_take = take;

  wire trailer_emit = emit && emit_eop;
  wire resync_d = (resync_q && !clear_resync && !cfg_accept) || set_resync;
  wire unconfigured_d = (unconfigured_q && !cfg_accept) || set_unconfigured;
  wire host_quiet_int = (state_q == ST_HEADER) && update_stop && !hold_armed_q && inflight_empty;

  // state and packet registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_HEADER;
      unconfigured_q <= 1'b1;
      resync_q <= 1'b0;
      hunting_q <= 1'b0;
      hold_armed_q <= 1'b0;
      words_left_q <= {FR_HDR_LEN_W{1'b0}};
      packet_opcode_q <= {FR_HDR_OP_W{1'b0}};
      packet_capture_q <= 1'b0;
      ring_index_q <= {FR_HDR_LEN_W{1'b0}};
      hold_index_q <= 1'b0;
      check_wait_q <= 2'd0;
      fwd_step_q <= {FWD_W{1'b0}};
      cfg_crc_ok_q <= 1'b0;
    end else begin
      state_q <= state_d;
      resync_q <= resync_d;
      unconfigured_q <= unconfigured_d || host_force_unconfigured;

      if (hunt_start) begin
        hunting_q <= 1'b1;
      end else if (hunt_end) begin
        hunting_q <= 1'b0;
      end

      if (arm_hold) begin
        hold_armed_q <= 1'b1;
      end else if (cap_done) begin
        hold_armed_q <= 1'b0;
      end

      if ((state_q == ST_HEADER) && take) begin
        words_left_q <= word_length;
        packet_opcode_q <= word_opcode;
        packet_capture_q <= word_is_pattern && word_flags[FR_FLAG_CAPTURE];
      end else if (take && (state_q != ST_TRAILER) && (state_q != ST_CFG_TRAILER) &&
                   (words_left_q != {FR_HDR_LEN_W{1'b0}})) begin
        words_left_q <= words_left_dec;
      end

      // The hold compare is made a word ahead to keep it off the take path.
      if (header_accept) begin
        ring_index_q <= {FR_HDR_LEN_W{1'b0}};
        hold_index_q <= (geo_hold_word_q == {HOLD_W{1'b0}});
      end else if (emit && !emit_sop && !emit_eop) begin
        ring_index_q <= ring_index_q + 1'b1;
        hold_index_q <= hold_next;
      end

      if (state_q == ST_CFG_TRAILER) begin
        check_wait_q <= CHECK_RELOAD;
        if (take) cfg_crc_ok_q <= crc_match;
      end else if (check_wait_q != 2'd0) begin
        check_wait_q <= check_wait_q - 1'b1;
      end

      if (state_q == ST_CFG_FWD) begin
        fwd_step_q <= fwd_step_q + 1'b1;
      end else begin
        fwd_step_q <= {FWD_W{1'b0}};
      end
    end
  end

  // packet CRC-16
  wire [FR_TRL_CRC_W-1:0] crc_next;
  fr_host_crc16 u_crc (
      .crc_in ((state_q == ST_HEADER) ? FR_CRC16_INIT : crc_q),
      .data_in(word_data_q),
      .crc_out(crc_next)
  );

  always @(posedge clk) begin
    if (take && (state_q != ST_TRAILER) && (state_q != ST_CFG_TRAILER)) crc_q <= crc_next;
  end

  // CONFIG store. Payload words are written a cycle late from a register, so
  // the write enables of the store come straight from flops.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_store_valid_q <= 1'b0;
      cfg_store_index_q <= {CFG_INDEX_W{1'b0}};
      cfg_read_index_q  <= {CFG_INDEX_W{1'b0}};
    end else begin
      cfg_store_valid_q <= cfg_word_valid;
      if (cfg_start) begin
        cfg_store_index_q <= {CFG_INDEX_W{1'b0}};
      end else if (cfg_store_valid_q) begin
        cfg_store_index_q <= cfg_store_index_q + 1'b1;
      end
      if (state_q != ST_CFG_FWD) begin
        cfg_read_index_q <= {CFG_INDEX_W{1'b0}};
      end else if (fwd_step_q != {FWD_W{1'b0}}) begin
        cfg_read_index_q <= cfg_read_index_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cfg_start) cfg_header_q <= word_data_q;
    if ((state_q == ST_CFG_TRAILER) && take) cfg_trailer_q <= word_data_q;
    if (cfg_word_valid) cfg_store_word_q <= word_data_q;
    if (cfg_store_valid_q) cfg_words_q[cfg_store_index_q] <= cfg_store_word_q;
  end

  // geometry update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geo_bits_q <= {FR_FRAME_W_W{1'b0}};
      geo_frames_q <= {FRAMES_W{1'b0}};
      geo_enabled_q <= {ENABLED_W{1'b0}};
      geo_pattern_len_q <= {FR_HDR_LEN_W{1'b0}};
      geo_pattern_tail_q <= {FR_WORD_BITS_W{1'b0}};
      geo_flush_len_q <= {FLUSH_LEN_W{1'b0}};
      geo_hold_word_q <= {HOLD_W{1'b0}};
      geo_stream_q <= 1'b0;
    end else if (cfg_accept) begin
      geo_bits_q <= cfg_bits;
      geo_frames_q <= cfg_frames;
      geo_enabled_q <= cfg_enabled;
      geo_pattern_len_q <= cfg_pattern_len;
      geo_pattern_tail_q <= cfg_pattern_tail;
      geo_flush_len_q <= cfg_flush_len;
      geo_hold_word_q <= cfg_hold_word;
      geo_stream_q <= (cfg_bits >= FR_PACE_BITS);
    end
  end

  // ring head register
  reg rh_valid_q;
  reg rh_sop_q;
  reg rh_eop_q;
  reg rh_commit_q;
  reg [FR_WORD_W-1:0] rh_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rh_valid_q <= 1'b0;
      rh_sop_q <= 1'b0;
      rh_eop_q <= 1'b0;
      rh_commit_q <= 1'b0;
    end else begin
      rh_valid_q <= emit;
      rh_sop_q <= emit && emit_sop;
      rh_eop_q <= emit && emit_eop;
      rh_commit_q <= emit && emit_commit;
    end
  end

  always @(posedge clk) begin
    if (emit) rh_data_q <= emit_data;
  end

  // drop counters, segment updates and trailer state
  fr_host_status u_status (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .drop                   (drop),
      .clear_counters         (clear_counters),
      .drop_advance           (drop_advance),
      .tap_wr_host            (tap_wr_host),
      .tap_wr_host_data       (tap_wr_host_data),
      .host_quiet             (host_quiet_int),
      .host_pending           (host_pending),
      .host_force_unconfigured(host_force_unconfigured),
      .trailer_emit           (trailer_emit),
      .emit_resync            (resync_d),
      .emit_unconfigured      (unconfigured_d),
      .trailer_out            (trailer_out),
      .trailer_resync         (trailer_resync),
      .trailer_unconfigured   (trailer_unconfigured),
      .inflight_empty         (inflight_empty),
      .unconfigured           (unconfigured_q),
      .resync                 (resync_q),
      .hold_armed             (hold_armed_q),
      .seg_host_rd            (seg_host_rd)
  );

  // tail
  fr_host_tail u_tail (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rt_valid            (rt_valid),
      .rt_sop              (rt_sop),
      .rt_eop              (rt_eop),
      .rt_commit           (rt_commit),
      .rt_data             (rt_data),
      .geo_frame_bits      (geo_bits_q),
      .geo_pattern_tail    (geo_pattern_tail_q),
      .out_valid           (out_valid),
      .out_data            (out_data),
      .cap_start           (cap_start),
      .cap_fault           (cap_fault),
      .drop_event          (drop_advance),
      .trailer_resync      (trailer_resync),
      .trailer_unconfigured(trailer_unconfigured),
      .trailer_out         (trailer_out)
  );

  assign rh_valid = rh_valid_q;
  assign rh_sop = rh_sop_q;
  assign rh_eop = rh_eop_q;
  assign rh_commit = rh_commit_q;
  assign rh_data = rh_data_q;
  assign host_quiet = host_quiet_int;
  assign host_unconfigured = unconfigured_q;
  assign host_resync = resync_q;

endmodule
