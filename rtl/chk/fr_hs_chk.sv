// Four-phase rules of the handshake crossing
module fr_hs_chk #(
    parameter WIDTH = 8,
    parameter DELIVERY_EDGES = 4
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_valid,
    input logic             src_ready,
    input logic [WIDTH-1:0] src_data,
    input logic             dst_valid,
    input logic [WIDTH-1:0] dst_data,
    input logic             src_req_q,
    input logic             src_ack_sync,
    input logic [WIDTH-1:0] src_hold_q,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_req_sync,
    input logic             dst_ack_q,
    input logic             dst_valid_q
);

  // Checks on each side start after its first clock edge in reset, because the
  // state before it is arbitrary in simulation from random initial values.
  logic src_reset_seen;
  logic dst_reset_seen;

  initial begin
    src_reset_seen = 1'b0;
    dst_reset_seen = 1'b0;
  end

  always @(posedge src_clk) begin
    if (!src_rst_n) src_reset_seen <= 1'b1;
  end

  always @(posedge dst_clk) begin
    if (!dst_rst_n) dst_reset_seen <= 1'b1;
  end

  wire src_checking = src_rst_n && src_reset_seen;
  wire dst_checking = dst_rst_n && dst_reset_seen;

  // source side
  hold_stable :
  assert property (@(posedge src_clk) disable iff (!src_checking) src_req_q |=> !src_req_q || $stable(
      src_hold_q
  ));

  no_req_under_ack :
  assert property (@(posedge src_clk) disable iff (!src_checking)
      !src_req_q && src_ack_sync |=> !src_req_q);

  req_held_until_ack :
  assert property (@(posedge src_clk) disable iff (!src_checking)
      src_req_q && !src_ack_sync |=> src_req_q);

  // destination side
  valid_one_cycle :
  assert property (@(posedge dst_clk) disable iff (!dst_checking) dst_valid_q |=> !dst_valid_q);

  ack_follows_req :
  assert property (@(posedge dst_clk) disable iff (!dst_checking)
      !dst_ack_q && !dst_req_sync |=> !dst_ack_q);

  // Transfers: one update in flight, delivered once with its own data within
  // a bound. The reference restarts after a reset of either side, from the
  // first update offered once the destination is past its second edge and
  // the old handshake has been idle for three destination edges, because an
  // update cut by a reset may still arrive or be lost.
  wire              both_rst_n = src_rst_n && dst_rst_n;
  logic [      1:0] dst_edges_q;
  logic             following_q;
  logic             sent_toggle_q;
  logic             delivered_toggle_q;
  logic [WIDTH-1:0] sent_data_q;
  logic             posted_q;
  logic [      3:0] wait_edges_q;
  logic [      1:0] quiet_edges_q;

  wire              accept = src_valid && src_ready;
  wire              in_flight = sent_toggle_q ^ delivered_toggle_q;
  wire              dst_armed = dst_edges_q >= 2'd2;

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) dst_edges_q <= 2'd0;
    else if (dst_edges_q != 2'd3) dst_edges_q <= dst_edges_q + 2'd1;
  end

  always @(posedge dst_clk or negedge both_rst_n) begin
    if (!both_rst_n) quiet_edges_q <= 2'd0;
    else if (quiet_edges_q != 2'd3) begin
      if (!src_req_q && !dst_req_sync && !dst_ack_q) quiet_edges_q <= quiet_edges_q + 2'd1;
      else quiet_edges_q <= 2'd0;
    end
  end

  always @(posedge src_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      following_q   <= 1'b0;
      sent_toggle_q <= 1'b0;
      posted_q      <= 1'b0;
    end else begin
      posted_q <= in_flight;
      if (accept) begin
        following_q   <= dst_armed && quiet_edges_q == 2'd3 && (following_q || !in_flight);
        sent_toggle_q <= !sent_toggle_q;
        sent_data_q   <= src_data;
        posted_q      <= 1'b0;
      end
    end
  end

  always @(posedge dst_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      delivered_toggle_q <= 1'b0;
      wait_edges_q       <= 4'd0;
    end else begin
      if (dst_valid) delivered_toggle_q <= !delivered_toggle_q;
      if (!in_flight || dst_valid || !posted_q) wait_edges_q <= 4'd0;
      else if (wait_edges_q != 4'hf) wait_edges_q <= wait_edges_q + 4'd1;
    end
  end

  one_in_flight :
  assert property (@(posedge src_clk) disable iff (!src_checking || !dst_checking || !following_q)
      accept |-> !in_flight);

  delivered_once_in_order :
  assert property (@(posedge dst_clk) disable iff (!src_checking || !dst_checking || !following_q)
      dst_valid |-> in_flight && dst_data == sent_data_q);

  delivered_within_bound :
  assert property (@(posedge dst_clk) disable iff (!src_checking || !dst_checking || !following_q)
      wait_edges_q <= DELIVERY_EDGES);

endmodule

bind fr_hs fr_hs_chk #(.WIDTH(WIDTH)) u_chk (.*);
