// BIRA unit testbench: one engine per group, each fed its own repair maps by a player.
module fr_bira_tb #(
    parameter NUM_MEMS = 8,
    parameter [32*16-1:0] MEM_LIST = {32 * 16{1'b0}}
) (
    input wire go  /*verilator public_flat_rw*/,
    output wire finished  /*verilator public_flat_rw*/
);

  `include "fr_mem.vh"

  // The clocks and reset are made here rather than from cocotb: a clock input toggled through
  // the simulator interface makes Verilator evaluate every input-driven path twice a cycle.
  // Each group has its own clock, which stops once its player is done, so a group with few
  // or no maps costs no simulation time while the others run on.
  reg [FR_NUM_GROUPS-1:0] clk;
  reg rst_n;
  wire [FR_NUM_GROUPS-1:0] group_finished;

  initial begin
    clk   = {FR_NUM_GROUPS{1'b0}};
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #5 rst_n = 1'b1;
  end

  always #0.938 clk = ~clk & ~group_finished;

  genvar g;
  generate
    for (g = 0; g < FR_NUM_GROUPS; g = g + 1) begin : g_group
      fr_bira_tb_player #(
          .GROUP   (g),
          .NUM_MEMS(NUM_MEMS),
          .MEM_LIST(MEM_LIST)
      ) u_player (
          .clk     (clk[g]),
          .rst_n   (rst_n),
          .go      (go),
          .finished(group_finished[g])
      );
    end
  endgenerate

  assign finished = &group_finished;

endmodule
