// fr_hs with both clocks free, and with RESETS either reset at any step
module fr_hs_prop #(
    parameter WIDTH = 4,
    parameter RESETS = 0,
    parameter DELIVERY_EDGES = 3,
    parameter RELEASE_EDGES = 2,
    parameter FIRST_TAKE_EDGE = 5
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

  // The harness goes through the Verilog front end for its global clock, so
  // fr_hs comes in already elaborated by slang with WIDTH 4.
  fr_hs u_dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_data (src_data),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

  // reference state
  reg              started = 1'b0;
  reg              src_clk_q = 1'b0;
  reg              dst_clk_q = 1'b0;
  reg              accept_q = 1'b0;
  reg              deliver_q = 1'b0;
  reg  [WIDTH-1:0] dst_data_q = {WIDTH{1'b0}};
  reg              settled_q = 1'b0;
  reg  [WIDTH-1:0] sent_data = {WIDTH{1'b0}};
  reg  [WIDTH-1:0] sent_tag = {WIDTH{1'b0}};
  reg              fresh = 1'b0;
  reg              clean = 1'b0;
  reg  [      1:0] settled_edges = 2'd0;
  reg  [      2:0] src_edges = 3'd0;
  reg  [      2:0] src_edges_q = 3'd0;
  reg  [      3:0] wait_edges = 4'd0;
  reg  [      3:0] settled_wait_edges = 4'd0;

  wire             both_rst_n = src_rst_n && dst_rst_n;
  wire             accept = src_rst_n && src_valid && src_ready;
  wire             deliver = dst_rst_n && dst_valid;
  wire             owed = fresh && clean;
  wire             settled = settled_edges >= RELEASE_EDGES;

  // Flops sample the step before their clock edge, so the harness sees an
  // accept or a delivery on the step of the edge from the step before it.
  wire             accept_edge = src_clk && !src_clk_q && accept_q;
  wire             deliver_edge = dst_clk && !dst_clk_q && deliver_q;
  wire             dst_edge = dst_clk && !dst_clk_q;

  always @($global_clock) begin
    started <= 1'b1;
    src_clk_q <= src_clk;
    dst_clk_q <= dst_clk;
    accept_q <= accept;
    deliver_q <= deliver;
    dst_data_q <= dst_data;
    settled_q <= settled;
    src_edges_q <= src_edges;
  end

  // resets
  always @* begin
    if (!started) assume (!src_rst_n && !dst_rst_n);
    if (RESETS == 0 && started) assume (src_rst_n && dst_rst_n);
  end

  // Every update carries its own number, so a stale or repeated one shows.
  always @* begin
    assume (src_data == sent_tag + 1'b1);
  end

  // accepts and deliveries
  // An update is fresh from its accept until something is delivered.
  always @($global_clock) begin
    if (accept_edge) begin
      sent_data <= src_data;
      sent_tag  <= sent_tag + 1'b1;
    end
    if (accept_edge) fresh <= 1'b1;
    else if (deliver_edge) fresh <= 1'b0;
  end

  // An update is owed once accepted with no reset of either side since. A
  // reset that asserts on the accept edge itself wins, as it does in fr_hs.
  always @($global_clock) begin
    if (!both_rst_n) clean <= 1'b0;
    else if (accept_edge) clean <= 1'b1;
  end

  // Destination edges since both resets ended, counted as fr_rst_sync counts
  // them, and the edges an owed update has waited, all of them and those on
  // which the destination half was out of reset.
  always @(posedge dst_clk or negedge both_rst_n) begin
    if (!both_rst_n) settled_edges <= 2'd0;
    else if (settled_edges != 2'd3) settled_edges <= settled_edges + 2'd1;
  end

  // source edges since both resets ended
  always @(posedge src_clk or negedge both_rst_n) begin
    if (!both_rst_n) src_edges <= 3'd0;
    else if (src_edges != 3'd7) src_edges <= src_edges + 3'd1;
  end

  always @($global_clock) begin
    if (!both_rst_n || deliver_edge || accept_edge) begin
      wait_edges         <= 4'd0;
      settled_wait_edges <= 4'd0;
    end else if (owed && dst_edge) begin
      if (wait_edges != 4'hf) wait_edges <= wait_edges + 4'd1;
      if (settled_q && settled_wait_edges != 4'hf) settled_wait_edges <= settled_wait_edges + 4'd1;
    end
  end

  // A delivery carries the newest accepted update, not delivered before, and
  // the source takes a new update only once the last owed one is delivered.
  always @($global_clock) begin
    if (started && deliver_edge) begin
      assert (fresh);
      assert (dst_data_q == sent_data);
    end
    if (started && accept_edge) begin
      assert (!owed);
      assert (src_edges_q >= FIRST_TAKE_EDGE - 1);
    end
  end

  // Nothing is accepted or delivered while either side is in reset, and an
  // owed update is delivered within a bound.
  always @* begin
    if (started) begin
      if (!both_rst_n) begin
        assert (!src_ready);
        assert (!dst_valid);
      end
      assert (wait_edges <= DELIVERY_EDGES + RELEASE_EDGES);
      assert (settled_wait_edges <= DELIVERY_EDGES);
    end
  end

  // each reset alone, then an update delivered
  reg src_reset_seen = 1'b0;
  reg dst_reset_seen = 1'b0;

  always @($global_clock) begin
    if (started && !src_rst_n && dst_rst_n) src_reset_seen <= 1'b1;
    if (started && !dst_rst_n && src_rst_n) dst_reset_seen <= 1'b1;
  end

  always @($global_clock) begin
    if (RESETS != 0) begin
      cover (deliver_edge && src_reset_seen);
      cover (deliver_edge && dst_reset_seen);
    end
    cover (deliver_edge && sent_tag == 4'd2);
    cover (accept_edge && src_edges_q == FIRST_TAKE_EDGE - 1);
    cover (deliver_edge && wait_edges == DELIVERY_EDGES + RELEASE_EDGES);
    cover (deliver_edge && settled_wait_edges == DELIVERY_EDGES);
  end

endmodule
