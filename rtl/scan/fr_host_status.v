// Host drop counters, host segment updates, packets and ring words in flight
// and the PKT_OUT credit
module fr_host_status (
    clk,
    rst_n,
    drop,
    clear_counters,
    drop_advance,
    tap_wr_host,
    tap_wr_host_data,
    host_quiet,
    host_pending,
    host_force_unconfigured,
    host_source,
    host_keep,
    host_source_cut,
    trailer_emit,
    trailer_out,
    inflight_empty,
    ring_sent,
    ring_back,
    out_sent,
    tail_held,
    pk_out_free,
    credit_ok,
    credit_wait,
    unconfigured,
    resync,
    hold_armed,
    seg_host_rd
);

  `include "fr_pkt.vh"
  `include "fr_seg.vh"
  `include "fr_axi.vh"

  parameter NUM_NODES = 16;

  // Trailers are at least two cycles apart and leave the tail NUM_NODES + 2
  // cycles after the head sends them.
  localparam INFLIGHT_W = $clog2(NUM_NODES + 4);
  // Each ring stage holds one word.
  localparam RING_W = $clog2(NUM_NODES + 2);
  localparam NEED_W = FR_AXI_RET_W + 1;
  localparam [NEED_W-1:0] CREDIT_MARGIN = 2;

  input wire clk;
  input wire rst_n;

  // drop events
  input wire [FR_DROP_CAUSES-1:0] drop;
  input wire clear_counters;
  output wire drop_advance;

  // segment updates
  input wire tap_wr_host;
  input wire [FR_SEG_HOST_WR_W-1:0] tap_wr_host_data;
  input wire host_quiet;
  output wire host_pending;
  output wire host_force_unconfigured;
  output wire host_source;
  output wire host_keep;
  output wire host_source_cut;

  // packets in flight
  input wire trailer_emit;
  input wire trailer_out;
  output wire inflight_empty;

  // PKT_OUT credit
  input wire ring_sent;
  input wire ring_back;
  input wire out_sent;
  input wire [1:0] tail_held;
  input wire [FR_AXI_RET_W-1:0] pk_out_free;
  output wire credit_ok;
  input wire credit_wait;

  // read view
  input wire unconfigured;
  input wire resync;
  input wire hold_armed;
  output wire [FR_SEG_HOST_W-1:0] seg_host_rd;

  integer i;
  integer j;
  integer k;

  reg host_pending_q;
  reg [FR_SEG_HOST_WR_W-1:0] host_action_q;
  reg host_source_written_q;
  reg host_keep_written_q;
  reg host_source_q;
  reg host_keep_q;
  reg host_source_cut_q;
  reg [FR_DROP_CTR_W-1:0] drop_count_q[0:FR_DROP_CAUSES-1];
  reg [INFLIGHT_W-1:0] inflight_count_q;

  wire host_apply = host_pending_q && host_quiet;
  wire clear_any = clear_counters || (host_apply && host_action_q[FR_HOST_CLEAR_COUNTERS]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_count_q <= {INFLIGHT_W{1'b0}};
    end else begin
      inflight_count_q <= inflight_count_q + {{(INFLIGHT_W - 1) {1'b0}}, trailer_emit} -
          {{(INFLIGHT_W - 1) {1'b0}}, trailer_out};
    end
  end

  // drop counters
  reg [FR_DROP_CAUSES-1:0] drop_open;
  always @(*) begin
    for (j = 0; j < FR_DROP_CAUSES; j = j + 1) begin
      drop_open[j] = (drop_count_q[j] != {FR_DROP_CTR_W{1'b1}});
    end
  end

  assign drop_advance = |(drop & drop_open);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < FR_DROP_CAUSES; i = i + 1) drop_count_q[i] <= {FR_DROP_CTR_W{1'b0}};
    end else if (clear_any) begin
      for (i = 0; i < FR_DROP_CAUSES; i = i + 1) drop_count_q[i] <= {FR_DROP_CTR_W{1'b0}};
    end else begin
      for (i = 0; i < FR_DROP_CAUSES; i = i + 1) begin
        if (drop[i] && drop_open[i]) begin
          drop_count_q[i] <= drop_count_q[i] + 1'b1;
        end
      end
    end
  end

  // Segment updates, a later one replacing a waiting one. SOURCE and KEEP
  // read back as last written, so an update without an action bit that
  // writes them back unchanged is ignored and leaves a waiting change alone.
  wire host_actions = tap_wr_host_data[FR_HOST_CLEAR_COUNTERS] ||
      tap_wr_host_data[FR_HOST_FORCE_UNCONFIGURED];
  wire host_fields_new = (tap_wr_host_data[FR_HOST_SOURCE] != host_source_written_q) ||
      (tap_wr_host_data[FR_HOST_KEEP] != host_keep_written_q);
  wire host_write = tap_wr_host && (host_actions || host_fields_new);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_pending_q <= 1'b0;
      host_action_q <= {FR_SEG_HOST_WR_W{1'b0}};
      host_source_written_q <= 1'b0;
      host_keep_written_q <= 1'b0;
    end else if (host_write) begin
      host_pending_q <= 1'b1;
      host_action_q <= tap_wr_host_data;
      host_source_written_q <= tap_wr_host_data[FR_HOST_SOURCE];
      host_keep_written_q <= tap_wr_host_data[FR_HOST_KEEP];
    end else if (host_apply) begin
      host_pending_q <= 1'b0;
    end
  end

  // SOURCE and KEEP in effect, and the cut of a PKT_IN burst when the source
  // leaves the queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_source_q <= 1'b0;
      host_keep_q <= 1'b0;
      host_source_cut_q <= 1'b0;
    end else begin
      if (host_apply) begin
        host_source_q <= host_action_q[FR_HOST_SOURCE];
        host_keep_q   <= host_action_q[FR_HOST_KEEP];
      end
      host_source_cut_q <= host_apply && host_source_q && !host_action_q[FR_HOST_SOURCE];
    end
  end

  // Ring words in flight: sent on the ring head and not yet back at the tail.
  reg [RING_W-1:0] ring_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_count_q <= {RING_W{1'b0}};
    end else begin
      ring_count_q <= ring_count_q + {{(RING_W - 1) {1'b0}}, ring_sent} -
          {{(RING_W - 1) {1'b0}}, ring_back};
    end
  end

  // The credit flop is set a cycle ahead from flops only, so the need holds
  // the word that the head may send in this cycle and the one in the next
  // (CREDIT_MARGIN). A ring word returns at most one word on the pads, and the
  // tail holds at most its output word, a skid word and a part-packed word.
  // pk_out_free can lag the queue by a cycle, so it may miss the writes of this
  // cycle and the last. The output word is counted once more, which keeps the
  // free count less the last write above every word owed, whatever the lag.
  reg out_sent_last_q;
  reg credit_ok_q;

  wire [NEED_W-1:0] credit_need = {{(NEED_W - RING_W) {1'b0}}, ring_count_q} +
      {{(NEED_W - 1) {1'b0}}, ring_sent} + {{(NEED_W - 2) {1'b0}}, out_sent, out_sent} +
      {{(NEED_W - 1) {1'b0}}, out_sent_last_q} + {{(NEED_W - 2) {1'b0}}, tail_held} + CREDIT_MARGIN;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sent_last_q <= 1'b0;
      credit_ok_q <= 1'b0;
    end else begin
      out_sent_last_q <= out_sent;
      credit_ok_q <= ({1'b0, pk_out_free} >= credit_need);
    end
  end

  // segment read view
  reg [FR_SEG_HOST_W-1:0] seg_read;
  always @(*) begin
    seg_read = {FR_SEG_HOST_W{1'b0}};
    seg_read[FR_HOST_SOURCE] = host_source_written_q;
    seg_read[FR_HOST_KEEP] = host_keep_written_q;
    for (k = 0; k < FR_DROP_CAUSES; k = k + 1) begin
      seg_read[FR_HOST_DROP_LSB+FR_HOST_DROP_W*k+:FR_HOST_DROP_W] = drop_count_q[k];
    end
    seg_read[FR_HOST_PENDING] = host_pending_q;
    seg_read[FR_HOST_UNCONFIGURED] = unconfigured;
    seg_read[FR_HOST_RESYNC] = resync;
    seg_read[FR_HOST_HOLD] = hold_armed;
    seg_read[FR_HOST_SOURCE_ACTIVE] = host_source_q;
    seg_read[FR_HOST_KEEP_ACTIVE] = host_keep_q;
    seg_read[FR_HOST_CREDIT_WAIT] = credit_wait;
  end

  assign host_pending = host_pending_q;
  assign host_force_unconfigured = host_apply && host_action_q[FR_HOST_FORCE_UNCONFIGURED];
  assign host_source = host_source_q;
  assign host_keep = host_keep_q;
  assign host_source_cut = host_source_cut_q;
  assign inflight_empty = (inflight_count_q == {INFLIGHT_W{1'b0}});
  assign credit_ok = credit_ok_q;
  assign seg_host_rd = seg_read;

endmodule
