// Host drop counters, host segment updates and the count of packets in flight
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
    trailer_emit,
    trailer_out,
    inflight_empty,
    unconfigured,
    resync,
    hold_armed,
    seg_host_rd
);

  `include "fr_pkt.vh"
  `include "fr_seg.vh"

  parameter NUM_NODES = 16;

  // Trailers are at least two cycles apart and leave the tail NUM_NODES + 2
  // cycles after the head sends them.
  localparam INFLIGHT_W = $clog2(NUM_NODES + 4);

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

  // packets in flight
  input wire trailer_emit;
  input wire trailer_out;
  output wire inflight_empty;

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

  // segment updates, a later one replacing a waiting one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_pending_q <= 1'b0;
      host_action_q  <= {FR_SEG_HOST_WR_W{1'b0}};
    end else if (tap_wr_host && (tap_wr_host_data != {FR_SEG_HOST_WR_W{1'b0}})) begin
      host_pending_q <= 1'b1;
      host_action_q  <= tap_wr_host_data;
    end else if (host_apply) begin
      host_pending_q <= 1'b0;
    end
  end

  // segment read view
  reg [FR_SEG_HOST_W-1:0] seg_read;
  always @(*) begin
    seg_read = {FR_SEG_HOST_W{1'b0}};
    for (k = 0; k < FR_DROP_CAUSES; k = k + 1) begin
      seg_read[FR_HOST_DROP_LSB+FR_HOST_DROP_W*k+:FR_HOST_DROP_W] = drop_count_q[k];
    end
    seg_read[FR_HOST_PENDING] = host_pending_q;
    seg_read[FR_HOST_UNCONFIGURED] = unconfigured;
    seg_read[FR_HOST_RESYNC] = resync;
    seg_read[FR_HOST_HOLD] = hold_armed;
  end

  assign host_pending = host_pending_q;
  assign host_force_unconfigured = host_apply && host_action_q[FR_HOST_FORCE_UNCONFIGURED];
  assign inflight_empty = (inflight_count_q == {INFLIGHT_W{1'b0}});
  assign seg_host_rd = seg_read;

endmodule
