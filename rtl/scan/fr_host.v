// Packet bus head and tail.
// The head takes pad words through a short queue and decides on one word per
// cycle: headers are checked and either accepted, skipped by length or dropped
// into a word-by-word hunt, and packets other than CONFIG are cut through with
// COMMIT set on the trailer only when the CRC-16 matches. A CONFIG is stored
// whole and checked, waits until no capture is armed or running, and is then
// sent on the ring with the common word and one geometry word per node that
// the nodes load as they pass. Frames below
// FR_PACE_BITS are repacked one per ring word group and paced, and the tail
// packs them back and rebuilds the trailer. During a logic BIST run the head
// takes generated packets in place of pad words and keeps the pads stopped.
// With SOURCE at 1 the words come from the AXI PKT_IN queue instead of the
// pads, and with KEEP as well the head sends a ring word only while PKT_OUT
// has room for every word still to return.
module fr_host (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_data,
    out_sop,
    out_eop,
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
    cap_hs_idle,
    host_quiet,
    lb_pending,
    lb_quiet,
    lb_geo_ok,
    lb_pattern_len,
    lb_flush_len,
    lb_active,
    lb_valid,
    lb_data,
    lb_pop,
    pk_in_valid,
    pk_in_ready,
    pk_in_data,
    pk_cut,
    pk_keep,
    pk_out_free,
    tap_wr_host,
    tap_wr_host_data,
    seg_host_rd,
    host_unconfigured,
    host_resync
);

  `include "fr_pkt.vh"
  `include "fr_seg.vh"
  `include "fr_axi.vh"

  parameter NUM_NODES = 16;

  input wire clk;
  input wire rst_n;

  // pads
  input wire in_valid;
  output wire in_ready;
  input wire [FR_WORD_W-1:0] in_data;
  output wire out_valid;
  output wire [FR_WORD_W-1:0] out_data;
  output wire out_sop;
  output wire out_eop;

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
  input wire cap_hs_idle;
  output wire host_quiet;

  // logic BIST generator
  input wire lb_pending;
  output wire lb_quiet;
  output wire lb_geo_ok;
  output wire [FR_HDR_LEN_W-1:0] lb_pattern_len;
  output wire [FR_HDR_LEN_W-1:0] lb_flush_len;
  input wire lb_active;
  input wire lb_valid;
  input wire [FR_WORD_W-1:0] lb_data;
  output wire lb_pop;

  // AXI packet queues
  input wire pk_in_valid;
  output wire pk_in_ready;
  input wire [FR_WORD_W-1:0] pk_in_data;
  output wire pk_cut;
  output wire pk_keep;
  input wire [FR_AXI_RET_W-1:0] pk_out_free;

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
  localparam FRAME_LEFT_W = $clog2(FR_PACE_BITS);
  localparam integer NODE_COUNT = NUM_NODES;
  localparam [FR_HDR_LEN_W-1:0] NODE_WORDS = NODE_COUNT[FR_HDR_LEN_W-1:0];
  localparam [FRAMES_W-1:0] FLUSH_FRAMES = FR_LAG;
  localparam [FR_WORD_BITS_W-1:0] LAG = FR_LAG;

  // ring-side CONFIG: header, common word, a pad word and a geometry word per
  // node position, trailer
  localparam integer FWD_LAST = 2 * NUM_NODES + 2;
  localparam FWD_W = $clog2(FWD_LAST + 1);
  localparam [FWD_W-1:0] FWD_COMMON = 1;
  localparam [FWD_W-1:0] FWD_TRAILER = FWD_LAST[FWD_W-1:0];
  localparam STORE_W = FR_WORD_W - FR_CFG_RSVD_W;
  localparam PREFIX_W = FR_FRAME_W_W;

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

  // An accepted CONFIG header has one value only, so it is not stored.
  function [FR_WORD_W-1:0] config_header;
    input [FR_HDR_LEN_W-1:0] nodes;
    reg [FR_WORD_W-FR_HDR_LEN_LSB-1:0] fields;
    reg [FR_HDR_CRC_W-1:0] state;
    reg feedback;
    integer i;
    begin
      fields = {(FR_WORD_W - FR_HDR_LEN_LSB) {1'b0}};
      fields[FR_HDR_OP_LSB-FR_HDR_LEN_LSB+:FR_HDR_OP_W] = FR_OP_CONFIG;
      fields[0+:FR_HDR_LEN_W] = nodes;
      state = FR_CRC8_INIT;
      for (i = FR_WORD_W - FR_HDR_LEN_LSB - 1; i >= 0; i = i - 1) begin
        feedback = state[FR_HDR_CRC_W-1] ^ fields[i];
        state = {state[FR_HDR_CRC_W-2:0], 1'b0} ^ (feedback ? FR_CRC8_POLY : {FR_HDR_CRC_W{1'b0}});
      end
      config_header = {fields, state};
    end
  endfunction

  localparam [FR_WORD_W-1:0] CONFIG_HEADER = config_header(NODE_WORDS);

  // geometry in use
  reg [FR_FRAME_W_W-1:0] geo_bits_q;
  reg [FRAMES_W-1:0] geo_frames_q;
  reg [ENABLED_W-1:0] geo_enabled_q;
  reg [FR_HDR_LEN_W-1:0] geo_pattern_len_q;
  reg [FR_WORD_BITS_W-1:0] geo_pattern_tail_q;
  reg [FLUSH_LEN_W-1:0] geo_flush_len_q;
  reg [HOLD_W-1:0] geo_hold_word_q;
  reg geo_stream_q;
  reg geo_compare_q;

  // input register, header pre-checks and queue
  wire queue_valid;
  wire queue_pop;
  wire [FR_WORD_W-1:0] queue_word;
  wire queue_crc_ok;
  wire queue_format_ok;
  wire queue_opened;
  wire update_stop;
  wire head_idle;
  wire head_starved;
  wire head_framed;
  wire head_single;
  wire [FR_HDR_LEN_W-1:0] head_length;
  wire pad_boundary;
  wire host_source;
  wire host_keep;

  fr_host_in #(
      .NUM_NODES(NUM_NODES)
  ) u_in (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .in_data        (in_data),
      .pk_in_valid    (pk_in_valid),
      .pk_in_ready    (pk_in_ready),
      .pk_in_data     (pk_in_data),
      .in_source      (host_source),
      .queue_pop      (queue_pop),
      .queue_valid    (queue_valid),
      .queue_word     (queue_word),
      .queue_crc_ok   (queue_crc_ok),
      .queue_format_ok(queue_format_ok),
      .queue_opened   (queue_opened),
      .stop_request   (update_stop),
      .head_starved   (head_starved),
      .head_framed    (head_framed),
      .head_single    (head_single),
      .head_length    (head_length),
      .pad_boundary   (pad_boundary)
  );

  // word under decision
  reg [STATE_W-1:0] state_q;
  reg word_valid_q;
  reg [FR_WORD_W-1:0] word_data_q;
  reg word_crc_ok_q;
  reg word_format_ok_q;
  reg word_length_ok_q;
  reg word_opened_q;
  reg word_generated_q;

  wire word_take;

  // word source, pads or generator
  wire word_load;
  wire [FR_WORD_W-1:0] load_word;
  wire load_crc_ok;
  wire load_format_ok;
  wire load_length_ok;
  wire load_opened;
  wire head_quiet;
  wire host_pending;
  wire unconfigured_next;
  wire compare_next;

  // A CONFIG trailer stays in this register until the CONFIG has been
  // decided and forwarded, so the next header is length-checked against the
  // geometry that CONFIG leaves.
  wire word_room = !word_valid_q || word_take;

  fr_host_src #(
      .NUM_NODES(NUM_NODES)
  ) u_src (
      .clk              (clk),
      .rst_n            (rst_n),
      .queue_valid      (queue_valid),
      .queue_word       (queue_word),
      .queue_crc_ok     (queue_crc_ok),
      .queue_format_ok  (queue_format_ok),
      .queue_opened     (queue_opened),
      .queue_pop        (queue_pop),
      .word_room        (word_room),
      .src_load         (word_load),
      .src_word         (load_word),
      .src_crc_ok       (load_crc_ok),
      .src_format_ok    (load_format_ok),
      .src_length_ok    (load_length_ok),
      .src_opened       (load_opened),
      .geo_enabled      (geo_enabled_q),
      .geo_pattern_len  (geo_pattern_len_q),
      .geo_flush_len    (geo_flush_len_q),
      .unconfigured_next(unconfigured_next),
      .compare_next     (compare_next),
      .head_quiet       (head_quiet),
      .host_pending     (host_pending),
      .cap_upd_pending  (cap_upd_pending),
      .cap_hs_idle      (cap_hs_idle),
      .lb_pending       (lb_pending),
      .lb_quiet         (lb_quiet),
      .lb_geo_ok        (lb_geo_ok),
      .lb_pattern_len   (lb_pattern_len),
      .lb_flush_len     (lb_flush_len),
      .lb_active        (lb_active),
      .lb_valid         (lb_valid),
      .lb_data          (lb_data),
      .lb_pop           (lb_pop)
  );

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
      word_data_q <= load_word;
      word_crc_ok_q <= load_crc_ok;
      word_format_ok_q <= load_format_ok;
      word_length_ok_q <= load_length_ok;
    end
  end

  // whether the pad framing took the word under decision as a header, and
  // whether the generator gave it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_opened_q <= 1'b0;
      word_generated_q <= 1'b0;
    end else if (word_load) begin
      word_opened_q <= load_opened;
      word_generated_q <= lb_active;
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
  reg hunt_counted_q;
  reg hold_armed_q;
  reg [FR_HDR_LEN_W-1:0] words_left_q;
  reg [FR_HDR_OP_W-1:0] packet_opcode_q;
  reg packet_capture_q;
  reg [FR_WORD_BITS_W-1:0] packet_tail_q;
  reg [FR_HDR_LEN_W-1:0] ring_index_q;
  reg hold_index_q;
  reg [FWD_W-1:0] fwd_step_q;
  reg [FR_TRL_CRC_W-1:0] crc_q;
  reg cfg_crc_ok_q;
  reg [STORE_W-1:0] cfg_store_q[0:NUM_NODES-1];
  reg [PREFIX_W-1:0] fwd_prefix_q;
  reg [FR_GEO_RANK_W-1:0] fwd_rank_q;
  wire trailer_out;
  wire host_force_unconfigured;
  wire inflight_empty;
  wire drop_advance;
  reg dropped_q;
  wire resync_d;
  wire unconfigured_d;

  // PKT_OUT credit. While returned words are kept, every state that sends a
  // ring word waits for the credit, as a payload word waits for the capture
  // release. The stop is formed from flops only, so it sees a run a cycle
  // late, which is safe because the head holds no word in the first cycle of a
  // run or in the cycle after it.
  wire credit_ok;
  reg lb_active_last_q;
  wire credit_stop = host_source && host_keep && !lb_active_last_q && !credit_ok;

  // A header that passes every check and goes on the ring at once. It is
  // formed from the decision flops, so the credit stays off the take path.
  wire header_sends = word_crc_ok_q && word_format_ok_q && word_length_ok_q && !word_is_config &&
      !(word_is_framed && (unconfigured_q || (resync_q && !word_discard)));

  wire packet_is_pattern = (packet_opcode_q == FR_OP_PATTERN);
  wire packet_is_framed = (packet_opcode_q == FR_OP_MASK) || packet_is_pattern ||
      (packet_opcode_q == FR_OP_FLUSH);
  // A run stops the pads like an update, from the pending start to its end,
  // and no pad word may reach the head in between.
  assign update_stop = host_pending || cap_upd_pending || lb_pending || lb_active;
  assign head_idle = (state_q == ST_HEADER) && !word_valid_q;
  assign head_starved = (state_q != ST_HEADER) && !word_valid_q && !lb_active;
  wire [FR_HDR_LEN_W-1:0] words_left_dec = words_left_q - 1'b1;
  wire words_last = (words_left_q == {{(FR_HDR_LEN_W - 1) {1'b0}}, 1'b1});
  wire crc_match = (crc_q == word_data_q[FR_TRL_CRC_LSB+:FR_TRL_CRC_W]);
  wire crc_good = crc_match || word_generated_q;
  // The release ends the hold in its own cycle.
  wire hold_hit = hold_armed_q && !cap_done && packet_is_pattern && hold_index_q;
  wire hold_next = (ring_index_q + 1'b1 == {{(FR_HDR_LEN_W - HOLD_W) {1'b0}}, geo_hold_word_q});

  // The bits after the last frame in the last word of a streamed PATTERN or
  // FLUSH are padding, which is returned as zero, so it is cleared here.
  wire [FR_WORD_BITS_W-1:0] flush_tail = geo_bits_q[FR_WORD_BITS_W-1:0] * LAG;
  wire [FR_WORD_W-1:0] tail_mask = (words_last && (packet_tail_q != {FR_WORD_BITS_W{1'b0}})) ?
      ~({FR_WORD_W{1'b1}} << packet_tail_q) : {FR_WORD_W{1'b1}};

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
      .pack_hold  (hold_hit || credit_stop),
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
  // In ST_CFG_STORE every valid word is taken. Written from the flops so that
  // the store clock gate gets its enable early in the cycle.
  wire cfg_word_valid = (state_q == ST_CFG_STORE) && word_valid_q;
  wire cfg_done;
  wire cfg_ok;
  wire cfg_compare;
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
      .cfg_word_last   (words_last),
      .geo_done        (cfg_done),
      .geo_ok          (cfg_ok),
      .geo_compare     (cfg_compare),
      .geo_frame_bits  (cfg_bits),
      .geo_frames      (cfg_frames),
      .geo_enabled     (cfg_enabled),
      .geo_pattern_len (cfg_pattern_len),
      .geo_pattern_tail(cfg_pattern_tail),
      .geo_flush_len   (cfg_flush_len),
      .geo_hold_word   (cfg_hold_word)
  );

  // An accepted CONFIG waits here while a capture is armed or running, so no
  // wrapper mode changes inside a capture. The hold flag covers both, from the
  // committed capture trailer to the release. A dropped CONFIG does not wait.
  wire cfg_decide = (state_q == ST_CFG_CHECK) && cfg_done;
  wire cfg_good = cfg_crc_ok_q && cfg_ok;
  wire cfg_accept = cfg_decide && cfg_good && !hold_armed_q;

  // ring-side CONFIG words
  wire fwd_step = (state_q == ST_CFG_FWD) && !credit_stop;
  wire fwd_geo_step = fwd_step && fwd_step_q[0] && (fwd_step_q != FWD_COMMON);
  wire [STORE_W-1:0] fwd_stored = cfg_store_q[0];
  wire [FR_WORD_W-1:0] fwd_word = {
    fwd_stored[STORE_W-1:FR_CFG_RSVD_LSB], {FR_CFG_RSVD_W{1'b0}}, fwd_stored[FR_CFG_RSVD_LSB-1:0]
  };
  wire fwd_enabled = fwd_word[FR_CFG_EN];
  wire [FR_CFG_W_W-1:0] fwd_width = fwd_word[FR_CFG_W_LSB+:FR_CFG_W_W];
  wire [FR_GEO_SPAN_W-1:0] fwd_span = {1'b0, fwd_word[FR_CFG_C_LSB+:FR_CFG_C_W]} +
      {{(FR_GEO_SPAN_W - FR_CFG_P_W) {1'b0}}, fwd_word[FR_CFG_P_LSB+:FR_CFG_P_W]};

  reg [FR_WORD_W-1:0] common_word;
  reg [FR_WORD_W-1:0] geometry_word;
  always @(*) begin
    common_word = {FR_WORD_W{1'b0}};
    common_word[FR_RCFG_N_LSB+:FR_RCFG_N_W] = geo_frames_q;
    if (geo_stream_q) begin
      common_word[FR_RCFG_SW_LSB+:FR_RCFG_SW_W] = geo_bits_q[FR_WORD_BITS_W+:FR_RCFG_SW_W];
      common_word[FR_RCFG_SB_LSB+:FR_RCFG_SB_W] = geo_bits_q[FR_WORD_BITS_W-1:0];
    end else begin
      common_word[FR_RCFG_SW_LSB+:FR_RCFG_SW_W] = geo_bits_q[FR_WORD_BITS_W+:FR_RCFG_SW_W] +
          {{(FR_RCFG_SW_W - 1) {1'b0}}, (geo_bits_q[FR_WORD_BITS_W-1:0] != {FR_WORD_BITS_W{1'b0}})};
    end

    geometry_word = {FR_WORD_W{1'b0}};
    if (fwd_enabled) begin
      geometry_word[FR_GEO_SPAN_LSB+:FR_GEO_SPAN_W] = fwd_span;
      geometry_word[FR_GEO_PW_LSB+:FR_GEO_PW_W] = fwd_prefix_q[FR_WORD_BITS_W+:FR_GEO_PW_W];
      geometry_word[FR_GEO_PB_LSB+:FR_GEO_PB_W] = fwd_prefix_q[FR_WORD_BITS_W-1:0];
      geometry_word[FR_GEO_RANK_LSB+:FR_GEO_RANK_W] = fwd_rank_q;
    end
  end

  // The ring trailer carries the head state after its packet in the status
  // field, which the tail copies into the returned trailer. DROPPED covers the
  // drops since the previous forwarded trailer and the packet's own CRC-16
  // failure, so it follows packet order and not the time a trailer returns.
  reg [FR_WORD_W-1:0] trailer_word;
  always @(*) begin
    trailer_word = {FR_WORD_W{1'b0}};
    trailer_word[FR_TRL_CRC_LSB+:FR_TRL_CRC_W] = word_data_q[FR_TRL_CRC_LSB+:FR_TRL_CRC_W];
    trailer_word[FR_TRL_STS_LSB+FR_TST_DROPPED] = dropped_q || drop_advance;
    trailer_word[FR_TRL_STS_LSB+FR_TST_RESYNC] = resync_d;
    trailer_word[FR_TRL_STS_LSB+FR_TST_UNCONFIGURED] = unconfigured_d;
  end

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
  reg hunt_single;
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
    hunt_single = 1'b0;
    header_accept = 1'b0;
    skip_start = 1'b0;
    arm_hold = 1'b0;
    clear_counters = 1'b0;

    case (state_q)
      ST_HEADER: begin
        // Any word with a bad CRC-8 can be a lost CONFIG or PATTERN header,
        // also one met inside a hunt, but a hunt counts only the first. While
        // unconfigured a framed packet is skipped by its unchecked length,
        // except that one a hunt finds may be payload, so it is dropped as one
        // word and the hunt goes on. While a segment update waits the pads stop
        // at a packet boundary, so every word already taken still belongs to a
        // packet that is finished here.
        take = word_valid_q && !(credit_stop && header_sends);
        if (take) begin
          if (!word_crc_ok_q) begin
            drop[FR_DROP_HDR_CRC] = !hunt_counted_q;
            set_unconfigured = 1'b1;
            set_resync = 1'b1;
            hunt_start = 1'b1;
          end else if (!word_format_ok_q) begin
            drop[FR_DROP_LENGTH] = 1'b1;
            set_unconfigured = word_is_config;
            set_resync = word_is_framed;
            hunt_start = 1'b1;
          end else if (word_is_framed && unconfigured_q) begin
            drop[FR_DROP_UNCONFIGURED] = 1'b1;
            skip_start = !hunting_q;
            hunt_single = hunting_q;
          end else if (!word_length_ok_q) begin
            drop[FR_DROP_LENGTH] = 1'b1;
            set_unconfigured = word_is_config;
            set_resync = word_is_framed;
            hunt_start = 1'b1;
            hunt_single = hunting_q && word_is_framed;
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
        take = word_valid_q && !hold_hit && !credit_stop;
        emit = take;
        emit_data = word_data_q & tail_mask;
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
        take = word_valid_q && !credit_stop;
        if (take) begin
          emit = 1'b1;
          emit_eop = 1'b1;
          emit_commit = crc_good;
          emit_data = trailer_word;
          if (!crc_good) begin
            drop[FR_DROP_PAYLOAD_CRC] = 1'b1;
            set_resync = packet_is_framed;
          end
          arm_hold = crc_good && packet_capture_q;
          clear_counters = crc_good && (packet_opcode_q == FR_OP_CLEAR);
          state_d = ST_HEADER;
        end
      end

      ST_CFG_STORE: begin
        take = word_valid_q;
        if (take && words_last) state_d = ST_CFG_TRAILER;
      end

      ST_CFG_TRAILER: begin
        if (word_valid_q) state_d = ST_CFG_CHECK;
      end

      ST_CFG_CHECK: begin
        if (cfg_decide) begin
          if (!cfg_crc_ok_q) begin
            take = 1'b1;
            drop[FR_DROP_PAYLOAD_CRC] = 1'b1;
            set_unconfigured = 1'b1;
            state_d = ST_HEADER;
          end else if (!cfg_ok) begin
            take = 1'b1;
            drop[FR_DROP_CFG_REJECT] = 1'b1;
            set_unconfigured = 1'b1;
            state_d = ST_HEADER;
          end else if (cfg_accept) begin
            state_d = ST_CFG_FWD;
          end
        end
      end

      ST_CFG_FWD: begin
        emit = !credit_stop;
        if (fwd_step_q == {FWD_W{1'b0}}) begin
          emit_sop  = 1'b1;
          emit_data = CONFIG_HEADER;
        end else if (fwd_step_q == FWD_TRAILER) begin
          take = emit;
          emit_eop = 1'b1;
          emit_commit = 1'b1;
          emit_data = trailer_word;
          if (emit) state_d = ST_HEADER;
        end else if (fwd_step_q == FWD_COMMON) begin
          emit_data = common_word;
        end else if (fwd_step_q[0]) begin
          emit_data = geometry_word;
        end else begin
          emit_data = fwd_word;
        end
      end

      default: state_d = ST_HEADER;
    endcase
  end

  assign word_take = take;

  wire trailer_emit = emit && emit_eop;
  // Generated headers leave the pad framing alone.
  assign head_framed = hunt_end && !word_generated_q;
  assign head_single = hunt_single && word_opened_q;
  assign head_length = word_length;
  assign resync_d = (resync_q && !clear_resync && !cfg_accept) || set_resync;
  assign unconfigured_d = (unconfigured_q && !cfg_accept) || set_unconfigured;
  assign unconfigured_next = unconfigured_d || host_force_unconfigured;
  assign compare_next = cfg_accept ? cfg_compare : geo_compare_q;
  assign head_quiet = head_idle && pad_boundary && !hold_armed_q && inflight_empty && !lb_active;
  wire host_quiet_int = head_quiet && update_stop;
  wire payload_step = take && (words_left_q != {FR_HDR_LEN_W{1'b0}});
  wire crc_step = (take && (state_q == ST_HEADER)) || payload_step;

  // state and packet registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_HEADER;
      unconfigured_q <= 1'b1;
      resync_q <= 1'b0;
      // The pads can be inside a packet when the reset ends, so the head
      // leaves reset hunting, its header CRC drop taken as counted.
      hunting_q <= 1'b1;
      hunt_counted_q <= 1'b1;
      hold_armed_q <= 1'b0;
      dropped_q <= 1'b0;
      words_left_q <= {FR_HDR_LEN_W{1'b0}};
      packet_opcode_q <= {FR_HDR_OP_W{1'b0}};
      packet_capture_q <= 1'b0;
      packet_tail_q <= {FR_WORD_BITS_W{1'b0}};
      ring_index_q <= {FR_HDR_LEN_W{1'b0}};
      hold_index_q <= 1'b0;
      fwd_step_q <= {FWD_W{1'b0}};
      cfg_crc_ok_q <= 1'b0;
      fwd_prefix_q <= {PREFIX_W{1'b0}};
      fwd_rank_q <= {FR_GEO_RANK_W{1'b0}};
    end else begin
      state_q <= state_d;
      resync_q <= resync_d;
      unconfigured_q <= unconfigured_next;

      if (hunt_start) begin
        hunting_q <= 1'b1;
      end else if (hunt_end) begin
        hunting_q <= 1'b0;
      end

      if (hunt_end) begin
        hunt_counted_q <= 1'b0;
      end else if (take && (state_q == ST_HEADER) && !word_crc_ok_q) begin
        hunt_counted_q <= 1'b1;
      end

      dropped_q <= (dropped_q || drop_advance) && !trailer_emit;

      if (arm_hold) begin
        hold_armed_q <= 1'b1;
      end else if (cap_done) begin
        hold_armed_q <= 1'b0;
      end

      if ((state_q == ST_HEADER) && take) begin
        words_left_q <= word_length;
        packet_opcode_q <= word_opcode;
        packet_capture_q <= word_is_pattern && word_flags[FR_FLAG_CAPTURE];
        packet_tail_q <= word_is_pattern ? geo_pattern_tail_q :
            word_is_flush ? flush_tail : {FR_WORD_BITS_W{1'b0}};
      end else if (payload_step) begin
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

      if (state_q == ST_CFG_TRAILER) cfg_crc_ok_q <= crc_match;

      if (state_q != ST_CFG_FWD) begin
        fwd_step_q <= {FWD_W{1'b0}};
      end else if (fwd_step) begin
        fwd_step_q <= fwd_step_q + 1'b1;
      end

      // running prefix and rank over the node positions already sent
      if (state_q != ST_CFG_FWD) begin
        fwd_prefix_q <= {PREFIX_W{1'b0}};
        fwd_rank_q   <= {FR_GEO_RANK_W{1'b0}};
      end else if (fwd_geo_step && fwd_enabled) begin
        fwd_prefix_q <= fwd_prefix_q + {{(PREFIX_W - FR_CFG_W_W) {1'b0}}, fwd_width};
        fwd_rank_q   <= fwd_rank_q + 1'b1;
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
    if (crc_step) crc_q <= crc_next;
  end

  // CONFIG store, a shift register that takes the payload words as they come
  // and gives them back one node position at a time. The reserved bit is zero
  // in every CONFIG that is forwarded, so it is not kept.
  wire cfg_shift = cfg_word_valid || fwd_geo_step;
  wire [STORE_W-1:0] cfg_store_in = {
    word_data_q[FR_WORD_W-1:FR_CFG_RSVD_LSB+FR_CFG_RSVD_W], word_data_q[FR_CFG_RSVD_LSB-1:0]
  };
  wire store_clk;
  integer s;

  fr_cg u_store_cg (
      .clk        (clk),
      .enable     (cfg_shift),
      .test_enable(1'b0),
      .gclk       (store_clk)
  );

  always @(posedge store_clk) begin
    for (s = 0; s < NUM_NODES - 1; s = s + 1) cfg_store_q[s] <= cfg_store_q[s+1];
    cfg_store_q[NUM_NODES-1] <= cfg_store_in;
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
      geo_compare_q <= 1'b0;
    end else if (cfg_accept) begin
      geo_bits_q <= cfg_bits;
      geo_frames_q <= cfg_frames;
      geo_enabled_q <= cfg_enabled;
      geo_pattern_len_q <= cfg_pattern_len;
      geo_pattern_tail_q <= cfg_pattern_tail;
      geo_flush_len_q <= cfg_flush_len;
      geo_hold_word_q <= cfg_hold_word;
      geo_stream_q <= (cfg_bits >= FR_PACE_BITS);
      geo_compare_q <= cfg_compare;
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

  // The data register loads every cycle, and rh_valid qualifies it.
  always @(posedge clk) begin
    rh_data_q <= emit_data;
  end

  // CREDIT_WAIT: a word is due on the ring and the credit holds it. A frame
  // being repacked always has a word due.
  reg send_due;
  always @(*) begin
    case (state_q)
      ST_HEADER: send_due = word_valid_q && header_sends;
      ST_PAYLOAD, ST_TRAILER: send_due = word_valid_q;
      ST_PACK, ST_CFG_FWD: send_due = 1'b1;
      default: send_due = 1'b0;
    endcase
  end

  wire credit_wait = credit_stop && send_due;

  // A logic BIST grant cuts a PKT_IN burst, in the first cycle of the run.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_active_last_q <= 1'b0;
    end else begin
      lb_active_last_q <= lb_active;
    end
  end

  wire source_cut;
  wire [1:0] tail_held;

  // drop counters, segment updates, credit and trailer state
  fr_host_status #(
      .NUM_NODES(NUM_NODES)
  ) u_status (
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
      .host_source            (host_source),
      .host_keep              (host_keep),
      .host_source_cut        (source_cut),
      .trailer_emit           (trailer_emit),
      .trailer_out            (trailer_out),
      .inflight_empty         (inflight_empty),
      .ring_sent              (rh_valid_q),
      .ring_back              (rt_valid),
      .out_sent               (out_valid),
      .tail_held              (tail_held),
      .pk_out_free            (pk_out_free),
      .credit_ok              (credit_ok),
      .credit_wait            (credit_wait),
      .unconfigured           (unconfigured_q),
      .resync                 (resync_q),
      .hold_armed             (hold_armed_q),
      .seg_host_rd            (seg_host_rd)
  );

  // tail
  fr_host_tail u_tail (
      .clk           (clk),
      .rst_n         (rst_n),
      .rt_valid      (rt_valid),
      .rt_sop        (rt_sop),
      .rt_eop        (rt_eop),
      .rt_commit     (rt_commit),
      .rt_data       (rt_data),
      .geo_frame_bits(geo_bits_q),
      .out_valid     (out_valid),
      .out_data      (out_data),
      .out_sop       (out_sop),
      .out_eop       (out_eop),
      .cap_start     (cap_start),
      .cap_fault     (cap_fault),
      .trailer_out   (trailer_out),
      .tail_held     (tail_held)
  );

  assign rh_valid = rh_valid_q;
  assign rh_sop = rh_sop_q;
  assign rh_eop = rh_eop_q;
  assign rh_commit = rh_commit_q;
  assign rh_data = rh_data_q;
  assign host_quiet = host_quiet_int;
  assign pk_keep = host_source && host_keep && !lb_active;
  assign pk_cut = source_cut || (lb_active && !lb_active_last_q);
  assign host_unconfigured = unconfigured_q;
  assign host_resync = resync_q;

endmodule
