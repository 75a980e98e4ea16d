// Capture handshake and scan enable checks
module fr_cap_chk #(
    parameter NUM_DOMAINS = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     cap_start,
    input logic                     cap_busy,
    input logic                     cap_done,
    input logic                     cap_fault,
    input logic                     scan_en,
    input logic [  NUM_DOMAINS-1:0] cap_req,
    input logic [2*NUM_DOMAINS-1:0] cap_pulses,
    input logic [  NUM_DOMAINS-1:0] ack_sync,
    input logic [  NUM_DOMAINS-1:0] dead
);

  genvar d;

  // Checks start after the first clock edge in reset, because the state before
  // it is arbitrary in simulation from random initial values.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  wire checking = rst_n && reset_seen;

  // four-phase handshake per domain
  generate
    for (d = 0; d < NUM_DOMAINS; d = d + 1) begin : g_domain
      no_raise_under_ack :
      assert property (@(posedge clk) disable iff (!checking)
          !cap_req[d] && ack_sync[d] |=> !cap_req[d]);

      // Dead domains included: a held request also drops only on its acknowledge.
      req_held_until_ack :
      assert property (@(posedge clk) disable iff (!checking)
          cap_req[d] && !ack_sync[d] |=> cap_req[d]);

      pulses_stable :
      assert property (@(posedge clk) disable iff (!checking) cap_req[d] |=> !cap_req[d] || $stable(
          cap_pulses[2*d+:2]
      ));

      no_request_when_dead :
      assert property (@(posedge clk) disable iff (!checking) dead[d] && !cap_req[d] |=> !cap_req[d]);

      // A request left high by a dead domain may outlive the sequence.
      scan_en_low_in_request :
      assert property (@(posedge clk) disable iff (!checking) cap_req[d] && !dead[d] |-> !scan_en);
    end
  endgenerate

  // sequence framing
  done_one_cycle :
  assert property (@(posedge clk) disable iff (!checking) cap_done |=> !cap_done);

  done_while_busy :
  assert property (@(posedge clk) disable iff (!checking) cap_done |-> cap_busy);

  fault_with_done :
  assert property (@(posedge clk) disable iff (!checking) cap_fault |-> cap_done);

  scan_en_high_when_idle :
  assert property (@(posedge clk) disable iff (!checking) !cap_busy |-> scan_en);

  start_when_idle :
  assert property (@(posedge clk) disable iff (!checking) cap_start |-> !cap_busy || cap_done);

  // Reset values are checked from the second clock edge of a reset, because a
  // reset that is already low at time zero only takes effect on a clock edge.
  logic [1:0] reset_edges;

  initial reset_edges = 2'd0;

  always @(posedge clk) begin
    if (rst_n) reset_edges <= 2'd0;
    else if (reset_edges != 2'd2) reset_edges <= reset_edges + 2'd1;
  end

  reset_outputs :
  assert property (@(posedge clk) !rst_n && reset_edges == 2'd2 |-> scan_en && cap_req == '0);

endmodule

bind fr_cap fr_cap_chk #(.NUM_DOMAINS(NUM_DOMAINS)) u_chk (.*);
