// RAM wrapper: the array and, for read latency 2, its output register
module fr_ram #(
    parameter DEPTH   = 64,
    parameter ADDR_W  = 6,
    parameter WIDTH   = 8,
    parameter LATENCY = 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  wire [WIDTH-1:0] array_rdata;

  fr_ram_array #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .WIDTH (WIDTH)
  ) u_array (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(array_rdata)
  );

  generate
    if (LATENCY == 2) begin : g_lat2
      reg [WIDTH-1:0] rdata_q;
      always @(posedge clk) rdata_q <= array_rdata;
      assign rdata = rdata_q;
    end else begin : g_lat1
      assign rdata = array_rdata;
    end
  endgenerate

endmodule
