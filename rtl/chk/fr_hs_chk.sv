// Four-phase rules of the handshake crossing
module fr_hs_chk #(
    parameter WIDTH = 8
) (
    input logic             src_clk,
    input logic             src_rst_n,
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

endmodule

bind fr_hs fr_hs_chk #(.WIDTH(WIDTH)) u_chk (.*);
