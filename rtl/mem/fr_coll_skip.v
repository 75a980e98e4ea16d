// Column skip decode of the collar: the source of every physical column
module fr_coll_skip #(
    parameter PHYS_W    = 66,
    parameter PCOL_BITS = 7
) (
    input  wire                 clk,
    input  wire                 c0_valid,
    input  wire [PCOL_BITS-1:0] c0,
    input  wire                 c1_valid,
    input  wire [PCOL_BITS-1:0] c1,
    output wire [   PHYS_W-1:1] keep,
    output wire [   PHYS_W-1:1] step1,
    output wire [   PHYS_W-1:1] step2
);

  // Physical column k keeps logical bit k up to c0, takes bit k - 1 between
  // c0 and c1, and bit k - 2 from c1 up. The skipped columns themselves get a
  // copy of a neighbour. Logical bit i reads through the selects of column
  // i + 1, so one decode serves both paths. The selects are one-hot because
  // c0 < c1 and c1 is valid only with c0, and column 0 always keeps its bit.
  fr_coll_therm #(
      .PHYS_W   (PHYS_W),
      .PCOL_BITS(PCOL_BITS),
      .BELOW    (1)
  ) u_therm0 (
      .clk       (clk),
      .skip_valid(c0_valid),
      .skip      (c0),
      .mark      (keep)
  );

  fr_coll_therm #(
      .PHYS_W   (PHYS_W),
      .PCOL_BITS(PCOL_BITS),
      .BELOW    (0)
  ) u_therm1 (
      .clk       (clk),
      .skip_valid(c1_valid),
      .skip      (c1),
      .mark      (step2)
  );

  // We decode step1 as below rather than as ~(keep | step2). With both forms
  // equal, synthesis folds the NOR into every column mux and duplicates it
  // there. The two differ only when c1 is valid without c0, which the
  // specification leaves undefined.
  assign step1 = {(PHYS_W - 1) {c0_valid || c1_valid}} & ~({(PHYS_W - 1) {c0_valid}} & keep) & ~step2;

endmodule
