// Per-core scan node: one register stage of the packet ring.
//
// The node loads its own CONFIG and geometry words and the common word that
// the head computed, and hands the geometry to fr_node_ring, which finds the
// slots. Each slot steps the decompressor and shifts the core, and the
// compacted response of the shift in slot k is written back into slot k + D,
// where in compare mode it is checked against the expected and mask fields.
// The node also holds its core's wrapper mode and scan-enable gate, which
// change only at a committed CONFIG trailer.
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
    scan_en,
    core_se,
    core_mode,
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

  // core scan enable and wrapper mode
  input wire scan_en;
  output wire core_se;
  output wire [FR_CFG_MODE_W-1:0] core_mode;

  output wire node_fail;

  localparam COUNT_W = FR_RCFG_N_W;
  localparam SKIP_W = FR_RCFG_SW_W;
  localparam INDEX_W = FR_NODE_IDX_W + 2;
  localparam PAT_NUM_W = FR_NST_PAT_W;
  localparam SHIFT_NUM_W = FR_NST_SHIFT_W;
  localparam COMPARE_OUTS = 4;
  localparam COMPARE_STIM_W = 4;
  localparam [COUNT_W-1:0] FLUSH_SLOTS = FR_LAG;

  // ring word decode
  wire word_header = ri_valid & ri_sop;
  wire word_trailer = ri_valid & ri_eop;
  wire word_payload = ri_valid & !ri_sop & !ri_eop;
  wire trailer_commit = word_trailer & ri_commit;
  wire trailer_abort = word_trailer & !ri_commit;
  wire [FR_HDR_OP_W-1:0] header_op = ri_data[FR_HDR_OP_LSB+:FR_HDR_OP_W];
  wire [FR_HDR_FLAGS_W-1:0] header_flags = ri_data[FR_HDR_FLAGS_LSB+:FR_HDR_FLAGS_W];
  wire header_config = word_header & (header_op == FR_OP_CONFIG);
  wire header_pattern = header_op == FR_OP_PATTERN;
  wire header_flush = header_op == FR_OP_FLUSH;

  // packet state
  reg pkt_config_q;
  reg pkt_mask_q;
  reg pkt_pattern_q;
  reg pkt_status_q;
  reg pkt_clear_q;
  reg pkt_unload_q;
  reg pkt_discard_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_config_q <= 1'b0;
      pkt_mask_q <= 1'b0;
      pkt_pattern_q <= 1'b0;
      pkt_status_q <= 1'b0;
      pkt_clear_q <= 1'b0;
      pkt_unload_q <= 1'b0;
      pkt_discard_q <= 1'b0;
    end else if (word_header) begin
      pkt_config_q <= header_op == FR_OP_CONFIG;
      pkt_mask_q <= header_op == FR_OP_MASK;
      pkt_pattern_q <= header_pattern;
      pkt_status_q <= header_op == FR_OP_STATUS;
      pkt_clear_q <= header_op == FR_OP_CLEAR;
      pkt_unload_q <= header_flags[FR_FLAG_UNLOAD_ONLY];
      pkt_discard_q <= header_flags[FR_FLAG_DISCARD];
    end
  end

  // payload word index
  // CONFIG counts from minus one and STATUS in steps of two, so that bits
  // above bit 0 name the node position in both and the common word is all
  // ones. The position and rank matches are registered from the next index.
  reg [INDEX_W-1:0] word_index_q;
  reg [FR_GEO_RANK_W-1:0] rank_q;
  reg position_hit_q;
  reg rank_hit_q;
  reg common_hit_q;
  wire [INDEX_W-1:0] index_step = {{(INDEX_W - 2) {1'b0}}, pkt_status_q, !pkt_status_q};
  wire [INDEX_W-1:0] index_next = word_header ? {INDEX_W{header_op == FR_OP_CONFIG}}
                                 : (word_payload ? word_index_q + index_step : word_index_q);

  always @(posedge clk) begin
    word_index_q <= index_next;
    position_hit_q <= index_next[INDEX_W-1:1] == {1'b0, node_index};
    rank_hit_q <= index_next[INDEX_W-1:1] == {1'b0, rank_q};
    common_hit_q <= &index_next;
  end

  // configuration
  wire config_word = word_payload & pkt_config_q;
  wire common_word = config_word & common_hit_q;
  wire own_word = config_word & position_hit_q & !word_index_q[0];
  wire geometry_word = config_word & position_hit_q & word_index_q[0];
  reg cfg_valid_q;
  reg node_en_q;
  reg [FR_SLOT_W_W-1:0] width_q;
  reg [FR_CFG_O_W-1:0] outs_q;
  reg compare_q;
  reg [FR_CFG_P_W-1:0] warmup_q;
  reg [FR_CFG_MODE_W-1:0] mode_next_q;
  reg [COUNT_W-1:0] span_q;
  reg [SKIP_W-1:0] prefix_words_q;
  reg [FR_WORD_BITS_W-1:0] prefix_bits_q;
  reg [COUNT_W-1:0] frames_q;
  reg [SKIP_W-1:0] stride_words_q;
  reg [FR_WORD_BITS_W-1:0] stride_bits_q;
  wire own_clk;
  wire geometry_clk;
  wire common_clk;

  // The node stays unconfigured from a CONFIG header until that packet's
  // committed trailer, because its registers load as the words pass.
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
    node_en_q <= ri_data[FR_CFG_EN];
    width_q <= ri_data[FR_CFG_W_LSB+:FR_CFG_W_W];
    outs_q <= ri_data[FR_CFG_O_LSB+:FR_CFG_O_W];
    compare_q <= ri_data[FR_CFG_CMP] & (FR_HAS_COMPARE != 0);
    warmup_q <= ri_data[FR_CFG_P_LSB+:FR_CFG_P_W];
    mode_next_q <= ri_data[FR_CFG_MODE_LSB+:FR_CFG_MODE_W];
  end

  fr_cg u_geometry_cg (
      .clk        (clk),
      .enable     (geometry_word),
      .test_enable(1'b0),
      .gclk       (geometry_clk)
  );

  always @(posedge geometry_clk) begin
    span_q <= ri_data[FR_GEO_SPAN_LSB+:FR_GEO_SPAN_W];
    prefix_words_q <= ri_data[FR_GEO_PW_LSB+:FR_GEO_PW_W];
    prefix_bits_q <= ri_data[FR_GEO_PB_LSB+:FR_GEO_PB_W];
    rank_q <= ri_data[FR_GEO_RANK_LSB+:FR_GEO_RANK_W];
  end

  fr_cg u_common_cg (
      .clk        (clk),
      .enable     (common_word),
      .test_enable(1'b0),
      .gclk       (common_clk)
  );

  always @(posedge common_clk) begin
    frames_q <= ri_data[FR_RCFG_N_LSB+:FR_RCFG_N_W];
    stride_words_q <= ri_data[FR_RCFG_SW_LSB+:FR_RCFG_SW_W];
    stride_bits_q <= ri_data[FR_RCFG_SB_LSB+:FR_RCFG_SB_W];
  end

  wire node_on = cfg_valid_q & node_en_q;

  // wrapper mode and scan-enable gate
  // Both load only at the committed trailer, so the core keeps its old mode
  // and enable while a CONFIG passes and after a CONFIG that does not commit.
  reg [FR_CFG_MODE_W-1:0] mode_q;
  reg se_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= FR_MODE_FUNCTIONAL;
      se_enable_q <= 1'b0;
    end else if (trailer_commit & pkt_config_q) begin
      mode_q <= mode_next_q;
      se_enable_q <= node_en_q;
    end
  end

  assign core_mode = mode_q;
  assign core_se   = scan_en & se_enable_q;

  // stimulus width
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

  // slots
  wire slot_live = (header_pattern | header_flush) & node_on;
  wire [COUNT_W-1:0] slot_count = header_flush ? FLUSH_SLOTS : frames_q;
  wire slot_start;
  wire slot_done;
  wire [COUNT_W-1:0] slot_index;
  wire [FR_MAX_SLOT_W-1:0] slot_data;
  wire [FR_WORD_W-1:0] slot_word;
  wire [FR_CMPT_OUTS-1:0] wb_response;

  fr_node_ring #(
      .WORD_W     (FR_WORD_W),
      .WORD_BITS_W(FR_WORD_BITS_W),
      .SLOT_W     (FR_MAX_SLOT_W),
      .SLOT_W_W   (FR_SLOT_W_W),
      .SKIP_W     (SKIP_W),
      .COUNT_W    (COUNT_W)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .ri_valid    (ri_valid),
      .ri_sop      (ri_sop),
      .ri_eop      (ri_eop),
      .ri_data     (ri_data),
      .pkt_live    (slot_live),
      .slot_count  (slot_count),
      .slot_width  (width_q),
      .prefix_words(prefix_words_q),
      .prefix_bits (prefix_bits_q),
      .stride_words(stride_words_q),
      .stride_bits (stride_bits_q),
      .wb_data     ({{(FR_MAX_SLOT_W - FR_CMPT_OUTS) {1'b0}}, wb_response}),
      .slot_start  (slot_start),
      .slot_done   (slot_done),
      .slot_index  (slot_index),
      .slot_data   (slot_data),
      .wo_data     (slot_word)
  );

  // Slot starts are only watched by the checker.
  wire unused_start = slot_start;

  // slot phase
  wire index_low = slot_index[COUNT_W-1:1] == {(COUNT_W - 1) {1'b0}};
  wire in_warmup = (slot_index[COUNT_W-1:FR_CFG_P_W] == {(COUNT_W - FR_CFG_P_W) {1'b0}})
      & (slot_index[FR_CFG_P_W-1:0] < warmup_q);
  wire in_span = slot_index < span_q;
  wire slot_step = slot_done & pkt_pattern_q & in_span;
  wire slot_shift = slot_step & !in_warmup;

  // step and shift sequence
  // The stimulus of a slot is registered in its completing word and the ring
  // steps in the next cycle, or the next two when the slot needs two steps.
  // The shift comes with the last step, because the phase shifter reads the
  // stepped state. An unload-only PATTERN registers zero stimulus and never
  // steps, so the ring keeps the zero of its header and the chains shift in zeros.
  reg [FR_INJECTORS-1:0] stim_low_q;
  reg [FR_INJECTORS-1:0] stim_high_q;
  reg restart_q;
  reg first_q;
  reg second_q;
  reg shift_wait_q;
  reg core_shift_q;
  wire stim_clk;
  wire [FR_MAX_SLOT_W-1:0] stim_bits = slot_data & stim_code & {FR_MAX_SLOT_W{!pkt_unload_q}};

  // The stimulus registers load in every cycle but the one of a first step,
  // which holds them for both steps, so their enable is a register.
  fr_cg u_stim_cg (
      .clk        (clk),
      .enable     (!first_q),
      .test_enable(1'b0),
      .gclk       (stim_clk)
  );

  always @(posedge stim_clk) begin
    stim_low_q  <= stim_bits[FR_INJECTORS-1:0];
    stim_high_q <= stim_bits[FR_MAX_SLOT_W-1:FR_INJECTORS];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= 1'b0;
      first_q <= 1'b0;
      second_q <= 1'b0;
      shift_wait_q <= 1'b0;
      core_shift_q <= 1'b0;
    end else begin
      restart_q <= word_header & header_pattern;
      first_q <= slot_step & !pkt_unload_q;
      second_q <= first_q & stim_wide;
      shift_wait_q <= slot_shift & stim_wide;
      core_shift_q <= (slot_shift & !stim_wide) | shift_wait_q;
    end
  end

  // The ring clears in the cycle after a PATTERN header, before the first
  // step of that pattern can come and after the last step of the one before.
  fr_dcmp u_dcmp (
      .clk     (clk),
      .restart (restart_q),
      .step    (first_q | second_q),
      .inject  (second_q ? stim_high_q : stim_low_q),
      .chain_in(core_si)
  );

  assign core_shift = core_shift_q;

  // chain masks
  // CONFIG and a failed MASK set the whole mask at once through two flags, so
  // the mask registers only ever load ring data. Each half loads in the cycle
  // after its word, from the ring stage, which passes a MASK word unchanged.
  // The mask gate enables then come from flops, not from ri_valid.
  wire mask_word = word_payload & pkt_mask_q & node_on & rank_hit_q;

  reg  mask_word_q;
  reg  mask_half_q;
  reg  mask_all_q;
  reg  mask_none_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mask_word_q <= 1'b0;
    else mask_word_q <= mask_word;
  end

  always @(posedge clk) begin
    mask_half_q <= word_index_q[0];
  end

  wire [1:0] mask_load = {mask_word_q & mask_half_q, mask_word_q & !mask_half_q};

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

  // pending responses
  // Slots k and k + D have the same parity, so each response waits in the
  // entry of its slot's parity until that entry is read and refilled. A
  // discard-unload PATTERN clears both entries in each of its slots, because
  // with one slot per pattern it never reads the entry of the other parity.
  reg parity_q;
  reg [1:0] pend_valid_q;
  reg [FR_CMPT_OUTS-1:0] resp_even_q;
  reg [FR_CMPT_OUTS-1:0] resp_odd_q;
  wire [FR_CMPT_OUTS-1:0] response;
  wire resp_even_clk;
  wire resp_odd_clk;
  wire cmp_fail;

  // A failed STATUS or CLEAR keeps the entries, because it has no slots and
  // the next PATTERN or FLUSH still writes and compares them.
  wire pend_drop = header_config | (trailer_abort & !pkt_status_q & !pkt_clear_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
      pend_valid_q <= 2'b00;
    end else if (pend_drop) begin
      pend_valid_q <= 2'b00;
    end else if (slot_done) begin
      parity_q <= !parity_q;
      if (pkt_discard_q) pend_valid_q <= 2'b00;
      else pend_valid_q[parity_q] <= slot_shift;
    end
  end

  // the shift of a slot comes after the parity has turned
  fr_cg u_resp_even_cg (
      .clk        (clk),
      .enable     (core_shift_q & parity_q),
      .test_enable(1'b0),
      .gclk       (resp_even_clk)
  );

  fr_cg u_resp_odd_cg (
      .clk        (clk),
      .enable     (core_shift_q & !parity_q),
      .test_enable(1'b0),
      .gclk       (resp_odd_clk)
  );

  always @(posedge resp_even_clk) begin
    resp_even_q <= response;
  end

  always @(posedge resp_odd_clk) begin
    resp_odd_q <= response;
  end

  wire [FR_CMPT_OUTS-1:0] pend_response = parity_q ? resp_odd_q : resp_even_q;
  wire consume = pend_valid_q[parity_q] & !pkt_discard_q;

  assign wb_response = pend_response & {FR_CMPT_OUTS{consume}};

  fr_cmpt u_cmpt (
      .clk           (clk),
      .mask_load     (mask_load),
      .mask_data     (ro_data),
      .mask_all      (mask_all_q),
      .mask_none     (mask_none_q),
      .chain_out     (core_so),
      .outs_code     (outs_q),
      .response      (response),
      .cmp_slot      (slot_data),
      .cmp_stim_width(stim_width[COMPARE_STIM_W-1:0]),
      .cmp_response  (pend_response[COMPARE_OUTS-1:0]),
      .cmp_fail      (cmp_fail)
  );

  // compare status
  wire [FR_WORD_W-1:0] status_word;
  wire compare_now = slot_done & compare_q & consume;

  generate
    if (FR_HAS_COMPARE) begin : g_status
      reg fail_q;
      reg staged_q;
      reg [PAT_NUM_W-1:0] pattern_count_q;
      reg [1:0] count_next_q;
      reg [1:0] count_due_q;
      reg [PAT_NUM_W-1:0] fail_pattern_q;
      reg [SHIFT_NUM_W-1:0] fail_shift_q;
      wire fail_clk;

      // Pattern count of the responses under compare. A committed PATTERN
      // (bit 0) or CLEAR (bit 1) is applied only after the next D slots, the
      // last that can still hold a response of the earlier pattern, so the
      // count always names the pattern of the response being compared.
      reg count_apply_q;
      reg count_clear_q;
      reg count_reset_q;
      wire count_reset = trailer_commit & pkt_config_q;
      wire count_clk;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_next_q  <= 2'b00;
          count_due_q   <= 2'b00;
          count_apply_q <= 1'b0;
          count_clear_q <= 1'b0;
          count_reset_q <= 1'b0;
        end else begin
          count_apply_q <= slot_done & index_low & (count_due_q != 2'b00);
          count_clear_q <= count_due_q[1];
          count_reset_q <= count_reset;
          if (count_reset) begin
            count_next_q <= 2'b00;
            count_due_q  <= 2'b00;
          end else if (trailer_commit & pkt_clear_q) begin
            count_next_q <= 2'b10;
          end else if (trailer_commit & pkt_pattern_q) begin
            count_next_q <= 2'b01;
          end else if (slot_done & index_low) begin
            count_next_q <= 2'b00;
            count_due_q  <= count_next_q;
          end
        end
      end

      // applied in the cycle after the slot or CONFIG, before the next compare
      fr_cg u_count_cg (
          .clk        (clk),
          .enable     (count_apply_q | count_reset_q),
          .test_enable(1'b0),
          .gclk       (count_clk)
      );

      always @(posedge count_clk) begin
        if (count_reset_q | count_clear_q) pattern_count_q <= {PAT_NUM_W{1'b0}};
        else if (!(&pattern_count_q)) pattern_count_q <= pattern_count_q + 1'b1;
      end

      // Shift number of the response under compare. It was made D slots
      // earlier, in the previous packet when this slot index is below D.
      wire [SHIFT_NUM_W-1:0] origin_base = index_low ? frames_q[SHIFT_NUM_W-1:0]
                                                     : slot_index[SHIFT_NUM_W-1:0];
      wire [FR_CFG_P_W:0] origin_back = {1'b0, warmup_q} + 1'b1 + {{FR_CFG_P_W{1'b0}}, !(index_low & slot_index[0])};
      wire span_one = span_q == {{(COUNT_W - 1) {1'b0}}, 1'b1};
      wire [SHIFT_NUM_W-1:0] origin_shift = (origin_base - {{(SHIFT_NUM_W - FR_CFG_P_W - 1) {1'b0}}, origin_back})
          & {SHIFT_NUM_W{!span_one}};

      // first failing compare of the packet
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) staged_q <= 1'b0;
        else if (word_trailer) staged_q <= 1'b0;
        else if (compare_now & cmp_fail) staged_q <= 1'b1;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) fail_q <= 1'b0;
        else if (trailer_commit & pkt_clear_q) fail_q <= 1'b0;
        else if (trailer_commit & staged_q) fail_q <= 1'b1;
      end

      // The origin registers follow every cycle until the first failing
      // compare of a packet is staged, so their gate enable comes from
      // registers alone and never waits for the slot or the compare result.
      fr_cg u_fail_cg (
          .clk        (clk),
          .enable     (!staged_q & !fail_q),
          .test_enable(1'b0),
          .gclk       (fail_clk)
      );

      always @(posedge fail_clk) begin
        fail_pattern_q <= pattern_count_q;
        fail_shift_q   <= origin_shift;
      end

      // sticky fail and first failing compare
      assign status_word = {
        1'b1, {(FR_NST_FAIL - FR_NST_PAT_LSB - PAT_NUM_W) {1'b0}}, fail_pattern_q, fail_shift_q
      };
      assign node_fail = fail_q;
    end else begin : g_no_status
      wire unused_status = ^{compare_now, cmp_fail, pkt_clear_q, index_low};
      assign status_word = {FR_WORD_W{1'b0}};
      assign node_fail   = 1'b0;
    end
  endgenerate

  // A STATUS word position takes the status word, zero while the fail is clear.
  wire status_hit = word_payload & pkt_status_q & position_hit_q;
  wire [FR_WORD_W-1:0] ring_data_d = ({FR_WORD_W{status_hit & node_fail}} & status_word)
      | ({FR_WORD_W{!status_hit}} & slot_word);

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
