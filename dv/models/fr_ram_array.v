// SRAM array model with stuck-at cells, settable from the testbench
module fr_ram_array #(
    parameter DEPTH  = 64,
    parameter ADDR_W = 6,
    parameter WIDTH  = 8,
    parameter FAULTS = 16
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // fault table, entry i forces bit fault_bit[i] of word fault_addr[i]
  reg [ADDR_W-1:0] fault_addr[0:FAULTS-1];
  reg [7:0] fault_bit[0:FAULTS-1];
  reg [FAULTS-1:0] fault_value;
  reg [FAULTS-1:0] fault_enable;

  reg [WIDTH-1:0] stuck_mask;
  reg [WIDTH-1:0] stuck_value;
  integer f;

  initial begin
    fault_enable = {FAULTS{1'b0}};
    fault_value  = {FAULTS{1'b0}};
    for (f = 0; f < FAULTS; f = f + 1) begin
      fault_addr[f] = {ADDR_W{1'b0}};
      fault_bit[f]  = 8'd0;
    end
  end

  // the stuck cells are looked up at a read only, which keeps the model out of every settle
  always @(posedge clk) begin
    if (en && we) mem[addr] <= wdata;
    if (en && !we) begin
      stuck_mask  = {WIDTH{1'b0}};
      stuck_value = {WIDTH{1'b0}};
      for (f = 0; f < FAULTS; f = f + 1)
      if (fault_enable[f] && fault_addr[f] == addr && fault_bit[f] < WIDTH) begin
        stuck_mask  = stuck_mask | ({{(WIDTH - 1) {1'b0}}, 1'b1} << fault_bit[f]);
        stuck_value = stuck_value | ({{(WIDTH - 1) {1'b0}}, fault_value[f]} << fault_bit[f]);
      end
      rdata <= (mem[addr] & ~stuck_mask) | stuck_value;
    end
  end

endmodule
