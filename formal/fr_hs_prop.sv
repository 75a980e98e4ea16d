// Handshake crossing with both clocks free: every accepted update is delivered
// once, in order and whole. With RESETS set either side may also reset at any
// time, and an update may then be lost but is never delivered twice or with
// other data.
module fr_hs_prop #(
    parameter WIDTH = 4,
    parameter RESETS = 0,
    parameter DELIVERY_EDGES = 4,
    parameter ARM_EDGES = 2
) (
    (* gclk *)
    input wire             global_clk,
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

  fr_hs #(
      .WIDTH(WIDTH)
  ) u_dut (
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
  reg              src_rst_n_q = 1'b0;
  reg              dst_rst_n_q = 1'b0;
  reg  [      1:0] dst_edges = 2'd0;
  reg  [WIDTH-1:0] sent_data = {WIDTH{1'b0}};
  reg  [      3:0] sent_count = 4'd0;
  reg  [      3:0] posted_count = 4'd0;
  reg  [      3:0] delivered_count = 4'd0;
  reg  [      3:0] delivered_mark = 4'd0;
  reg  [      3:0] wait_edges = 4'd0;

  wire             accept = src_rst_n && src_valid && src_ready;
  wire             deliver = dst_rst_n && dst_valid;
  wire [      3:0] in_flight = sent_count - delivered_count;

  always @(posedge global_clk) begin
    started     <= 1'b1;
    src_clk_q   <= src_clk;
    dst_clk_q   <= dst_clk;
    src_rst_n_q <= src_rst_n;
    dst_rst_n_q <= dst_rst_n;
  end

  // resets
  always @* begin
    if (!started) assume (!src_rst_n && !dst_rst_n);
    if (RESETS == 0 && started) assume (src_rst_n && dst_rst_n);
  end

  // A reset that asserts on the very step of a clock edge leaves it open
  // whether that edge moved a transfer, so the harness keeps them apart.
  always @* begin
    if (src_clk && !src_clk_q) assume (src_rst_n == src_rst_n_q);
    if (dst_clk && !dst_clk_q) assume (dst_rst_n == dst_rst_n_q);
  end

  // The destination takes requests from its second edge after reset, and the
  // source offers nothing before that.
  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) dst_edges <= 2'd0;
    else if (dst_edges != 2'd3) dst_edges <= dst_edges + 2'd1;
  end

  always @* begin
    if (dst_edges < ARM_EDGES) assume (!src_valid);
    if (RESETS != 0) assume (src_data == sent_count[WIDTH-1:0] + 1'b1);
  end

  // transfer numbers on each side
  always @(posedge src_clk) begin
    posted_count <= sent_count;
    if (accept) begin
      sent_data  <= src_data;
      sent_count <= sent_count + 4'd1;
    end
  end

  // The delivery bound counts destination edges from the first source edge
  // after the accept, because the source clock may stop at any time.
  always @(posedge dst_clk) begin
    if (deliver) begin
      delivered_count <= delivered_count + 4'd1;
      delivered_mark  <= sent_count;
    end
    if (in_flight == 4'd0 || deliver || posted_count != sent_count) wait_edges <= 4'd0;
    else if (wait_edges != 4'hf) wait_edges <= wait_edges + 4'd1;
  end

  // a delivery carries the newest accepted update, not delivered before
  always @(posedge dst_clk) begin
    if (started && deliver) begin
      assert (sent_count != delivered_mark);
      assert (dst_data == sent_data);
      if (RESETS == 0) assert (in_flight == 4'd1);
    end
  end

  // without resets: one update in flight, delivered within a bound
  always @(posedge src_clk) begin
    if (started && accept && RESETS == 0) assert (in_flight == 4'd0);
  end

  always @* begin
    if (started && RESETS == 0) begin
      assert (in_flight <= 4'd1);
      assert (wait_edges <= DELIVERY_EDGES);
    end
  end

endmodule
