// Column shift decode of the collar: the source of every physical column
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
  // i + 1, so one decode serves both data paths, and column 0 always keeps
  // its bit.
  //
  // Columns are taken in groups of eight. Per group we register whether it is
  // kept at its first column, double-stepped at its last column, or either
  // as a whole, and per position within a group whether it is kept or
  // double-stepped in the group of c0 or c1. Each select is then one gate of
  // these flags, so every column mux maps to one AND-OR gate that both data
  // paths share.
  localparam LOW_BITS = PCOL_BITS > 3 ? 3 : PCOL_BITS - 1;
  localparam LOW_N = 1 << LOW_BITS;
  localparam GROUP_BITS = PCOL_BITS - LOW_BITS;
  localparam GROUP_MAX = (1 << GROUP_BITS) - 1;
  localparam GROUPS = ((PHYS_W - 1) >> LOW_BITS) + 1;

  wire [GROUP_BITS-1:0] c0_group = c0[PCOL_BITS-1:LOW_BITS];
  wire [LOW_BITS-1:0] c0_low = c0[LOW_BITS-1:0];
  wire [GROUP_BITS-1:0] c1_group = c1[PCOL_BITS-1:LOW_BITS];
  wire [LOW_BITS-1:0] c1_low = c1[LOW_BITS-1:0];

  // group flags
  // keep_on[g]: no c0, or c0 lies in group g or above
  // step2_on[g + 1]: c1 is valid and lies in group g or below
  // outside[g]: group g is kept or double-stepped as a whole
  // The flags follow the repair register one cycle late. No access sees that
  // cycle, because the chain shifts only while MBIST runs or reload holds
  // repair-done low, and both resume at least one cycle after the last shift.
  wire [GROUPS:0] keep_on;
  wire [GROUPS:0] step2_on;
  wire [GROUPS-1:0] outside;

  // Group 0 is always at or below c0 and never double-stepped as a whole. We
  // still drive both of its flags from flops, c0_valid and the disallowed
  // c1_valid && !c0_valid, so that its columns map like every other group.
  reg step2_none_q;

  always @(posedge clk) step2_none_q <= c1_valid && !c0_valid;

  assign keep_on[0]  = c0_valid;
  assign step2_on[0] = step2_none_q;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      localparam [GROUP_BITS:0] GROUP = g;
      reg keep_on_q;
      reg step2_on_q;
      reg outside_q;

      // The outside flag repeats keep_on[g + 1] || step2_on[g]. We register
      // it on its own so that step1 is no function of keep and step2, which
      // would let synthesis fold the step1 decode into each column mux.
      if (g == 0) begin : g_bottom
        always @(posedge clk) begin
          keep_on_q  <= !c0_valid || ({1'b0, c0_group} > GROUP);
          step2_on_q <= c1_valid && ({1'b0, c1_group} <= GROUP);
          outside_q  <= !c0_valid || ({1'b0, c0_group} > GROUP);
        end
      end else if (g < GROUPS - 1) begin : g_inner
        always @(posedge clk) begin
          keep_on_q <= !c0_valid || ({1'b0, c0_group} > GROUP);
          step2_on_q <= c1_valid && ({1'b0, c1_group} <= GROUP);
          outside_q  <= !c0_valid || ({1'b0, c0_group} > GROUP) || (c1_valid && ({1'b0, c1_group} < GROUP));
        end
      end else begin : g_top
        // no allowed c0 or c1 lies above the last group
        always @(posedge clk) begin
          keep_on_q  <= !c0_valid;
          step2_on_q <= c1_valid;
          outside_q  <= !c0_valid || (c1_valid && ({1'b0, c1_group} < GROUP));
        end
      end

      assign keep_on[g+1]  = keep_on_q;
      assign step2_on[g+1] = step2_on_q;
      assign outside[g]    = outside_q;
    end
  endgenerate

  // positions within the group of a skip
  wire [LOW_N-1:0] keep_low;
  wire [LOW_N-1:0] step2_low;

  assign keep_low[0] = 1'b1;
  assign step2_low[LOW_N-1] = 1'b1;

  genvar r;
  generate
    for (r = 1; r < LOW_N; r = r + 1) begin : g_low
      localparam [LOW_BITS-1:0] LOW = r;
      localparam [LOW_BITS-1:0] LOW_BELOW = r - 1;
      reg keep_low_q;
      reg step2_low_q;

      always @(posedge clk) begin
        keep_low_q  <= c0_low >= LOW;
        step2_low_q <= c1_low <= LOW_BELOW;
      end

      assign keep_low[r] = keep_low_q;
      assign step2_low[r-1] = step2_low_q;
    end
  endgenerate

  // column selects
  // The flag of the next group towards the marked side implies the group's
  // own flag, so the first column of a group keeps by its own group flag and
  // the last one double-steps by it.
  genvar k;
  generate
    for (k = 1; k < PHYS_W; k = k + 1) begin : g_column
      localparam G = k >> LOW_BITS;
      localparam R = k & (LOW_N - 1);
      wire keep_part = keep_on[G] && keep_low[R];
      wire step2_part = step2_on[G+1] && step2_low[R];

      if (R == 0) begin : g_first
        assign keep[k] = keep_on[G];
      end else begin : g_keep
        assign keep[k] = keep_on[G+1] || keep_part;
      end

      if (R == LOW_N - 1) begin : g_last
        assign step2[k] = step2_on[G+1];
      end else begin : g_step2
        assign step2[k] = step2_on[G] || step2_part;
      end

      assign step1[k] = !(outside[G] || keep_part || step2_part);
    end
  endgenerate

endmodule
