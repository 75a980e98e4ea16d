// Clock gate: latch the enable while the clock is low
module fr_cg (
    input  wire clk,
    input  wire enable,
    input  wire test_enable,
    output wire gclk
);

  reg enable_latch;

  // Intended latch, the standard integrated clock gate.
  always @(*) begin
    if (!clk) enable_latch = enable | test_enable;
  end

  assign gclk = clk & enable_latch;

endmodule
