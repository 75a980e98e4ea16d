// Bound checks for the packet bus head and tail
module fr_host_chk (
    input logic clk,
    input logic rst_n,
    input logic in_ready,
    input logic out_valid,
    input logic rh_valid,
    input logic rh_sop,
    input logic rh_eop,
    input logic rh_commit,
    input logic cap_start,
    input logic cap_done,
    input logic host_quiet,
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
    input logic [2:0] fifo_count_q,
    input logic in_word_valid_q,
    input logic fifo_pop,
    input logic [5:0] inflight_count_q,
    input logic trailer_emit,
    input logic trailer_out,
    input logic [2:0] tail_queue_count,
    input logic [1:0] tail_queue_pushes
);

  `include "fr_pkt.vh"
  `include "fr_seg.vh"

  localparam int SPACING = FR_SHIFT_SPACING;
  localparam int CAUSES = FR_DROP_CAUSES;
  localparam logic [2:0] IN_DEPTH = 3'd4;
  localparam logic [5:0] INFLIGHT_DEPTH = 6'd32;
  localparam logic [3:0] QUEUE_DEPTH = 4'd4;
  localparam logic [3:0] LAST_STATE = 4'd9;

  // The flops are random until the first reset, so checking starts there.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  always @(negedge rst_n) reset_seen_q <= 1'b1;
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

  // pads in reset, sampled once the reset has been low for a whole cycle
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n [* 2] |-> !in_ready && !out_valid);

  // paced frames, each word position of a frame on its own
  genvar w;
  generate
    for (w = 0; w < 4; w = w + 1) begin : g_pace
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

  a_quiet_no_traffic :
  assert property (@(posedge clk) disable iff (!checking) host_quiet |-> !rh_valid && !hold_armed_q);

  // segment read view
  a_seg_view :
  assert property (@(posedge clk) disable iff (!checking)
      seg_host_rd[FR_HOST_HOLD] == hold_armed_q &&
      seg_host_rd[FR_HOST_DROP_LSB-1:0] == '0 && seg_host_rd[63:FR_HOST_HOLD+1] == '0);

  // queues
  a_state_legal :
  assert property (@(posedge clk) disable iff (!checking) state_q <= LAST_STATE);

  a_in_fifo_bound :
  assert property (@(posedge clk) disable iff (!checking) fifo_count_q <= IN_DEPTH);

  a_in_fifo_pop_nonempty :
  assert property (@(posedge clk) disable iff (!checking) fifo_pop |-> fifo_count_q != 3'd0);

  a_in_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!checking)
      in_word_valid_q && (fifo_count_q == IN_DEPTH) |-> fifo_pop);

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!checking)
      trailer_emit && !trailer_out |-> inflight_count_q < INFLIGHT_DEPTH);

  a_inflight_pop_nonempty :
  assert property (@(posedge clk) disable iff (!checking) trailer_out |-> inflight_count_q != 6'd0);

  a_tail_queue_bound :
  assert property (@(posedge clk) disable iff (!checking)
      {1'b0, tail_queue_count} + {2'b00, tail_queue_pushes} <= QUEUE_DEPTH + {3'b000, (tail_queue_count != 3'd0)});

endmodule

bind fr_host fr_host_chk u_chk (
    .*,
    .clear_action     (u_status.host_action_q[FR_HOST_CLEAR_COUNTERS]),
    .host_apply       (u_status.host_apply),
    .inflight_count_q (u_status.inflight_count_q),
    .pack_emit        (u_pack.pack_emit),
    .frame_word       (u_pack.frame_word_q),
    .fifo_count_q     (u_in.fifo_count_q),
    .in_word_valid_q  (u_in.in_word_valid_q),
    .fifo_pop         (u_in.queue_pop),
    .tail_queue_count (u_tail.queue_count_q),
    .tail_queue_pushes(u_tail.queue_pushes)
);
