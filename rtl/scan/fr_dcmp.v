// Continuous-flow decompressor of one node.
//
// A 48-bit ring generator takes up to eight injected bits per step and a
// phase shifter of three-input XORs expands the ring state to the 64 chain
// inputs. The phase shifter reads the stepped state, so the chains see a step
// in the cycle it is taken and the step enable can come from a register. The
// node clears the ring once per PATTERN, in a cycle without a step.
module fr_dcmp (
    clk,
    restart,
    step,
    inject,
    chain_in
);

  `include "fr_pkt.vh"
  `include "fr_dcmp_table.vh"

  input wire clk;
  input wire restart;
  input wire step;
  input wire [FR_INJECTORS-1:0] inject;
  output wire [FR_CHAINS-1:0] chain_in;

  localparam SITE_W = 6;
  localparam TAP_W = FR_PS_INPUTS * SITE_W;

  reg [FR_RING_BITS-1:0] ring_q;
  reg [FR_RING_BITS-1:0] ring_d;
  reg [FR_CHAINS-1:0] spread;
  wire ring_clk;
  integer i;
  integer j;
  integer c;

  // ring step
  always @(*) begin
    ring_d[0] = ring_q[FR_RING_BITS-1];
    for (i = 1; i < FR_RING_BITS; i = i + 1) begin
      ring_d[i] = ring_q[i-1] ^ (FR_DCMP_FEEDBACK[i] & ring_q[FR_RING_BITS-1]);
    end
    for (j = 0; j < FR_INJECTORS; j = j + 1) begin
      ring_d[FR_DCMP_INJ_SITES[SITE_W*j+:SITE_W]] =
          ring_d[FR_DCMP_INJ_SITES[SITE_W*j+:SITE_W]] ^ inject[j];
    end
  end

  fr_cg u_ring_cg (
      .clk        (clk),
      .enable     (restart | step),
      .test_enable(1'b0),
      .gclk       (ring_clk)
  );

  always @(posedge ring_clk) begin
    ring_q <= ring_d & {FR_RING_BITS{!restart}};
  end

  // phase shifter
  always @(*) begin
    for (c = 0; c < FR_CHAINS; c = c + 1) begin
      spread[c] = ring_d[FR_DCMP_PS_TAPS[TAP_W*c+:SITE_W]]
                ^ ring_d[FR_DCMP_PS_TAPS[TAP_W*c+SITE_W+:SITE_W]]
                ^ ring_d[FR_DCMP_PS_TAPS[TAP_W*c+2*SITE_W+:SITE_W]];
    end
  end

  assign chain_in = spread;

endmodule
