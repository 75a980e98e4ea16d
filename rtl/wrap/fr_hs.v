// Multi-bit crossing by four-phase request and acknowledge.
// The source holds the data from accept until the acknowledge has come and gone,
// and the destination copies it on the synchronized request. A reset of either
// side clears both halves of the handshake at once, so nothing cut by a reset is
// left in a synchronizer to be taken later, and each half leaves reset on its
// own clock once both resets are high.
module fr_hs #(
    parameter WIDTH = 8
) (
    input  wire             src_clk,
    input  wire             src_rst_n,
    input  wire             src_valid,
    output wire             src_ready,
    input  wire [WIDTH-1:0] src_data,
    input  wire             dst_clk,
    input  wire             dst_rst_n,
    output wire             dst_valid,
    output wire [WIDTH-1:0] dst_data
);

  wire             both_rst_n;
  wire             src_hs_rst_n;
  wire             dst_hs_rst_n;

  reg              src_req_q;
  reg  [WIDTH-1:0] src_hold_q;
  wire             src_ack_sync;
  wire             src_accept;

  reg              dst_ack_q;
  reg              dst_valid_q;
  reg  [WIDTH-1:0] dst_data_q;
  wire             dst_req_sync;
  wire             dst_take;

  // handshake resets
  assign both_rst_n = src_rst_n & dst_rst_n;

  fr_rst_sync u_src_rst_sync (
      .clk      (src_clk),
      .rst_n_in (both_rst_n),
      .rst_n_out(src_hs_rst_n)
  );

  fr_rst_sync u_dst_rst_sync (
      .clk      (dst_clk),
      .rst_n_in (both_rst_n),
      .rst_n_out(dst_hs_rst_n)
  );

  // source side
  // The acknowledge reads high in reset, which keeps src_ready low from the
  // moment either reset asserts until the real acknowledge is seen low.
  fr_sync2 #(
      .RESET_VALUE(1'b1)
  ) u_sync_ack (
      .clk  (src_clk),
      .rst_n(src_hs_rst_n),
      .d    (dst_ack_q),
      .q    (src_ack_sync)
  );

  assign src_ready  = !src_req_q && !src_ack_sync;
  assign src_accept = src_valid && src_ready;

  always @(posedge src_clk or negedge src_hs_rst_n) begin
    if (!src_hs_rst_n) src_req_q <= 1'b0;
    else if (src_accept) src_req_q <= 1'b1;
    else if (src_ack_sync) src_req_q <= 1'b0;
  end

  always @(posedge src_clk) begin
    if (src_accept) src_hold_q <= src_data;
  end

  // destination side
  fr_sync2 u_sync_req (
      .clk  (dst_clk),
      .rst_n(dst_hs_rst_n),
      .d    (src_req_q),
      .q    (dst_req_sync)
  );

  assign dst_take = dst_req_sync && !dst_ack_q;

  always @(posedge dst_clk or negedge dst_hs_rst_n) begin
    if (!dst_hs_rst_n) begin
      dst_ack_q   <= 1'b0;
      dst_valid_q <= 1'b0;
    end else begin
      dst_ack_q   <= dst_req_sync;
      dst_valid_q <= dst_take;
    end
  end

  always @(posedge dst_clk) begin
    if (dst_take) dst_data_q <= src_hold_q;
  end

  assign dst_valid = dst_valid_q;
  assign dst_data  = dst_data_q;

endmodule
