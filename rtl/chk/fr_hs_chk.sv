// Four-phase rules, reset views and transfers of the handshake crossing
module fr_hs_chk #(
    parameter WIDTH = 8,
    parameter SLOW_DST = 0
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_valid,
    input logic             src_ready,
    input logic [WIDTH-1:0] src_data,
    input logic             src_peer_up,
    input logic             src_req_q,
    input logic             src_ack_sync,
    input logic [WIDTH-1:0] src_hold_q,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_valid,
    input logic [WIDTH-1:0] dst_data,
    input logic             dst_src_up,
    input logic             dst_req_sync,
    input logic             dst_ack_q,
    input logic             dst_take
);

  // Edge counts of the crossing rules, as in the proof. Counts are of edges
  // before the one that samples them. The loss windows, the progress bounds
  // and the ratio that they need depend on which side is slower.
  localparam DELIVERY_EDGES = 3;
  localparam SEE_DST = 2;
  localparam FIRST_SRC = 3;
  localparam FIRST_DST = 5;
  localparam VIEW_FALL = 2;
  localparam VIEW_RISE = 4;
  localparam LOSS_SRC_EDGES = SLOW_DST ? 4 : 0;
  localparam LOSS_DST_EDGES = SLOW_DST ? 2 : 1;
  localparam PROGRESS_EDGES = SLOW_DST ? 7 : 5;
  localparam OFFER_EDGES = SLOW_DST ? 9 : 7;
  localparam SATURATE = 15;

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

  wire                checking = src_reset_seen && dst_reset_seen;

  // Reference state, kept by one process that runs on every clock edge and
  // reset change and reads the values from before the edge, so that each
  // count and mark is the one the proof keeps.
  logic               src_clk_prev;
  logic               dst_clk_prev;
  logic               src_rst_n_prev;
  logic               dst_rst_n_prev;
  integer             src_since_own;
  integer             dst_since_own;
  integer             src_since_dst_reset;
  integer             dst_since_src_reset;
  integer             src_since_dst_fall;
  integer             dst_since_src_fall;
  integer             wait_edges;
  integer             progress_edges;
  integer             offer_edges;
  logic               fresh;
  logic               clean;
  logic               src_reset_since_accept;
  logic               accept_in_cycle;
  logic               after_take;
  logic               accept_since_slow_edge;
  logic   [WIDTH-1:0] sent_data;
  logic               torn;

  initial begin
    src_clk_prev           = 1'b0;
    dst_clk_prev           = 1'b0;
    src_rst_n_prev         = 1'b0;
    dst_rst_n_prev         = 1'b0;
    src_since_own          = 0;
    dst_since_own          = 0;
    src_since_dst_reset    = 0;
    dst_since_src_reset    = 0;
    src_since_dst_fall     = 0;
    dst_since_src_fall     = 0;
    wait_edges             = 0;
    progress_edges         = 0;
    offer_edges            = 0;
    fresh                  = 1'b0;
    clean                  = 1'b0;
    src_reset_since_accept = 1'b0;
    accept_in_cycle        = 1'b0;
    after_take             = 1'b0;
    accept_since_slow_edge = 1'b0;
    sent_data              = '0;
    torn                   = 1'b0;
  end

  function automatic integer step(input integer count);
    step = (count < SATURATE) ? count + 1 : count;
  endfunction

  always @(src_clk or dst_clk or src_rst_n or dst_rst_n) begin : reference
    logic src_edge;
    logic dst_edge;
    logic slow_edge;
    logic accept;
    logic deliver;
    logic take;

    src_edge  = src_clk && !src_clk_prev;
    dst_edge  = dst_clk && !dst_clk_prev;
    slow_edge = SLOW_DST ? dst_edge : src_edge;
    accept    = src_edge && src_valid && src_ready && src_rst_n;
    deliver   = dst_edge && dst_valid && dst_rst_n;
    take      = dst_edge && dst_take && dst_rst_n;

    // whole: the hold must not change from the destination edge before a
    // take to the first source edge after it
    if (take && (accept_in_cycle || accept)) torn = 1'b1;
    if (src_edge && after_take && accept) torn = 1'b1;
    if (dst_edge) accept_in_cycle = 1'b0;
    if (accept && !dst_edge) accept_in_cycle = 1'b1;
    if (take) after_take = 1'b1;
    else if (src_edge) after_take = 1'b0;

    // transfers
    if (accept) begin
      sent_data = src_data;
      fresh = 1'b1;
      clean     = src_rst_n && dst_rst_n && src_since_dst_reset >= LOSS_DST_EDGES &&
          dst_since_src_reset >= LOSS_SRC_EDGES;
      src_reset_since_accept = 1'b0;
    end else if (deliver) begin
      fresh = 1'b0;
    end
    if (!src_rst_n || !dst_rst_n) clean = 1'b0;
    if (!src_rst_n) src_reset_since_accept = 1'b1;

    if (!src_rst_n || !dst_rst_n || deliver || accept) wait_edges = 0;
    else if (fresh && clean && dst_edge) wait_edges = step(wait_edges);

    // progress and offers, in edges of the slower clock
    if (!src_rst_n || !dst_rst_n) begin
      progress_edges = 0;
      accept_since_slow_edge = 1'b0;
    end else if (accept && slow_edge) begin
      progress_edges = 0;
    end else if (slow_edge) begin
      progress_edges = accept_since_slow_edge ? 1 : step(progress_edges);
      accept_since_slow_edge = 1'b0;
    end else if (accept) begin
      accept_since_slow_edge = 1'b1;
    end

    if (!src_rst_n || !dst_rst_n || !src_valid || deliver) offer_edges = 0;
    else if (slow_edge) offer_edges = step(offer_edges);

    // edges of each side since a reset was low or fell
    if (!src_rst_n) src_since_own = 0;
    else if (src_edge && src_rst_n_prev) src_since_own = step(src_since_own);
    if (!dst_rst_n) dst_since_own = 0;
    else if (dst_edge && dst_rst_n_prev) dst_since_own = step(dst_since_own);
    if (!dst_rst_n) src_since_dst_reset = 0;
    else if (src_edge && dst_rst_n_prev) src_since_dst_reset = step(src_since_dst_reset);
    if (!src_rst_n) dst_since_src_reset = 0;
    else if (dst_edge && src_rst_n_prev) dst_since_src_reset = step(dst_since_src_reset);
    if (!dst_rst_n && dst_rst_n_prev) src_since_dst_fall = 0;
    else if (src_edge) src_since_dst_fall = step(src_since_dst_fall);
    if (!src_rst_n && src_rst_n_prev) dst_since_src_fall = 0;
    else if (dst_edge) dst_since_src_fall = step(dst_since_src_fall);

    src_clk_prev   = src_clk;
    dst_clk_prev   = dst_clk;
    src_rst_n_prev = src_rst_n;
    dst_rst_n_prev = dst_rst_n;
  end

  wire owed = fresh && clean;
  wire src_accept = src_valid && src_ready && src_rst_n;
  wire slow_clk = SLOW_DST ? dst_clk : src_clk;

  // nothing taken or given in own reset
  ready_low_in_reset :
  assert property (@(posedge src_clk) disable iff (!checking) !src_rst_n |-> !src_ready);

  valid_low_in_reset :
  assert property (@(posedge dst_clk) disable iff (!checking) !dst_rst_n |-> !dst_valid);

  // source side
  hold_stable :
  assert property (@(posedge src_clk) disable iff (!checking || !src_rst_n)
      src_req_q |=> !src_req_q || $stable(
      src_hold_q
  ));

  no_req_under_ack :
  assert property (@(posedge src_clk) disable iff (!checking || !src_rst_n)
      !src_req_q && src_ack_sync |=> !src_req_q);

  // A reset pulse between two edges also drops the request.
  req_held_until_ack :
  assert property (@(posedge src_clk) disable iff (!checking || !src_rst_n)
      src_req_q && !src_ack_sync && src_peer_up |=> src_req_q || src_since_own == 0);

  // The source sees a destination reset from the SEE_DST-th edge after it
  // asserts and takes nothing while it does, and its first take comes on the
  // FIRST_SRC-th edge after its own reset and the FIRST_DST-th after the
  // destination's.
  no_take_while_peer_down :
  assert property (@(posedge src_clk) disable iff (!checking) src_accept |-> src_peer_up);

  no_take_after_seen_reset :
  assert property (@(posedge src_clk) disable iff (!checking)
      src_accept |-> dst_rst_n || src_since_dst_fall < SEE_DST);

  first_take_after_own_reset :
  assert property (@(posedge src_clk) disable iff (!checking)
      src_accept |-> src_since_own + 1 >= FIRST_SRC);

  first_take_after_dst_reset :
  assert property (@(posedge src_clk) disable iff (!checking)
      src_accept |-> src_since_dst_reset + 1 >= FIRST_DST || src_since_dst_fall < SEE_DST);

  one_in_flight :
  assert property (@(posedge src_clk) disable iff (!checking) src_accept |-> !owed);

  // destination side
  valid_one_cycle :
  assert property (@(posedge dst_clk) disable iff (!checking || !dst_rst_n)
      dst_valid |=> !dst_valid);

  // The acknowledge also rises while the source is seen in reset.
  ack_follows_req :
  assert property (@(posedge dst_clk) disable iff (!checking || !dst_rst_n)
      !dst_ack_q && !dst_req_sync && dst_src_up |=> !dst_ack_q || dst_since_own == 0);

  no_take_while_source_down :
  assert property (@(posedge dst_clk) disable iff (!checking) dst_take |-> dst_src_up);

  // The destination sees the source in reset from the VIEW_FALL-th edge after
  // it asserts until the VIEW_RISE-th after it ends.
  view_low_in_source_reset :
  assert property (@(posedge dst_clk) disable iff (!checking)
      dst_since_src_fall >= VIEW_FALL && dst_since_src_reset < VIEW_RISE |-> !dst_src_up);

  view_high_after_source_reset :
  assert property (@(posedge dst_clk) disable iff (!checking)
      dst_rst_n && dst_since_src_reset >= VIEW_RISE && dst_since_own >= 2 |-> dst_src_up);

  // An update accepted before a source reset is taken, if at all, no later
  // than the VIEW_FALL-th destination edge after that reset asserts.
  stale_take_early :
  assert property (@(posedge dst_clk) disable iff (!checking)
      dst_take && dst_rst_n && src_reset_since_accept |-> dst_since_src_fall + 1 <= VIEW_FALL);

  // transfers
  // A delivery carries the newest update accepted, whole and not delivered
  // before, and an update accepted clear of the loss windows with no reset
  // since is delivered by the DELIVERY_EDGES-th destination edge.
  delivered_once :
  assert property (@(posedge dst_clk) disable iff (!checking) dst_valid && dst_rst_n |-> fresh);

  delivered_own_data :
  assert property (@(posedge dst_clk) disable iff (!checking)
      dst_valid && dst_rst_n |-> dst_data == sent_data);

  delivered_whole :
  assert property (@(posedge dst_clk) disable iff (!checking) !torn);

  delivered_within_bound :
  assert property (@(posedge dst_clk) disable iff (!checking) wait_edges <= DELIVERY_EDGES);

  // Progress: the source is ready again within PROGRESS_EDGES edges of the
  // slower clock after its last take or reset, and an update offered without
  // a break is delivered within OFFER_EDGES.
  ready_in_time :
  assert property (@(posedge slow_clk) disable iff (!checking || !src_rst_n || !dst_rst_n)
      progress_edges >= PROGRESS_EDGES && !accept_since_slow_edge |-> src_ready);

  offer_delivered_in_time :
  assert property (@(posedge slow_clk) disable iff (!checking) offer_edges <= OFFER_EDGES);

endmodule

bind fr_hs fr_hs_chk #(
    .WIDTH   (WIDTH),
    .SLOW_DST(SLOW_DST)
) u_chk (.*);
