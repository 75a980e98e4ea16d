// Multi-bit crossing by four-phase request and acknowledge.
// The source holds the data from accept until the acknowledge has come and gone,
// and the destination copies it on the synchronized request. Each half is reset by
// its own domain alone and sees the other domain's reset only through a
// synchronizer on its own clock, so its flops and outputs change only at its own
// clock edges or with its own reset. One clock must be at least three times as
// fast as the other, the faster one being the destination unless SLOW_DST is set.
module fr_hs #(
    parameter WIDTH = 8,
    parameter SLOW_DST = 0
) (
    input  wire             src_clk,
    input  wire             src_rst_n,
    input  wire             src_valid,
    output wire             src_ready,
    input  wire [WIDTH-1:0] src_data,
    input  wire             dst_clk,
    input  wire             dst_rst_n,
    output wire             dst_valid,
    output wire [WIDTH-1:0] dst_data,
    output wire             dst_src_up
);

  localparam ACK_RESET = (SLOW_DST != 0) ? 1'b0 : 1'b1;

  wire             src_peer_caught;
  wire             src_peer_up;
  reg              src_req_q;
  reg  [WIDTH-1:0] src_hold_q;
  wire             src_ack_sync;
  wire             src_armed;
  wire             src_accept;

  wire             dst_peer_caught;
  wire             dst_peer_up;
  reg              dst_ack_q;
  reg              dst_valid_q;
  reg  [WIDTH-1:0] dst_data_q;
  wire             dst_req_sync;
  wire             dst_take;

  // destination reset seen on the source clock
  // The reset synchronizer catches a pulse of any width and holds it for two
  // source edges. The second stage only moves it onto a source edge, because
  // the synchronizer output falls between edges.
  fr_rst_sync u_src_peer_catch (
      .clk      (src_clk),
      .rst_n_in (dst_rst_n),
      .rst_n_out(src_peer_caught)
  );

  fr_sync2 u_src_peer_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (src_peer_caught),
      .q    (src_peer_up)
  );

  // source side
  fr_sync2 #(
      .RESET_VALUE(ACK_RESET)
  ) u_sync_ack (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (dst_ack_q),
      .q    (src_ack_sync)
  );

  // After its own reset a source in front of a slower destination waits until
  // it has seen the acknowledge high. Until then the destination may still take
  // the request that the reset cut, and the hold must not change under it.
  generate
    if (SLOW_DST != 0) begin : g_armed
      reg armed_q;

      always @(posedge src_clk or negedge src_rst_n) begin
        if (!src_rst_n) armed_q <= 1'b0;
        else if (src_ack_sync) armed_q <= 1'b1;
      end

      assign src_armed = armed_q;
    end else begin : g_no_armed
      assign src_armed = 1'b1;
    end
  endgenerate

  assign src_ready  = src_peer_up && src_armed && !src_req_q && !src_ack_sync;
  assign src_accept = src_valid && src_ready;

  // a destination reset loses the request
  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) src_req_q <= 1'b0;
    else if (!src_peer_up) src_req_q <= 1'b0;
    else if (src_accept) src_req_q <= 1'b1;
    else if (src_ack_sync) src_req_q <= 1'b0;
  end

  always @(posedge src_clk) begin
    if (src_accept) src_hold_q <= src_data;
  end

  // source reset seen on the destination clock
  fr_rst_sync u_dst_peer_catch (
      .clk      (dst_clk),
      .rst_n_in (src_rst_n),
      .rst_n_out(dst_peer_caught)
  );

  fr_sync2 u_dst_peer_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (dst_peer_caught),
      .q    (dst_peer_up)
  );

  // destination side
  // Request and acknowledge leave reset at 1, so a request that was already
  // there before a destination reset is never taken a second time.
  fr_sync2 #(
      .RESET_VALUE(1'b1)
  ) u_sync_req (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (src_req_q),
      .q    (dst_req_sync)
  );

  assign dst_take = dst_peer_up && dst_req_sync && !dst_ack_q;

  // The acknowledge is held high while the source is seen in reset, so a
  // source that waits for it after its reset always gets it.
  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_ack_q   <= 1'b1;
      dst_valid_q <= 1'b0;
    end else begin
      dst_ack_q   <= !dst_peer_up || dst_req_sync;
      dst_valid_q <= dst_take;
    end
  end

  always @(posedge dst_clk) begin
    if (dst_take) dst_data_q <= src_hold_q;
  end

  assign dst_valid  = dst_valid_q;
  assign dst_data   = dst_data_q;
  assign dst_src_up = dst_peer_up;

endmodule
