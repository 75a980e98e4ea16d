// Logic BIST checks: pads closed during a run, generated packets, signature, update timing
/* verilator lint_off DECLFILENAME */

module fr_lbist_chk (
    input logic         clk,
    input logic         clk_rst_n,
    input logic         in_ready,
    input logic         drop_advance,
    input logic         tap_wr_lbist,
    input logic [113:0] tap_wr_lbist_data,
    input logic [175:0] seg_lbist_rd,
    input logic         lb_pending,
    input logic         lb_quiet,
    input logic         lb_geo_ok,
    input logic [ 15:0] lb_pattern_len,
    input logic [ 15:0] lb_flush_len,
    input logic         lb_active,
    input logic         lb_valid,
    input logic [ 31:0] lb_data,
    input logic         lb_pop,
    input logic         out_valid,
    input logic [ 31:0] out_data,
    input logic         out_sop,
    input logic         out_eop
);

  `include "fr_pkt.vh"
  `include "fr_seg.vh"
  `include "fr_lbist.vh"

  // Checks start after the first clock edge in reset, because the state before
  // it is random in simulation. An edge at time zero comes from initial values
  // settling and does not count.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!clk_rst_n && $time != 0) reset_seen <= 1'b1;
  end

  wire checking = clk_rst_n && reset_seen;

  wire [15:0] patterns = seg_lbist_rd[FR_LB_PATTERNS_LSB+:FR_LB_PATTERNS_W];
  wire [63:0] seed = seg_lbist_rd[FR_LB_SEED_LSB+:FR_LB_SEED_W];
  wire [31:0] signature = seg_lbist_rd[FR_LB_SIGNATURE_LSB+:FR_LB_SIGNATURE_W];
  wire aborted = seg_lbist_rd[FR_LB_ABORTED];
  wire refused = seg_lbist_rd[FR_LB_REFUSED];
  wire done = seg_lbist_rd[FR_LB_DONE];
  wire pass = seg_lbist_rd[FR_LB_PASS];
  wire fail = seg_lbist_rd[FR_LB_FAIL];
  wire [31:0] expected = seg_lbist_rd[FR_LB_EXPECTED_LSB+:FR_LB_EXPECTED_W];
  wire [15:0] completed = seg_lbist_rd[FR_LB_COMPLETED_LSB+:FR_LB_COMPLETED_W];

  // run framing seen from the ports
  logic active_q;
  logic pending_q;
  logic aborted_q;
  logic done_q;
  logic abort_seen_q;
  logic [15:0] pattern_len_q;
  logic [15:0] flush_len_q;
  logic [15:0] run_pattern_len_q;
  logic [15:0] run_flush_len_q;
  logic [15:0] run_patterns_q;
  logic [31:0] run_expected_q;
  int unsigned headers_q;
  int unsigned trailers_out_q;
  logic in_packet_q;
  logic [15:0] words_left_q;
  logic [FR_PRPG_W-1:0] prpg_q;
  logic [FR_MISR_W-1:0] misr_q;

  wire granted = lb_active && !active_q;
  wire [15:0] run_pattern_len = granted ? pattern_len_q : run_pattern_len_q;
  wire [15:0] run_flush_len = granted ? flush_len_q : run_flush_len_q;
  wire [15:0] run_patterns = granted ? patterns : run_patterns_q;
  wire abort_write = tap_wr_lbist && tap_wr_lbist_data[FR_LB_ABORT];
  wire abort_seen = abort_seen_q || abort_write;
  wire start_accepted = lb_pending && !pending_q;
  wire [31:0] headers = granted ? 0 : headers_q;
  wire [31:0] packets = 32'(run_patterns) + 2;
  wire [31:0] misr_base = start_accepted ? '0 : misr_q;
  wire take = lb_valid && lb_pop;
  wire take_header = take && !in_packet_q;
  wire take_payload = take && in_packet_q && (words_left_q != 0);
  wire take_trailer = take && in_packet_q && (words_left_q == 0);
  wire [3:0] header_op = lb_data[FR_HDR_OP_LSB+:FR_HDR_OP_W];
  wire [3:0] header_flags = lb_data[FR_HDR_FLAGS_LSB+:FR_HDR_FLAGS_W];
  wire [15:0] header_len = lb_data[FR_HDR_LEN_LSB+:FR_HDR_LEN_W];
  wire all_sent = (headers == packets) && !in_packet_q;
  wire ret_payload = lb_active && out_valid && !out_sop && !out_eop;
  wire ret_trailer = lb_active && out_valid && out_eop;

  // expected header of packet number headers_q + 1
  logic [3:0] expected_op;
  logic [3:0] expected_flags;
  logic [15:0] expected_len;

  always_comb begin
    expected_op  = FR_OP_PATTERN;
    expected_len = run_pattern_len;
    if (headers == 0) expected_flags = FR_LB_FLAGS_FIRST;
    else if (headers < 32'(run_patterns)) expected_flags = FR_LB_FLAGS_NEXT;
    else if (headers == 32'(run_patterns)) expected_flags = FR_LB_FLAGS_UNLOAD;
    else begin
      expected_op = FR_OP_FLUSH;
      expected_flags = 4'd0;
      expected_len = run_flush_len;
    end
  end

  // next 32 bits of the PRPG sequence
  logic [31:0] prpg_word;

  always_comb begin
    for (int t = 0; t < 32; t++) begin
      prpg_word[t] = prpg_q[t] ^ prpg_q[t+1] ^ prpg_q[t+3] ^ prpg_q[t+4];
    end
  end

  always_ff @(posedge clk or negedge clk_rst_n) begin
    if (!clk_rst_n) begin
      active_q          <= 1'b0;
      pending_q         <= 1'b0;
      aborted_q         <= 1'b0;
      done_q            <= 1'b0;
      abort_seen_q      <= 1'b0;
      pattern_len_q     <= '0;
      flush_len_q       <= '0;
      run_pattern_len_q <= '0;
      run_flush_len_q   <= '0;
      run_patterns_q    <= '0;
      run_expected_q    <= '0;
      headers_q         <= 0;
      trailers_out_q    <= 0;
      in_packet_q       <= 1'b0;
      words_left_q      <= '0;
      prpg_q            <= '0;
      misr_q            <= '0;
    end else begin
      active_q      <= lb_active;
      pending_q     <= lb_pending;
      aborted_q     <= aborted;
      done_q        <= done;
      pattern_len_q <= lb_pattern_len;
      flush_len_q   <= lb_flush_len;

      if (abort_write) abort_seen_q <= 1'b1;
      else if (start_accepted) abort_seen_q <= 1'b0;

      if (granted) begin
        run_pattern_len_q <= pattern_len_q;
        run_flush_len_q   <= flush_len_q;
        run_patterns_q    <= patterns;
        run_expected_q    <= expected;
        headers_q         <= take_header ? 1 : 0;
        trailers_out_q    <= 0;
        prpg_q            <= seed;
      end else begin
        if (take_header) headers_q <= headers_q + 1;
        if (ret_trailer) trailers_out_q <= trailers_out_q + 1;
        if (take_payload) prpg_q <= {prpg_word, prpg_q[63:32]};
      end

      if (take_header) begin
        in_packet_q  <= 1'b1;
        words_left_q <= header_len;
      end else if (take_payload) begin
        words_left_q <= words_left_q - 1'b1;
      end else if (take_trailer) begin
        in_packet_q <= 1'b0;
      end

      if (ret_payload)
        misr_q <= {misr_base[30:0], 1'b0} ^ (misr_base[31] ? FR_MISR_POLY : 32'd0) ^ out_data;
      else misr_q <= misr_base;
    end
  end

  // pads closed from the decision to the end of the run
  a_in_ready_low_in_run :
  assert property (@(posedge clk) disable iff (!checking) lb_active |-> !in_ready);

  a_in_ready_low_at_decision :
  assert property (@(posedge clk) disable iff (!checking) lb_pending && lb_quiet |-> !in_ready);

  a_no_drop_in_run :
  assert property (@(posedge clk) disable iff (!checking) lb_active |-> !drop_advance);

  a_pending_active_exclusive :
  assert property (@(posedge clk) disable iff (!checking) !(lb_pending && lb_active));

  a_status_bits :
  assert property (@(posedge clk) disable iff (!checking)
      seg_lbist_rd[FR_LB_BUSY] == lb_active && seg_lbist_rd[FR_LB_PENDING] == lb_pending &&
      seg_lbist_rd[1:0] == '0 && seg_lbist_rd[175:170] == '0);

  a_grant_on_geometry :
  assert property (@(posedge clk) disable iff (!checking)
      lb_pending && lb_quiet && lb_geo_ok |=> lb_active || aborted);

  a_refuse_on_geometry :
  assert property (@(posedge clk) disable iff (!checking)
      lb_pending && lb_quiet && !lb_geo_ok |=> !lb_active && !lb_pending);

  a_run_starts_from_pending :
  assert property (@(posedge clk) disable iff (!checking) granted |-> pending_q && !lb_pending);

  // The update is decoded a cycle after it arrives, from the held data.
  a_update_data_held :
  assert property (@(posedge clk) disable iff (!checking) tap_wr_lbist |=> $stable(
      tap_wr_lbist_data
  ));

  // generated packets
  a_generated_only_in_run :
  assert property (@(posedge clk) disable iff (!checking) lb_valid |-> lb_active);

  a_word_due :
  assert property (@(posedge clk) disable iff (!checking)
      lb_active && !abort_seen && !all_sent |-> lb_valid);

  a_word_held :
  assert property (@(posedge clk) disable iff (!checking)
      lb_valid && !lb_pop && !abort_seen |=> lb_valid && $stable(
      lb_data
  ));

  a_header :
  assert property (@(posedge clk) disable iff (!checking)
      take_header |-> header_op == expected_op && header_flags == expected_flags &&
      header_len == expected_len && lb_data[FR_HDR_CRC_LSB+:FR_HDR_CRC_W] == '0);

  a_no_packet_after_last :
  assert property (@(posedge clk) disable iff (!checking) take_header |-> headers < packets);

  a_payload_from_prpg :
  assert property (@(posedge clk) disable iff (!checking) take_payload |-> lb_data == prpg_q[31:0]);

  a_trailer_zero :
  assert property (@(posedge clk) disable iff (!checking) take_trailer |-> lb_data == '0);

  // run end and signature
  a_packets_in_flight :
  assert property (@(posedge clk) disable iff (!checking)
      lb_active |-> headers_q - trailers_out_q < 127 && trailers_out_q <= headers_q);

  a_end_all_returned :
  assert property (@(posedge clk) disable iff (!checking)
      !lb_active && active_q |-> trailers_out_q == headers_q && !in_packet_q);

  a_end_after_last_trailer :
  assert property (@(posedge clk) disable iff (!checking)
      ret_trailer && trailers_out_q + 1 == headers_q && (all_sent || abort_seen_q) && !in_packet_q &&
      !take_header |=> !lb_active);

  a_signature :
  assert property (@(posedge clk) disable iff (!checking) signature == misr_base);

  // PATTERNS can be rewritten after a run has ended, so COMPLETED is compared
  // with the count taken at the grant.
  a_completed_in_run :
  assert property (@(posedge clk) disable iff (!checking) lb_active |-> completed <= run_patterns);

  a_completed_at_end :
  assert property (@(posedge clk) disable iff (!checking)
      !lb_active && active_q |-> (aborted ? completed <= run_patterns_q : completed == run_patterns_q));

  a_completed_cleared :
  assert property (@(posedge clk) disable iff (!checking) start_accepted |-> completed == '0);

  a_completed_held :
  assert property (@(posedge clk) disable iff (!checking)
      !lb_active && !active_q && !start_accepted |-> $stable(
      completed
  ));

  a_pass_fail :
  assert property (@(posedge clk) disable iff (!checking)
      done && !done_q |-> pass == (signature == run_expected_q) && fail == !pass);

  a_result_at_end :
  assert property (@(posedge clk) disable iff (!checking)
      !lb_active && active_q |-> done != aborted);

  // cover points
  cov_lbist_grant :
  cover property (@(posedge clk) disable iff (!checking) granted);

  cov_lbist_refused_at_decision :
  cover property (@(posedge clk) disable iff (!checking)
      pending_q && !lb_pending && !lb_active && refused && !aborted);

  cov_lbist_abort_pending :
  cover property (@(posedge clk) disable iff (!checking)
      pending_q && !lb_pending && !lb_active && aborted && !aborted_q);

  cov_lbist_abort_running :
  cover property (@(posedge clk) disable iff (!checking) active_q && !lb_active && aborted);

  cov_lbist_completed_run :
  cover property (@(posedge clk) disable iff (!checking) done && !done_q);

  cov_lbist_cap_fault_in_run :
  cover property (@(posedge clk) disable iff (!checking) lb_active && seg_lbist_rd[FR_LB_CAP_FAULT]);

endmodule

bind fr_top fr_lbist_chk u_lbist_chk (
    .clk              (clk),
    .clk_rst_n        (clk_rst_n),
    .in_ready         (in_ready),
    .drop_advance     (u_host.drop_advance),
    .tap_wr_lbist     (upd_valid[FR_SEG_LBIST]),
    .tap_wr_lbist_data(upd_data[FR_SEG_LBIST_WR_W-1:0]),
    .seg_lbist_rd     (seg_lbist_rd),
    .lb_pending       (lb_pending),
    .lb_quiet         (lb_quiet),
    .lb_geo_ok        (lb_geo_ok),
    .lb_pattern_len   (lb_pattern_len),
    .lb_flush_len     (lb_flush_len),
    .lb_active        (lb_active),
    .lb_valid         (lb_valid),
    .lb_data          (lb_data),
    .lb_pop           (lb_pop),
    .out_valid        (out_valid),
    .out_data         (out_data),
    .out_sop          (out_sop),
    .out_eop          (out_eop)
);

// Update timing at the unit. FR_UPD_GAP cycles after a pulse, where the first
// read after an AXI UPDATE response samples the view, the segment shows the
// update's effect. Whether a start or a field write meets a pending start or a
// run may be decided in the pulse cycle or the one after, so both are recorded.
module fr_lbist_upd_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         tap_wr_lbist,
    input logic [113:0] tap_wr_lbist_data,
    input logic [175:0] seg_lbist_rd
);

  `include "fr_seg.vh"
  `include "fr_axi.vh"

  localparam FIELDS_W = FR_LB_EXPECTED_LSB + FR_LB_EXPECTED_W - FR_LB_PATTERNS_LSB;

  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && $time != 0) reset_seen <= 1'b1;
  end

  wire checking = rst_n && reset_seen;

  wire [FIELDS_W-1:0] fields_rd = seg_lbist_rd[FR_LB_PATTERNS_LSB+:FIELDS_W];
  wire [FIELDS_W-1:0] fields_wr = tap_wr_lbist_data[FR_LB_PATTERNS_LSB+:FIELDS_W];
  wire busy = seg_lbist_rd[FR_LB_BUSY];
  wire pending = seg_lbist_rd[FR_LB_PENDING];
  wire done = seg_lbist_rd[FR_LB_DONE];
  wire refused = seg_lbist_rd[FR_LB_REFUSED];
  wire aborted = seg_lbist_rd[FR_LB_ABORTED];
  wire engaged = busy || pending;
  wire write_abort = tap_wr_lbist_data[FR_LB_ABORT];
  wire write_start = tap_wr_lbist_data[FR_LB_START] && !write_abort;
  wire write_zero = (tap_wr_lbist_data[FR_LB_PATTERNS_LSB+:FR_LB_PATTERNS_W] == '0) ||
      (tap_wr_lbist_data[FR_LB_SEED_LSB+:FR_LB_SEED_W] == '0);

  logic [FR_UPD_GAP-1:0] update_age_q;
  logic start_q;
  logic abort_q;
  logic zero_q;
  logic changes_q;
  logic [FIELDS_W-1:0] fields_q;
  logic [FIELDS_W-1:0] old_fields_q;
  logic [1:0] engaged_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_age_q <= '0;
      start_q <= 1'b0;
      abort_q <= 1'b0;
      zero_q <= 1'b0;
      changes_q <= 1'b0;
      fields_q <= '0;
      old_fields_q <= '0;
      engaged_seen_q <= '0;
    end else begin
      update_age_q <= {update_age_q[FR_UPD_GAP-2:0], tap_wr_lbist};
      if (tap_wr_lbist) begin
        start_q <= write_start;
        abort_q <= write_abort;
        zero_q <= write_zero;
        changes_q <= fields_wr != fields_rd;
        fields_q <= fields_wr;
        old_fields_q <= fields_rd;
        engaged_seen_q <= {1'b0, engaged};
      end else if (update_age_q[0]) begin
        engaged_seen_q[1] <= engaged;
      end
    end
  end

  wire due = update_age_q[FR_UPD_GAP-1];
  wire plain_q = !start_q && !abort_q;
  wire was_idle = !(|engaged_seen_q);
  wire was_engaged = &engaged_seen_q;

  a_update_spacing :
  assert property (@(posedge clk) disable iff (!checking)
      tap_wr_lbist |=> !tap_wr_lbist [* FR_UPD_GAP - 1]);

  // An ABORT stores nothing, withdraws a pending start and clears REFUSED.
  a_abort_in_gap :
  assert property (@(posedge clk) disable iff (!checking)
      due && abort_q |-> !pending && !refused && fields_rd == old_fields_q);

  a_start_in_gap :
  assert property (@(posedge clk) disable iff (!checking) due && start_q |-> pending || busy || refused);

  a_start_refused_on_arrival :
  assert property (@(posedge clk) disable iff (!checking)
      due && start_q && (zero_q || was_engaged) |-> refused && fields_rd == old_fields_q);

  a_start_accepted :
  assert property (@(posedge clk) disable iff (!checking)
      due && start_q && !zero_q && was_idle |-> fields_rd == fields_q && !done && !aborted &&
      (pending || busy || refused));

  // A write-back of the values read is ignored. Any other field write is
  // stored while idle and refused while a start is pending or a run is going.
  a_plain_in_gap :
  assert property (@(posedge clk) disable iff (!checking)
      due && plain_q && !changes_q |-> fields_rd == old_fields_q);

  a_plain_idle :
  assert property (@(posedge clk) disable iff (!checking)
      due && plain_q && changes_q && was_idle |-> !refused && fields_rd == fields_q);

  a_plain_engaged :
  assert property (@(posedge clk) disable iff (!checking)
      due && plain_q && changes_q && was_engaged |-> refused && fields_rd == old_fields_q);

endmodule

bind fr_lbist fr_lbist_upd_chk u_upd_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_wr_lbist     (tap_wr_lbist),
    .tap_wr_lbist_data(tap_wr_lbist_data),
    .seg_lbist_rd     (seg_lbist_rd)
);
