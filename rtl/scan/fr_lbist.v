// Logic BIST source and signature. A START from the LBIST segment waits as
// pending until the host reports a quiet point, where the run is granted or
// refused. A granted run hands the head K + 2 back-to-back packets whose
// payload comes from a 64-bit PRPG, and a MISR takes every payload word that
// the tail returns until the trailer of the last packet sent has come back.
module fr_lbist (
    clk,
    rst_n,
    tap_wr_lbist,
    tap_wr_lbist_data,
    seg_lbist_rd,
    lb_pending,
    lb_quiet,
    lb_geo_ok,
    lb_pattern_len,
    lb_flush_len,
    lb_active,
    lb_valid,
    lb_data,
    lb_pop,
    ret_valid,
    ret_data,
    ret_sop,
    ret_eop,
    cap_fault,
    lbist_busy,
    lbist_fail
);

  `include "fr_pkt.vh"
  `include "fr_seg.vh"
  `include "fr_lbist.vh"

  input wire clk;
  input wire rst_n;

  // segment network
  input wire tap_wr_lbist;
  input wire [FR_SEG_LBIST_WR_W-1:0] tap_wr_lbist_data;
  output wire [FR_SEG_LBIST_W-1:0] seg_lbist_rd;

  // host head
  output wire lb_pending;
  input wire lb_quiet;
  input wire lb_geo_ok;
  input wire [FR_HDR_LEN_W-1:0] lb_pattern_len;
  input wire [FR_HDR_LEN_W-1:0] lb_flush_len;
  output wire lb_active;
  output wire lb_valid;
  output wire [FR_WORD_W-1:0] lb_data;
  input wire lb_pop;

  // words leaving on the pads
  input wire ret_valid;
  input wire [FR_WORD_W-1:0] ret_data;
  input wire ret_sop;
  input wire ret_eop;

  input wire cap_fault;

  // status
  output wire lbist_busy;
  output wire lbist_fail;

  localparam FIELDS_W = FR_LB_EXPECTED_LSB + FR_LB_EXPECTED_W - FR_LB_PATTERNS_LSB;
  localparam HALF_W = FR_PRPG_W / 2;

  // Every packet in flight but the one being sent keeps at least its trailer
  // in a register of the head, the ring or the tail, so fewer than 128 packets
  // can be out even on a ring of 32 nodes.
  localparam OUT_W = 7;

  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PHASE_IDLE = 2'd0;
  localparam [PHASE_W-1:0] PHASE_HEADER = 2'd1;
  localparam [PHASE_W-1:0] PHASE_PAYLOAD = 2'd2;
  localparam [PHASE_W-1:0] PHASE_TRAILER = 2'd3;

  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_FIRST = 2'd0;
  localparam [KIND_W-1:0] KIND_NEXT = 2'd1;
  localparam [KIND_W-1:0] KIND_UNLOAD = 2'd2;
  localparam [KIND_W-1:0] KIND_FLUSH = 2'd3;

  // segment fields
  reg [FR_LB_PATTERNS_W-1:0] patterns_q;
  reg [FR_LB_SEED_W-1:0] seed_q;
  reg [FR_LB_EXPECTED_W-1:0] expected_q;
  wire [FIELDS_W-1:0] fields_rd;
  wire [FIELDS_W-1:0] fields_wr;

  // segment status
  reg busy_q;
  reg pending_q;
  reg done_q;
  reg pass_q;
  wire fail;
  reg refused_q;
  reg aborted_q;
  reg cap_fault_q;
  reg [FR_LB_COMPLETED_W-1:0] completed_q;
  reg [FR_MISR_W-1:0] misr_q;

  // update decode
  reg wr_q;
  reg wr_start_q;
  reg wr_abort_q;
  reg wr_zero_arg_q;
  reg wr_changes_q;
  wire wr_start;
  wire wr_abort;
  wire wr_plain;
  wire engaged;
  wire start_accept;
  wire start_refuse;
  wire fields_accept;
  wire fields_refuse;
  wire abort_pending;
  wire abort_running;

  // register loads
  wire fields_load;

  // decision and run end
  wire decide;
  wire grant;
  wire decide_refuse;
  wire run_end;
  reg abort_q;
  wire stop;

  // generator
  reg [PHASE_W-1:0] phase_q;
  reg [KIND_W-1:0] kind_q;
  wire [FR_LB_PATTERNS_W-1:0] patterns_sent;
  reg [FR_HDR_LEN_W-1:0] count_q;
  reg [FR_PRPG_W-1:0] prpg_q;
  wire sel_header;
  wire sel_payload;
  reg [PHASE_W-1:0] phase_next;
  wire take;
  wire take_header;
  wire take_payload;
  wire take_trailer;
  wire last_packet;
  wire [FR_HDR_LEN_W-1:0] header_len;
  wire [FR_HDR_FLAGS_W-1:0] header_flags;
  wire [FR_HDR_OP_W-1:0] header_op;
  wire [FR_WORD_W-1:0] header_word;
  wire [HALF_W-1:0] prpg_new;

  // returned words
  reg [OUT_W-1:0] outstanding_q;
  wire ret_payload;
  wire ret_trailer;
  wire completed_step;
  wire [FR_MISR_W-1:0] misr_next;

  genvar t;

  // update decode
  // The update bus holds tap_wr_lbist_data for FR_UPD_GAP (4) cycles from
  // its pulse, so we decode an update one cycle after it arrives. That keeps
  // the wide compares off the load enables.
  assign fields_rd = {expected_q, seed_q, patterns_q};
  assign fields_wr = tap_wr_lbist_data[FR_LB_PATTERNS_LSB+:FIELDS_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q          <= 1'b0;
      wr_start_q    <= 1'b0;
      wr_abort_q    <= 1'b0;
      wr_zero_arg_q <= 1'b0;
      wr_changes_q  <= 1'b0;
    end else begin
      wr_q <= tap_wr_lbist;
      wr_start_q <= tap_wr_lbist_data[FR_LB_START];
      wr_abort_q <= tap_wr_lbist_data[FR_LB_ABORT];
      wr_zero_arg_q <= (tap_wr_lbist_data[FR_LB_PATTERNS_LSB+:FR_LB_PATTERNS_W] == 0) ||
          (tap_wr_lbist_data[FR_LB_SEED_LSB+:FR_LB_SEED_W] == 0);
      wr_changes_q <= (fields_wr != fields_rd);
    end
  end

  assign wr_start = wr_q && wr_start_q && !wr_abort_q;
  assign wr_abort = wr_q && wr_abort_q;
  assign wr_plain = wr_q && !wr_start_q && !wr_abort_q;
  assign engaged = busy_q || pending_q;

  // ABORT wins over START in one update and stores nothing.
  assign start_accept = wr_start && !engaged && !wr_zero_arg_q;
  assign start_refuse = wr_start && (engaged || wr_zero_arg_q);
  assign fields_accept = wr_plain && !engaged && wr_changes_q;
  assign fields_refuse = wr_plain && engaged && wr_changes_q;
  assign abort_pending = wr_abort && pending_q;
  assign abort_running = wr_abort && busy_q;

  // An ABORT in the decision cycle withdraws the start, so no run begins.
  assign decide = pending_q && lb_quiet && !abort_pending;
  assign grant = decide && lb_geo_ok;
  assign decide_refuse = decide && !lb_geo_ok;

  // An idle write without an action bit loads even when it changes nothing,
  // which is invisible.
  assign fields_load = start_accept || (wr_plain && !engaged);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      patterns_q <= {FR_LB_PATTERNS_W{1'b0}};
      seed_q     <= {FR_LB_SEED_W{1'b0}};
      expected_q <= {FR_LB_EXPECTED_W{1'b0}};
    end else if (fields_load) begin
      patterns_q <= tap_wr_lbist_data[FR_LB_PATTERNS_LSB+:FR_LB_PATTERNS_W];
      seed_q     <= tap_wr_lbist_data[FR_LB_SEED_LSB+:FR_LB_SEED_W];
      expected_q <= tap_wr_lbist_data[FR_LB_EXPECTED_LSB+:FR_LB_EXPECTED_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending_q <= 1'b0;
    else if (start_accept) pending_q <= 1'b1;
    else if (abort_pending || decide) pending_q <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_q <= 1'b0;
    else if (grant) busy_q <= 1'b1;
    else if (run_end) busy_q <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) refused_q <= 1'b0;
    else if (start_refuse || fields_refuse || decide_refuse) refused_q <= 1'b1;
    else if (start_accept || fields_accept || wr_abort) refused_q <= 1'b0;
  end

  // run result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q    <= 1'b0;
      pass_q    <= 1'b0;
      aborted_q <= 1'b0;
    end else if (start_accept) begin
      done_q    <= 1'b0;
      pass_q    <= 1'b0;
      aborted_q <= 1'b0;
    end else if (abort_pending) begin
      aborted_q <= 1'b1;
    end else if (run_end) begin
      if (stop) begin
        aborted_q <= 1'b1;
      end else begin
        done_q <= 1'b1;
        pass_q <= (misr_q == expected_q);
      end
    end
  end

  assign fail = done_q && !pass_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_q <= 1'b0;
    else if (grant) abort_q <= 1'b0;
    else if (abort_running) abort_q <= 1'b1;
  end

  assign stop = abort_q || abort_running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cap_fault_q <= 1'b0;
    else if (start_accept) cap_fault_q <= 1'b0;
    else if (busy_q && cap_fault) cap_fault_q <= 1'b1;
  end

  // generator
  assign take = lb_pop && lb_valid;
  assign take_header = take && (phase_q == PHASE_HEADER);
  assign take_payload = take && (phase_q == PHASE_PAYLOAD);
  assign take_trailer = take && (phase_q == PHASE_TRAILER);
  assign last_packet = (kind_q == KIND_FLUSH);
  // The lengths are read live. No CONFIG enters and no host update is applied
  // during a run, so they keep the values they had at the grant.
  assign header_len = last_packet ? lb_flush_len : lb_pattern_len;

  always @(*) begin
    phase_next = phase_q;
    case (phase_q)
      PHASE_HEADER: begin
        if (take_header) phase_next = (header_len == 0) ? PHASE_TRAILER : PHASE_PAYLOAD;
        else if (stop) phase_next = PHASE_IDLE;
      end
      PHASE_PAYLOAD: begin
        if (take_payload && (count_q == 1)) phase_next = PHASE_TRAILER;
      end
      PHASE_TRAILER: begin
        if (take_trailer) phase_next = (stop || last_packet) ? PHASE_IDLE : PHASE_HEADER;
      end
      default: phase_next = PHASE_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_q <= PHASE_IDLE;
    else if (grant) phase_q <= PHASE_HEADER;
    else phase_q <= phase_next;
  end

  // While PATTERN 1 to K are being sent, every trailer that returns is one of
  // them and is counted in COMPLETED, so COMPLETED plus the packets out is the
  // number sent.
  assign patterns_sent = completed_q + {{(FR_LB_PATTERNS_W - OUT_W) {1'b0}}, outstanding_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) kind_q <= KIND_FIRST;
    else if (grant) kind_q <= KIND_FIRST;
    else if (take_trailer) begin
      case (kind_q)
        KIND_FIRST, KIND_NEXT: kind_q <= (patterns_sent == patterns_q) ? KIND_UNLOAD : KIND_NEXT;
        default: kind_q <= KIND_FLUSH;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= {FR_HDR_LEN_W{1'b0}};
    else if (take_header) count_q <= header_len;
    else count_q <= count_q - {{(FR_HDR_LEN_W - 1) {1'b0}}, take_payload};
  end

  // PRPG, one word per payload word. Every tap lies below bit 32, so each new
  // bit is the XOR of the tapped bits of a 32-bit window of the state.
  generate
    for (t = 0; t < HALF_W; t = t + 1) begin : g_prpg
      assign prpg_new[t] = ^(prpg_q[t+:HALF_W] & FR_PRPG_TAPS[HALF_W-1:0]);
    end
  endgenerate

  // The PRPG has no reset. It follows SEED while no run is going, so it holds
  // SEED at the grant, and lb_data shows it only in the payload phase.
  always @(posedge clk) begin
    if (!busy_q) prpg_q <= seed_q;
    else if (take_payload) prpg_q <= {prpg_new, prpg_q[FR_PRPG_W-1:HALF_W]};
  end

  // generated word
  assign header_op = last_packet ? FR_OP_FLUSH : FR_OP_PATTERN;
  assign header_flags = (kind_q == KIND_FIRST) ? FR_LB_FLAGS_FIRST :
      (kind_q == KIND_NEXT) ? FR_LB_FLAGS_NEXT : (kind_q == KIND_UNLOAD) ? FR_LB_FLAGS_UNLOAD :
      {FR_HDR_FLAGS_W{1'b0}};
  assign header_word = {header_op, header_flags, header_len, {FR_HDR_CRC_W{1'b0}}};

  // word selects, decoded once for all 32 bits
  assign sel_header = (phase_q == PHASE_HEADER);
  assign sel_payload = (phase_q == PHASE_PAYLOAD);

  assign lb_valid = (phase_q != PHASE_IDLE);
  assign lb_data = ({FR_WORD_W{sel_header}} & header_word) |
      ({FR_WORD_W{sel_payload}} & prpg_q[HALF_W-1:0]);

  // returned words
  assign ret_payload = busy_q && ret_valid && !ret_sop && !ret_eop;
  assign ret_trailer = busy_q && ret_valid && ret_eop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding_q <= {OUT_W{1'b0}};
    else if (take_header && !ret_trailer) outstanding_q <= outstanding_q + 1'b1;
    else if (ret_trailer && !take_header) outstanding_q <= outstanding_q - 1'b1;
  end

  // The run ends once the generator will start no more packets and the last
  // trailer sent is on the pads in this cycle, or none is out at all.
  assign run_end = busy_q && (phase_next == PHASE_IDLE) &&
      ((outstanding_q == 0) || ((outstanding_q == 1) && ret_trailer));

  assign misr_next = {misr_q[FR_MISR_W-2:0], 1'b0} ^
      (misr_q[FR_MISR_W-1] ? FR_MISR_POLY : {FR_MISR_W{1'b0}}) ^ ret_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) misr_q <= {FR_MISR_W{1'b0}};
    else if (start_accept) misr_q <= {FR_MISR_W{1'b0}};
    else if (ret_payload) misr_q <= misr_next;
  end

  // Only the returned trailers of PATTERN 1 to K count, which come first.
  assign completed_step = ret_trailer && (completed_q != patterns_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) completed_q <= {FR_LB_COMPLETED_W{1'b0}};
    else if (start_accept) completed_q <= {FR_LB_COMPLETED_W{1'b0}};
    else completed_q <= completed_q + {{(FR_LB_COMPLETED_W - 1) {1'b0}}, completed_step};
  end

  // outputs
  assign lb_pending = pending_q;
  assign lb_active = busy_q;
  assign lbist_busy = busy_q;
  assign lbist_fail = fail;

  assign seg_lbist_rd[FR_LB_START] = 1'b0;
  assign seg_lbist_rd[FR_LB_ABORT] = 1'b0;
  assign seg_lbist_rd[FR_LB_PATTERNS_LSB+:FIELDS_W] = fields_rd;
  assign seg_lbist_rd[FR_LB_BUSY] = busy_q;
  assign seg_lbist_rd[FR_LB_PENDING] = pending_q;
  assign seg_lbist_rd[FR_LB_DONE] = done_q;
  assign seg_lbist_rd[FR_LB_PASS] = pass_q;
  assign seg_lbist_rd[FR_LB_FAIL] = fail;
  assign seg_lbist_rd[FR_LB_REFUSED] = refused_q;
  assign seg_lbist_rd[FR_LB_ABORTED] = aborted_q;
  assign seg_lbist_rd[FR_LB_CAP_FAULT] = cap_fault_q;
  assign seg_lbist_rd[FR_LB_COMPLETED_LSB+:FR_LB_COMPLETED_W] = completed_q;
  assign seg_lbist_rd[FR_LB_SIGNATURE_LSB+:FR_LB_SIGNATURE_W] = misr_q;
  assign seg_lbist_rd[FR_SEG_LBIST_W-1:FR_LB_SIGNATURE_LSB+FR_LB_SIGNATURE_W] = {
    (FR_SEG_LBIST_W - FR_LB_SIGNATURE_LSB - FR_LB_SIGNATURE_W) {1'b0}
  };

endmodule
