// Clock gate of the equivalence miters, formal only: gclk carries the enable,
// and fr_cg_enable.tcl turns every flop on it into an enabled flop on clk.
module fr_cg (
    input  wire clk,
    input  wire enable,
    input  wire test_enable,
    output wire gclk
);

  wire unused_clk = clk;

  assign gclk = enable | test_enable;

endmodule
