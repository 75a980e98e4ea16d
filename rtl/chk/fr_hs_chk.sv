// Four-phase rules and transfers of the handshake crossing
module fr_hs_chk #(
    parameter WIDTH = 8,
    parameter DELIVERY_EDGES = 3,
    parameter RELEASE_EDGES = 2,
    parameter FIRST_TAKE_EDGE = 5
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
    input logic             dst_hs_rst_n,
    input logic             dst_req_sync,
    input logic             dst_ack_q,
    input logic             dst_valid_q
);

  // Checks start once each side has had a clock edge in reset, because the
  // state before it is arbitrary in simulation from random initial values.
  // Edges at time zero do not count. They come from initial values settling,
  // and a reset net that starts low leaves the flops behind it unreset until
  // a real clock edge.
  logic src_reset_seen;
  logic dst_reset_seen;

  initial begin
    src_reset_seen = 1'b0;
    dst_reset_seen = 1'b0;
  end

  always @(posedge src_clk) begin
    if (!src_rst_n && $time != 0) src_reset_seen <= 1'b1;
  end

  always @(posedge dst_clk) begin
    if (!dst_rst_n && $time != 0) dst_reset_seen <= 1'b1;
  end

  wire both_rst_n = src_rst_n && dst_rst_n;
  wire both_seen = src_reset_seen && dst_reset_seen;
  wire checking = both_rst_n && both_seen;

  // resets of either side, counted
  integer reset_count;

  initial reset_count = 0;

  always @(negedge src_rst_n or negedge dst_rst_n) begin
    reset_count <= reset_count + 1;
  end

  // nothing taken or given in reset
  ready_low_in_reset :
  assert property (@(posedge src_clk) disable iff (!both_seen) !both_rst_n |-> !src_ready);

  valid_low_in_reset :
  assert property (@(posedge dst_clk) disable iff (!both_seen) !both_rst_n |-> !dst_valid);

  // source side
  hold_stable :
  assert property (@(posedge src_clk) disable iff (!checking) src_req_q |=> !src_req_q || $stable(
      src_hold_q
  ));

  no_req_under_ack :
  assert property (@(posedge src_clk) disable iff (!checking)
      !src_req_q && src_ack_sync |=> !src_req_q);

  // A reset pulse that falls between two edges also drops the request.
  req_held_until_ack :
  assert property (@(posedge src_clk) disable iff (!checking)
      src_req_q && !src_ack_sync |=> src_req_q || reset_count != $past(
      reset_count
  ));

  // destination side
  valid_one_cycle :
  assert property (@(posedge dst_clk) disable iff (!checking) dst_valid_q |=> !dst_valid_q);

  ack_follows_req :
  assert property (@(posedge dst_clk) disable iff (!checking)
      !dst_ack_q && !dst_req_sync |=> !dst_ack_q);

  // Transfers. An update is fresh from its accept until the next delivery,
  // and owed while fresh with no reset of either side since its accept.
  integer             sent_count;
  integer             delivered_mark;
  integer             accept_reset_count;
  integer             wait_count;
  integer             wait_edges;
  integer             settled_wait_edges;
  integer             src_edges;
  logic   [WIDTH-1:0] sent_data;

  initial begin
    sent_count         = 0;
    delivered_mark     = 0;
    accept_reset_count = 0;
    wait_count         = 0;
    wait_edges         = 0;
    settled_wait_edges = 0;
    src_edges          = 0;
  end

  wire accept = src_valid && src_ready;
  wire fresh = sent_count != delivered_mark;
  wire owed = fresh && accept_reset_count == reset_count && both_rst_n;

  // An accept in reset is not a transfer. One can only be seen before the
  // first clock edge of a reset that was already low at time zero, and
  // ready_low_in_reset catches it once the checks start.
  always @(posedge src_clk) begin
    if (accept && both_rst_n) begin
      sent_count         <= sent_count + 1;
      sent_data          <= src_data;
      accept_reset_count <= reset_count;
    end
  end

  // source edges since both resets ended
  always @(posedge src_clk or negedge src_rst_n or negedge dst_rst_n) begin
    if (!src_rst_n || !dst_rst_n) src_edges <= 0;
    else if (src_edges < 7) src_edges <= src_edges + 1;
  end

  // Destination edges that an owed update has waited, all of them and those
  // on which the destination half was out of reset.
  always @(posedge dst_clk) begin
    if (dst_valid) delivered_mark <= sent_count;
    if (!owed || dst_valid) begin
      wait_count         <= sent_count;
      wait_edges         <= 0;
      settled_wait_edges <= 0;
    end else if (wait_count != sent_count) begin
      wait_count         <= sent_count;
      wait_edges         <= 1;
      settled_wait_edges <= dst_hs_rst_n ? 1 : 0;
    end else begin
      wait_edges <= wait_edges + 1;
      if (dst_hs_rst_n) settled_wait_edges <= settled_wait_edges + 1;
    end
  end

  one_in_flight :
  assert property (@(posedge src_clk) disable iff (!checking) accept |-> !owed);

  first_take_edge :
  assert property (@(posedge src_clk) disable iff (!checking)
      accept |-> src_edges >= FIRST_TAKE_EDGE - 1);

  delivered_once :
  assert property (@(posedge dst_clk) disable iff (!checking) dst_valid |-> fresh);

  delivered_own_data :
  assert property (@(posedge dst_clk) disable iff (!checking) dst_valid |-> dst_data == sent_data);

  delivered_within_bound :
  assert property (@(posedge dst_clk) disable iff (!checking)
      wait_edges <= DELIVERY_EDGES + RELEASE_EDGES && settled_wait_edges <= DELIVERY_EDGES);

endmodule

bind fr_hs fr_hs_chk #(.WIDTH(WIDTH)) u_chk (.*);
