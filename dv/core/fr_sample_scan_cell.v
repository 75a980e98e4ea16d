// Mux-D scan flop of the sample core, mapped to a library scan cell in synthesis
module fr_sample_scan_cell (
    input  wire clk,
    input  wire scan_en,
    input  wire scan_in,
    input  wire d,
    output reg  q
);

  always @(posedge clk) begin
    q <= scan_en ? scan_in : d;
  end

endmodule
