// fr_hs in both modes, each with its clocks free within a ratio and, with
// RESETS, either reset asserting and releasing at any step
module fr_hs_prop #(
    parameter WIDTH  = 4,
    parameter RESETS = 0
) (
    input wire             fast_src_clk,
    input wire             fast_dst_clk,
    input wire             fast_src_rst_n,
    input wire             fast_dst_rst_n,
    input wire             fast_src_valid,
    input wire [WIDTH-1:0] fast_src_data,
    input wire             slow_src_clk,
    input wire             slow_dst_clk,
    input wire             slow_src_rst_n,
    input wire             slow_dst_rst_n,
    input wire             slow_src_valid,
    input wire [WIDTH-1:0] slow_src_data
);

  // update crossing: TCK side to clk
  fr_hs_prop_side #(
      .WIDTH         (WIDTH),
      .SLOW_DST      (0),
      .RESETS        (RESETS),
      .LOSS_SRC_EDGES(0),
      .LOSS_DST_EDGES(1),
      .PROGRESS_EDGES(5),
      .OFFER_EDGES   (7)
  ) u_fast (
      .src_clk  (fast_src_clk),
      .dst_clk  (fast_dst_clk),
      .src_rst_n(fast_src_rst_n),
      .dst_rst_n(fast_dst_rst_n),
      .src_valid(fast_src_valid),
      .src_data (fast_src_data)
  );

  // snapshot crossing: clk to TCK side
  fr_hs_prop_side #(
      .WIDTH         (WIDTH),
      .SLOW_DST      (1),
      .RESETS        (RESETS),
      .LOSS_SRC_EDGES(4),
      .LOSS_DST_EDGES(2),
      .PROGRESS_EDGES(7),
      .OFFER_EDGES   (9)
  ) u_slow (
      .src_clk  (slow_src_clk),
      .dst_clk  (slow_dst_clk),
      .src_rst_n(slow_src_rst_n),
      .dst_rst_n(slow_dst_rst_n),
      .src_valid(slow_src_valid),
      .src_data (slow_src_data)
  );

endmodule

// One crossing and its reference state
module fr_hs_prop_side #(
    parameter WIDTH = 4,
    parameter SLOW_DST = 0,
    parameter RESETS = 0,
    parameter RATIO = 3,
    parameter DELIVERY_EDGES = 3,
    parameter LOSS_SRC_EDGES = 0,
    parameter LOSS_DST_EDGES = 1,
    parameter SEE_DST = 2,
    parameter FIRST_SRC = 3,
    parameter FIRST_DST = 5,
    parameter PROGRESS_EDGES = 5,
    parameter OFFER_EDGES = 7,
    parameter VIEW_FALL = 2,
    parameter VIEW_RISE = 4
) (
    input wire             src_clk,
    input wire             dst_clk,
    input wire             src_rst_n,
    input wire             dst_rst_n,
    input wire             src_valid,
    input wire [WIDTH-1:0] src_data
);

  wire             src_ready;
  wire             dst_valid;
  wire [WIDTH-1:0] dst_data;
  wire             dst_src_up;
  wire             src_peer_up;

  // fr_hs comes in elaborated by slang once per mode, with src_peer_up exposed
  generate
    if (SLOW_DST != 0) begin : g_slow
      fr_hs_slow u_dut (
          .src_clk    (src_clk),
          .src_rst_n  (src_rst_n),
          .src_valid  (src_valid),
          .src_ready  (src_ready),
          .src_data   (src_data),
          .dst_clk    (dst_clk),
          .dst_rst_n  (dst_rst_n),
          .dst_valid  (dst_valid),
          .dst_data   (dst_data),
          .dst_src_up (dst_src_up),
          .src_peer_up(src_peer_up)
      );
    end else begin : g_fast
      fr_hs_fast u_dut (
          .src_clk    (src_clk),
          .src_rst_n  (src_rst_n),
          .src_valid  (src_valid),
          .src_ready  (src_ready),
          .src_data   (src_data),
          .dst_clk    (dst_clk),
          .dst_rst_n  (dst_rst_n),
          .dst_valid  (dst_valid),
          .dst_data   (dst_data),
          .dst_src_up (dst_src_up),
          .src_peer_up(src_peer_up)
      );
    end
  endgenerate

  // clock edges
  reg  started = 1'b0;
  reg  src_clk_q = 1'b0;
  reg  dst_clk_q = 1'b0;
  wire src_edge = src_clk && !src_clk_q;
  wire dst_edge = dst_clk && !dst_clk_q;

  always @($global_clock) begin
    started   <= 1'b1;
    src_clk_q <= src_clk;
    dst_clk_q <= dst_clk;
  end

  // Flops sample the step before their clock edge, so the harness sees an
  // accept or a delivery on the step of the edge from the step before it. A
  // reset low on that step wins, as it does in the flops.
  reg             accept_q = 1'b0;
  reg             deliver_q = 1'b0;
  reg [WIDTH-1:0] dst_data_q = {WIDTH{1'b0}};
  reg             peer_up_q = 1'b0;

  always @($global_clock) begin
    accept_q   <= src_valid && src_ready;
    deliver_q  <= dst_valid;
    dst_data_q <= dst_data;
    peer_up_q  <= src_peer_up;
  end

  wire accept_edge = src_edge && accept_q && src_rst_n;
  wire deliver_edge = dst_edge && deliver_q && dst_rst_n;
  wire take_edge = dst_edge && dst_valid;

  // resets and clock ratio
  // The slower clock has at least RATIO edges of the faster one between two
  // of its own edges. At a ratio of 2 a source can change its hold while the
  // destination still takes the request that a reset cut.
  reg [2:0] fast_edges = 3'd7;
  wire slow_edge = SLOW_DST ? dst_edge : src_edge;
  wire fast_edge = SLOW_DST ? src_edge : dst_edge;

  always @($global_clock) begin
    if (slow_edge) fast_edges <= 3'd0;
    else if (fast_edge && fast_edges != 3'd7) fast_edges <= fast_edges + 3'd1;
  end

  always @* begin
    if (!started) assume (!src_rst_n && !dst_rst_n);
    if (RESETS == 0 && started) assume (src_rst_n && dst_rst_n);
    if (started && slow_edge) assume (fast_edges >= RATIO);
  end

  // Every update carries its own number, so a stale or repeated one shows.
  reg [WIDTH-1:0] sent_tag = {WIDTH{1'b0}};
  reg [WIDTH-1:0] sent_data = {WIDTH{1'b0}};

  always @* begin
    assume (src_data == sent_tag + 1'b1);
  end

  // Edges of one side since a reset was last low or fell, saturating. A count
  // holds the edges before the one that reads it, and an edge on the step that
  // releases a reset does not count, because the flops ignore it.
  reg [3:0] src_since_dst_reset = 4'd0;
  reg [3:0] dst_since_src_reset = 4'd0;
  reg [3:0] src_since_dst_fall = 4'd0;
  reg [3:0] dst_since_src_fall = 4'd0;
  reg [3:0] dst_since_own = 4'd0;
  reg       src_rst_n_q = 1'b0;
  reg [3:0] src_since_own = 4'd0;
  reg       dst_rst_n_q = 1'b0;

  always @($global_clock) begin
    if (!dst_rst_n) src_since_dst_reset <= 4'd0;
    else if (src_edge && dst_rst_n_q && src_since_dst_reset != 4'hf)
      src_since_dst_reset <= src_since_dst_reset + 4'd1;
    if (!src_rst_n) dst_since_src_reset <= 4'd0;
    else if (dst_edge && src_rst_n_q && dst_since_src_reset != 4'hf)
      dst_since_src_reset <= dst_since_src_reset + 4'd1;
    dst_rst_n_q <= dst_rst_n;
    src_rst_n_q <= src_rst_n;
    if (!src_rst_n && src_rst_n_q) dst_since_src_fall <= 4'd0;
    else if (dst_edge && dst_since_src_fall != 4'hf)
      dst_since_src_fall <= dst_since_src_fall + 4'd1;
    if (!dst_rst_n) dst_since_own <= 4'd0;
    else if (dst_edge && dst_rst_n_q && dst_since_own != 4'hf)
      dst_since_own <= dst_since_own + 4'd1;
    if (!dst_rst_n && dst_rst_n_q) src_since_dst_fall <= 4'd0;
    else if (src_edge && src_since_dst_fall != 4'hf)
      src_since_dst_fall <= src_since_dst_fall + 4'd1;
    if (!src_rst_n) src_since_own <= 4'd0;
    else if (src_edge && src_rst_n_q && src_since_own != 4'hf)
      src_since_own <= src_since_own + 4'd1;
  end

  // accepts and deliveries
  // An update is fresh from its accept until something is delivered, and
  // owed when it was accepted clear of both loss windows and no reset has
  // come since.
  reg fresh = 1'b0;
  reg clean = 1'b0;
  reg [3:0] wait_edges = 4'd0;

  wire clear_take = src_since_dst_reset >= LOSS_DST_EDGES && dst_since_src_reset >= LOSS_SRC_EDGES;
  wire owed = fresh && clean;

  always @($global_clock) begin
    if (accept_edge) begin
      sent_data <= src_data;
      sent_tag  <= sent_tag + 1'b1;
    end
    if (accept_edge) fresh <= 1'b1;
    else if (deliver_edge) fresh <= 1'b0;
    if (!src_rst_n || !dst_rst_n) clean <= 1'b0;
    else if (accept_edge) clean <= clear_take;
    if (!src_rst_n || !dst_rst_n || deliver_edge || accept_edge) wait_edges <= 4'd0;
    else if (owed && dst_edge && wait_edges != 4'hf) wait_edges <= wait_edges + 4'd1;
  end

  // Whole: the hold must not change from the destination edge before a take
  // to the first source edge after it.
  reg accept_in_cycle = 1'b0;
  reg after_take = 1'b0;

  always @($global_clock) begin
    if (dst_edge) accept_in_cycle <= 1'b0;
    else if (accept_edge) accept_in_cycle <= 1'b1;
    if (take_edge) after_take <= 1'b1;
    else if (src_edge) after_take <= 1'b0;
  end

  always @($global_clock) begin
    if (started && take_edge) assert (!accept_in_cycle && !accept_edge);
    if (started && src_edge && after_take) assert (!accept_edge);
  end

  // An update accepted before a source reset is taken, if at all, no later
  // than the VIEW_FALL-th destination edge after that reset asserts.
  reg src_reset_since_accept = 1'b0;

  always @($global_clock) begin
    if (accept_edge) src_reset_since_accept <= 1'b0;
    else if (!src_rst_n) src_reset_since_accept <= 1'b1;
  end

  always @($global_clock) begin
    if (started && take_edge && src_reset_since_accept)
      assert (dst_since_src_fall + 1 <= VIEW_FALL);
  end

  // A delivery carries the newest accepted update, not delivered before.
  always @($global_clock) begin
    if (started && deliver_edge) begin
      assert (fresh);
      assert (dst_data_q == sent_data);
    end
  end

  // The source takes nothing while it sees the destination in reset, which it
  // does from the SEE_DST-th source edge after the reset asserts, and its first
  // take after a reset comes on the FIRST_SRC-th source edge after its own
  // reset ends and the FIRST_DST-th after the destination's.
  always @($global_clock) begin
    if (started && accept_edge) begin
      assert (peer_up_q);
      assert (!owed);
      assert (src_since_own + 1 >= FIRST_SRC);
      assert (src_since_dst_reset + 1 >= FIRST_DST || src_since_dst_fall < SEE_DST);
    end
  end

  // Progress: with both resets high, the source is ready again within
  // PROGRESS_EDGES edges of the slower clock after its last take or reset.
  reg [3:0] progress_edges = 4'd0;

  always @($global_clock) begin
    if (!src_rst_n || !dst_rst_n || accept_edge) progress_edges <= 4'd0;
    else if (slow_edge && progress_edges != 4'hf) progress_edges <= progress_edges + 4'd1;
  end

  always @* begin
    if (started && src_rst_n && dst_rst_n && !accept_edge && progress_edges >= PROGRESS_EDGES)
      assert (src_ready);
  end

  // An update offered without a break is delivered within OFFER_EDGES edges of
  // the slower clock.
  reg [3:0] offer_edges = 4'd0;

  always @($global_clock) begin
    if (!src_rst_n || !dst_rst_n || !src_valid || deliver_edge) offer_edges <= 4'd0;
    else if (slow_edge && offer_edges != 4'hf) offer_edges <= offer_edges + 4'd1;
  end

  always @* begin
    if (started) assert (offer_edges <= OFFER_EDGES);
  end

  // The destination sees the source in reset from the VIEW_FALL-th destination
  // edge after the source reset asserts until the VIEW_RISE-th after it ends.
  always @($global_clock) begin
    if (started && dst_edge) begin
      if (dst_since_src_fall + 1 >= VIEW_FALL && dst_since_src_reset + 1 < VIEW_RISE)
        assert (!dst_src_up);
      if (dst_rst_n && dst_since_src_reset + 1 >= VIEW_RISE && dst_since_own + 1 >= 2)
        assert (dst_src_up);
    end
  end

  // An owed update is delivered within its bound.
  always @* begin
    if (started) begin
      if (!src_rst_n) assert (!src_ready);
      if (!dst_rst_n) assert (!dst_valid);
      assert (wait_edges <= DELIVERY_EDGES);
    end
  end

  // covers
  always @($global_clock) begin
    cover (deliver_edge && wait_edges == DELIVERY_EDGES);
    if (SLOW_DST == 0) begin
      cover (accept_edge && src_since_own + 1 == FIRST_SRC);
      cover (accept_edge && src_since_dst_reset + 1 == FIRST_DST);
    end
    if (RESETS != 0) begin
      cover (accept_edge && !dst_rst_n && src_since_dst_fall + 1 == SEE_DST);
      cover (take_edge && src_reset_since_accept);
      cover (accept_edge && fresh);
      cover (started && dst_edge && dst_since_src_reset + 1 == VIEW_RISE && dst_src_up);
    end
  end

endmodule
