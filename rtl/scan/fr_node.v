// Per-core scan node: one register stage of the packet ring.
//
// The node picks its own CONFIG word and the sums over the nodes ahead of it
// as the CONFIG packet passes, then follows its slots through PATTERN and FLUSH
// payloads with a word count and a 5-bit offset that advance by the ring
// stride. Each slot feeds the decompressor and shifts the core, and the
// compacted response of the shift in slot k is written back into slot k + D,
// where in compare mode it is checked against the expected and mask fields.
module fr_node (
    clk,
    rst_n,
    node_index,
    ri_valid,
    ri_sop,
    ri_eop,
    ri_commit,
    ri_data,
    ro_valid,
    ro_sop,
    ro_eop,
    ro_commit,
    ro_data,
    core_shift,
    core_si,
    core_so,
    node_fail
);

  `include "fr_pkt.vh"
  `include "fr_build.vh"

  input wire clk;
  input wire rst_n;
  input wire [FR_NODE_IDX_W-1:0] node_index;

  // ring in
  input wire ri_valid;
  input wire ri_sop;
  input wire ri_eop;
  input wire ri_commit;
  input wire [FR_WORD_W-1:0] ri_data;

  // ring out
  output wire ro_valid;
  output wire ro_sop;
  output wire ro_eop;
  output wire ro_commit;
  output wire [FR_WORD_W-1:0] ro_data;

  // core chains
  output wire core_shift;
  output wire [FR_CHAINS-1:0] core_si;
  input wire [FR_CHAINS-1:0] core_so;

  output wire node_fail;

  localparam COUNT_W = FR_CFG_C_W + 1;
  localparam PREFIX_W = FR_FRAME_W_W - 1;
  localparam INDEX_W = FR_NODE_IDX_W + 1;
  localparam SKIP_W = FR_FRAME_W_W - FR_WORD_BITS_W;
  localparam PAT_NUM_W = FR_NST_PAT_W;
  localparam SHIFT_NUM_W = FR_NST_SHIFT_W;
  localparam COMPARE_OUTS = 4;
  localparam COMPARE_STIM_W = 4;

  // thermometer code, bit b set when b < value
  function automatic [FR_WORD_W-1:0] thermo;
    input [FR_WORD_BITS_W-1:0] value;
    reg [FR_WORD_W-1:0] code;
    reg [FR_WORD_W-1:0] next;
    integer level;
    integer k;
    begin
      code = {FR_WORD_W{1'b0}};
      next = {FR_WORD_W{1'b0}};
      for (level = 0; level < FR_WORD_BITS_W; level = level + 1) begin
        for (k = 0; k < (1 << level); k = k + 1) begin
          next[k] = value[level] | code[k];
          next[k+(1<<level)] = value[level] & code[k];
        end
        code = next;
      end
      thermo = code;
    end
  endfunction

  // ring word decode
  wire word_header = ri_valid & ri_sop;
  wire word_trailer = ri_valid & ri_eop;
  wire word_payload = ri_valid & !ri_sop & !ri_eop;
  wire trailer_commit = word_trailer & ri_commit;
  wire trailer_abort = word_trailer & !ri_commit;
  wire [FR_HDR_OP_W-1:0] header_op = ri_data[FR_HDR_OP_LSB+:FR_HDR_OP_W];
  wire [FR_HDR_FLAGS_W-1:0] header_flags = ri_data[FR_HDR_FLAGS_LSB+:FR_HDR_FLAGS_W];
  wire header_config = word_header & (header_op == FR_OP_CONFIG);
  wire header_slots = word_header & ((header_op == FR_OP_PATTERN) | (header_op == FR_OP_FLUSH));

  // packet state
  reg pkt_config_q;
  reg pkt_mask_q;
  reg pkt_pattern_q;
  reg pkt_flush_q;
  reg pkt_status_q;
  reg pkt_clear_q;
  reg pkt_unload_q;
  reg pkt_discard_q;
  reg [INDEX_W-1:0] word_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_config_q <= 1'b0;
      pkt_mask_q <= 1'b0;
      pkt_pattern_q <= 1'b0;
      pkt_flush_q <= 1'b0;
      pkt_status_q <= 1'b0;
      pkt_clear_q <= 1'b0;
      pkt_unload_q <= 1'b0;
      pkt_discard_q <= 1'b0;
    end else if (word_header) begin
      pkt_config_q <= header_op == FR_OP_CONFIG;
      pkt_mask_q <= header_op == FR_OP_MASK;
      pkt_pattern_q <= header_op == FR_OP_PATTERN;
      pkt_flush_q <= header_op == FR_OP_FLUSH;
      pkt_status_q <= header_op == FR_OP_STATUS;
      pkt_clear_q <= header_op == FR_OP_CLEAR;
      pkt_unload_q <= header_flags[FR_FLAG_UNLOAD_ONLY];
      pkt_discard_q <= header_flags[FR_FLAG_DISCARD];
    end
  end

  always @(posedge clk) begin
    if (word_header) word_index_q <= {INDEX_W{1'b0}};
    else if (word_payload) word_index_q <= word_index_q + 1'b1;
  end

  wire index_hit = word_index_q == {1'b0, node_index};

  // CONFIG word fields
  wire cw_enable = ri_data[FR_CFG_EN];
  wire [FR_SLOT_W_W-1:0] cw_width = ri_data[FR_CFG_W_LSB+:FR_CFG_W_W];
  wire [FR_CFG_P_W-1:0] cw_warmup = ri_data[FR_CFG_P_LSB+:FR_CFG_P_W];
  wire [FR_CFG_C_W-1:0] cw_shifts = ri_data[FR_CFG_C_LSB+:FR_CFG_C_W];
  wire [COUNT_W-1:0] cw_span = {1'b0, cw_shifts} + {{(COUNT_W - FR_CFG_P_W) {1'b0}}, cw_warmup};
  wire config_word = word_payload & pkt_config_q;
  wire own_word = config_word & index_hit;
  wire ahead_word = config_word & cw_enable & (word_index_q < {1'b0, node_index});

  // configuration
  reg cfg_valid_q;
  reg node_en_q;
  reg [FR_SLOT_W_W-1:0] width_q;
  reg [FR_CFG_O_W-1:0] outs_q;
  reg compare_q;
  reg [FR_CFG_P_W-1:0] warmup_q;
  reg [COUNT_W-1:0] span_q;
  reg [PREFIX_W-1:0] prefix_q;
  reg [FR_SLOT_W_W-1:0] rank_q;
  reg [FR_FRAME_W_W-1:0] frame_q;
  reg [COUNT_W-1:0] frames_q;
  reg frames_none_q;
  wire own_clk;
  wire frame_clk;
  wire frames_clk;
  wire rank_clk;
  wire frames_take = config_word & cw_enable & (frames_none_q | (cw_span > frames_q));

  // The node stays unconfigured from a CONFIG header until that packet's
  // committed trailer, because its fields are parsed in place.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cfg_valid_q <= 1'b0;
    else if (header_config) cfg_valid_q <= 1'b0;
    else if (trailer_commit & pkt_config_q) cfg_valid_q <= 1'b1;
  end

  fr_cg u_own_cg (
      .clk        (clk),
      .enable     (own_word),
      .test_enable(1'b0),
      .gclk       (own_clk)
  );

  always @(posedge own_clk) begin
    node_en_q <= cw_enable;
    width_q <= cw_width;
    outs_q <= ri_data[FR_CFG_O_LSB+:FR_CFG_O_W];
    compare_q <= ri_data[FR_CFG_CMP] & (FR_HAS_COMPARE != 0);
    warmup_q <= cw_warmup;
    span_q <= cw_span;
    prefix_q <= frame_q[PREFIX_W-1:0];
  end

  // frame width F
  fr_cg u_frame_cg (
      .clk        (clk),
      .enable     (header_config | (config_word & cw_enable)),
      .test_enable(1'b0),
      .gclk       (frame_clk)
  );

  always @(posedge frame_clk) begin
    if (word_header) frame_q <= {FR_FRAME_W_W{1'b0}};
    else frame_q <= frame_q + {{(FR_FRAME_W_W - FR_SLOT_W_W) {1'b0}}, cw_width};
  end

  // frames per pattern N
  fr_cg u_frames_cg (
      .clk        (clk),
      .enable     (frames_take),
      .test_enable(1'b0),
      .gclk       (frames_clk)
  );

  always @(posedge frames_clk) begin
    frames_q <= cw_span;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) frames_none_q <= 1'b1;
    else if (header_config) frames_none_q <= 1'b1;
    else if (frames_take) frames_none_q <= 1'b0;
  end

  // rank among enabled nodes
  fr_cg u_rank_cg (
      .clk        (clk),
      .enable     (header_config | ahead_word),
      .test_enable(1'b0),
      .gclk       (rank_clk)
  );

  always @(posedge rank_clk) begin
    if (word_header) rank_q <= {FR_SLOT_W_W{1'b0}};
    else rank_q <= rank_q + 1'b1;
  end

  wire node_on = cfg_valid_q & node_en_q;

  // derived geometry
  wire frame_paced = frame_q < FR_PACE_BITS;
  wire [SKIP_W-1:0] frame_words = frame_q[FR_FRAME_W_W-1:FR_WORD_BITS_W]
      + {{(SKIP_W - 1) {1'b0}}, |frame_q[FR_WORD_BITS_W-1:0]};
  wire [FR_FRAME_W_W-1:0] stride = frame_paced ? {frame_words, {FR_WORD_BITS_W{1'b0}}} : frame_q;
  wire [FR_SLOT_W_W-1:0] field_bits = {{(FR_SLOT_W_W - 1) {1'b0}}, 1'b1} << ({1'b0, outs_q} + 1'b1);
  wire [FR_SLOT_W_W-1:0] stim_width = compare_q ? width_q - field_bits : width_q;
  wire stim_wide = stim_width > FR_INJECTORS;
  reg [FR_MAX_SLOT_W-1:0] stim_code;
  integer t;

  always @(*) begin
    for (t = 0; t < FR_MAX_SLOT_W; t = t + 1) begin
      stim_code[t] = t < stim_width;
    end
  end

  // slot position
  reg live_q;
  reg straddle_q;
  reg [SKIP_W-1:0] skip_q;
  reg [FR_WORD_BITS_W-1:0] offset_q;
  reg [COUNT_W-1:0] slot_index_q;
  reg warm_phase_q;
  reg shift_phase_q;
  reg slot_go_q;

  wire [FR_WORD_BITS_W:0] slot_end = {1'b0, offset_q} + {1'b0, width_q};
  wire slot_straddles = slot_end > FR_WORD_W;
  wire slot_start = word_payload & live_q & !straddle_q & (skip_q == {SKIP_W{1'b0}});
  wire slot_finish = word_payload & straddle_q;
  wire slot_word = slot_start | slot_finish;
  wire slot_done = (slot_start & !slot_straddles) | slot_finish;
  wire [FR_WORD_BITS_W:0] offset_sum = {1'b0, offset_q} + {1'b0, stride[FR_WORD_BITS_W-1:0]};
  wire [SKIP_W-1:0] skip_next = stride[FR_FRAME_W_W-1:FR_WORD_BITS_W]
      + {{(SKIP_W - 1) {1'b0}}, offset_sum[FR_WORD_BITS_W]}
      - {{(SKIP_W - 2) {1'b0}}, straddle_q, !straddle_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) straddle_q <= 1'b0;
    else if (word_header | slot_done) straddle_q <= 1'b0;
    else if (slot_start) straddle_q <= 1'b1;
  end

  always @(posedge clk) begin
    if (word_header) begin
      skip_q   <= {1'b0, prefix_q[PREFIX_W-1:FR_WORD_BITS_W]};
      offset_q <= prefix_q[FR_WORD_BITS_W-1:0];
    end else if (slot_done) begin
      skip_q   <= skip_next;
      offset_q <= offset_sum[FR_WORD_BITS_W-1:0];
    end else if (word_payload & live_q & !straddle_q & !slot_start) begin
      skip_q <= skip_q - 1'b1;
    end
  end

  // slot count and phase
  wire [COUNT_W-1:0] slot_index_next = slot_index_q + 1'b1;
  wire [COUNT_W-1:0] slot_limit = pkt_flush_q ? FR_LAG : frames_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else if (word_header) live_q <= header_slots & node_on;
    else if (slot_go_q) live_q <= slot_index_next != slot_limit;
  end

  always @(posedge clk) begin
    if (word_header) begin
      slot_index_q  <= {COUNT_W{1'b0}};
      warm_phase_q  <= warmup_q != {FR_CFG_P_W{1'b0}};
      shift_phase_q <= warmup_q == {FR_CFG_P_W{1'b0}};
    end else if (slot_go_q) begin
      slot_index_q <= slot_index_next;
      warm_phase_q <= warm_phase_q & (slot_index_next[FR_CFG_P_W-1:0] != warmup_q);
      shift_phase_q <= shift_phase_q ? (slot_index_next != span_q)
                                     : (warm_phase_q & (slot_index_next[FR_CFG_P_W-1:0] == warmup_q));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_go_q <= 1'b0;
    else slot_go_q <= slot_done;
  end

  // offset thermometer, bit b at or above the slot start
  wire [FR_WORD_W-1:0] from_offset = ~thermo(offset_q);

  // slot bits rotated down from the offset, keeping at each stage only the
  // bits that can reach the 16 slot bits
  wire [30:0] align16 = offset_q[4] ? {ri_data[14:0], ri_data[31:16]} : ri_data[30:0];
  wire [22:0] align8 = offset_q[3] ? align16[30:8] : align16[22:0];
  wire [18:0] align4 = offset_q[2] ? align8[22:4] : align8[18:0];
  wire [16:0] align2 = offset_q[1] ? align4[18:2] : align4[16:0];
  wire [FR_MAX_SLOT_W-1:0] align1 = offset_q[0] ? align2[16:1] : align2[15:0];
  reg [FR_MAX_SLOT_W-1:0] slot_q;
  reg [FR_MAX_SLOT_W-1:0] slot_merged;
  integer m;
  wire slot_clk;

  // the first part of a straddling slot is held from the previous word
  always @(*) begin
    for (m = 0; m < FR_MAX_SLOT_W; m = m + 1) begin
      slot_merged[m] = (straddle_q & from_offset[FR_WORD_W-1-m]) ? slot_q[m] : align1[m];
    end
  end

  fr_cg u_slot_cg (
      .clk        (clk),
      .enable     (slot_word),
      .test_enable(1'b0),
      .gclk       (slot_clk)
  );

  always @(posedge slot_clk) begin
    slot_q <= slot_merged;
  end

  // step and shift sequence
  // The first step is taken straight from the completing word so the shift
  // follows the slot by one cycle, or two when the slot needs two steps.
  wire step_now = slot_done & pkt_pattern_q & (warm_phase_q | shift_phase_q);
  wire shift_now = slot_done & pkt_pattern_q & shift_phase_q;
  wire go_shift = slot_go_q & pkt_pattern_q & shift_phase_q;
  reg second_q;
  reg shift_wait_q;
  reg core_shift_q;
  wire [FR_INJECTORS-1:0] inject_low = slot_merged[FR_INJECTORS-1:0] & stim_code[FR_INJECTORS-1:0];
  wire [FR_INJECTORS-1:0] inject_high = slot_q[FR_MAX_SLOT_W-1:FR_INJECTORS]
      & stim_code[FR_MAX_SLOT_W-1:FR_INJECTORS];
  wire [FR_INJECTORS-1:0] inject = second_q ? inject_high : inject_low;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
      shift_wait_q <= 1'b0;
      core_shift_q <= 1'b0;
    end else begin
      second_q <= step_now & stim_wide;
      shift_wait_q <= shift_now & stim_wide;
      core_shift_q <= (shift_now & !stim_wide) | shift_wait_q;
    end
  end

  // An unload-only PATTERN never steps, so the ring keeps the zero of its
  // header and the chains shift in zeros.
  wire ring_step = (step_now | second_q) & !pkt_unload_q;

  fr_dcmp u_dcmp (
      .clk     (clk),
      .restart (word_header & (header_op == FR_OP_PATTERN)),
      .step    (ring_step),
      .inject  (inject),
      .chain_in(core_si)
  );

  assign core_shift = core_shift_q;

  // chain masks
  // CONFIG and a failed MASK set the whole mask at once through two flags, so
  // the mask registers only ever load ring data.
  wire mask_word = word_payload & pkt_mask_q & node_on & (word_index_q[INDEX_W-1:1] == rank_q);
  wire [1:0] mask_load = {mask_word & word_index_q[0], mask_word & !word_index_q[0]};
  reg mask_all_q;
  reg mask_none_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_all_q  <= 1'b1;
      mask_none_q <= 1'b0;
    end else if (trailer_commit & pkt_config_q) begin
      mask_all_q  <= 1'b1;
      mask_none_q <= 1'b0;
    end else if (word_trailer & pkt_mask_q) begin
      mask_all_q  <= 1'b0;
      mask_none_q <= !ri_commit;
    end
  end

  // pending responses, entry 1 the older
  reg [1:0] pend_valid_q;
  reg [FR_CMPT_OUTS-1:0] resp_new_q;
  reg [FR_CMPT_OUTS-1:0] resp_old_q;
  wire [FR_CMPT_OUTS-1:0] response;
  wire resp_new_clk;
  wire advance_clk;
  wire cmp_fail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pend_valid_q <= 2'b00;
    else if (header_config | trailer_abort) pend_valid_q <= 2'b00;
    else if (slot_go_q) pend_valid_q <= {pend_valid_q[0], go_shift & !pkt_discard_q};
  end

  fr_cg u_resp_new_cg (
      .clk        (clk),
      .enable     (core_shift_q),
      .test_enable(1'b0),
      .gclk       (resp_new_clk)
  );

  fr_cg u_advance_cg (
      .clk        (clk),
      .enable     (slot_go_q),
      .test_enable(1'b0),
      .gclk       (advance_clk)
  );

  always @(posedge resp_new_clk) begin
    resp_new_q <= response;
  end

  always @(posedge advance_clk) begin
    resp_old_q <= resp_new_q;
  end

  fr_cmpt u_cmpt (
      .clk           (clk),
      .mask_load     (mask_load),
      .mask_data     (ri_data),
      .mask_all      (mask_all_q),
      .mask_none     (mask_none_q),
      .chain_out     (core_so),
      .outs_code     (outs_q),
      .response      (response),
      .cmp_slot      (slot_q),
      .cmp_stim_width(stim_width[COMPARE_STIM_W-1:0]),
      .cmp_response  (resp_old_q[COMPARE_OUTS-1:0]),
      .cmp_fail      (cmp_fail)
  );

  // compare status
  wire [FR_WORD_W-1:0] status_word;
  wire consume_ok = pend_valid_q[1] & !pkt_discard_q;
  wire compare_fail = slot_go_q & compare_q & consume_ok & cmp_fail;

  generate
    if (FR_HAS_COMPARE) begin : g_status
      reg fail_q;
      reg staged_q;
      reg [PAT_NUM_W-1:0] pattern_count_q;
      reg [PAT_NUM_W-1:0] fail_pattern_q;
      reg [SHIFT_NUM_W-1:0] fail_shift_q;
      reg [PAT_NUM_W-1:0] pattern_new_q;
      reg [PAT_NUM_W-1:0] pattern_old_q;
      reg [SHIFT_NUM_W-1:0] shift_new_q;
      reg [SHIFT_NUM_W-1:0] shift_old_q;
      wire [SHIFT_NUM_W-1:0] shift_number = slot_index_q[SHIFT_NUM_W-1:0]
          - {{(SHIFT_NUM_W - FR_CFG_P_W) {1'b0}}, warmup_q};
      wire stage_take = compare_fail & !fail_q & !staged_q;
      wire fail_clk;

      // origin of each pending response
      always @(posedge advance_clk) begin
        pattern_new_q <= pattern_count_q;
        pattern_old_q <= pattern_new_q;
        shift_new_q   <= shift_number;
        shift_old_q   <= shift_new_q;
      end

      always @(posedge clk) begin
        if (trailer_commit & (pkt_clear_q | pkt_config_q)) pattern_count_q <= {PAT_NUM_W{1'b0}};
        else if (trailer_commit & pkt_pattern_q & !(&pattern_count_q))
          pattern_count_q <= pattern_count_q + 1'b1;
      end

      // first failing compare of the packet
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) staged_q <= 1'b0;
        else if (word_trailer) staged_q <= 1'b0;
        else if (stage_take) staged_q <= 1'b1;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) fail_q <= 1'b0;
        else if (trailer_commit & pkt_clear_q) fail_q <= 1'b0;
        else if (trailer_commit & (staged_q | stage_take)) fail_q <= 1'b1;
      end

      fr_cg u_fail_cg (
          .clk        (clk),
          .enable     (stage_take),
          .test_enable(1'b0),
          .gclk       (fail_clk)
      );

      always @(posedge fail_clk) begin
        fail_pattern_q <= pattern_old_q;
        fail_shift_q   <= shift_old_q;
      end

      // sticky fail and first failing compare
      assign status_word = {
        1'b1, {(FR_NST_FAIL - FR_NST_PAT_LSB - PAT_NUM_W) {1'b0}}, fail_pattern_q, fail_shift_q
      };
      assign node_fail = fail_q;
    end else begin : g_no_status
      wire unused_status = compare_fail ^ pkt_clear_q;
      assign status_word = {FR_WORD_W{1'b0}};
      assign node_fail   = 1'b0;
    end
  endgenerate

  // write back into the ring word
  wire status_hit = word_payload & pkt_status_q & index_hit;
  wire [FR_CMPT_OUTS-1:0] resp_out = resp_old_q & {FR_CMPT_OUTS{consume_ok}};
  wire [FR_WORD_BITS_W:0] region_end = straddle_q ? {1'b0, slot_end[FR_WORD_BITS_W-1:0]}
                                     : (slot_end[FR_WORD_BITS_W] ? FR_WORD_W : slot_end);
  wire [FR_WORD_W-1:0] below_end = thermo(
      region_end[FR_WORD_BITS_W-1:0]
  ) | {FR_WORD_W{region_end[FR_WORD_BITS_W]}};
  reg [FR_CMPT_OUTS-1:0] resp_turned;
  reg [FR_WORD_W-1:0] region;
  reg [FR_WORD_W-1:0] resp_window;
  integer r;

  // Word bit b takes response bit (b - offset) mod 8, so we rotate the
  // response within 8 bits and let a window pick the 8 bits after the offset
  // instead of rotating it across the word.
  always @(*) begin
    resp_turned = offset_q[0] ? {resp_out[6:0], resp_out[7]} : resp_out;
    resp_turned = offset_q[1] ? {resp_turned[5:0], resp_turned[7:6]} : resp_turned;
    resp_turned = offset_q[2] ? {resp_turned[3:0], resp_turned[7:4]} : resp_turned;
    for (r = 0; r < FR_WORD_W; r = r + 1) begin
      region[r] = slot_word & (straddle_q | from_offset[r]) & below_end[r];
      if (r < FR_CMPT_OUTS) begin
        resp_window[r] = straddle_q ? !from_offset[r+FR_WORD_W-FR_CMPT_OUTS] : from_offset[r];
      end else begin
        resp_window[r] = !straddle_q & from_offset[r] & !from_offset[r-FR_CMPT_OUTS];
      end
    end
  end

  wire [FR_WORD_W-1:0] slot_data = (ri_data & ~region)
      | ({(FR_WORD_W / FR_CMPT_OUTS) {resp_turned}} & resp_window & region);

  // A clear sticky fail returns an all-zero STATUS word.
  wire [FR_WORD_W-1:0] ring_data_d = ({FR_WORD_W{status_hit & node_fail}} & status_word)
      | ({FR_WORD_W{!status_hit}} & slot_data);

  // ring stage
  reg ro_valid_q;
  reg ro_sop_q;
  reg ro_eop_q;
  reg ro_commit_q;
  reg [FR_WORD_W-1:0] ro_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_valid_q <= 1'b0;
      ro_sop_q <= 1'b0;
      ro_eop_q <= 1'b0;
      ro_commit_q <= 1'b0;
    end else begin
      ro_valid_q <= ri_valid;
      ro_sop_q <= ri_sop & ri_valid;
      ro_eop_q <= ri_eop & ri_valid;
      ro_commit_q <= ri_commit & ri_valid;
    end
  end

  always @(posedge clk) begin
    ro_data_q <= ring_data_d;
  end

  assign ro_valid = ro_valid_q;
  assign ro_sop = ro_sop_q;
  assign ro_eop = ro_eop_q;
  assign ro_commit = ro_commit_q;
  assign ro_data = ro_data_q;

endmodule
