// Thermometer of one skipped column of the collar
module fr_coll_therm #(
    parameter PHYS_W    = 66,
    parameter PCOL_BITS = 7,
    parameter BELOW     = 1
) (
    input  wire                 clk,
    input  wire                 skip_valid,
    input  wire [PCOL_BITS-1:0] skip,
    output wire [   PHYS_W-1:1] mark
);

  // With BELOW set, mark[k] tells that physical column k is at or below the
  // skip, or that there is no skip. Otherwise it tells that column k is at or
  // above a valid skip. Column 0 is left out.
  //
  // Columns are taken in groups of eight, and whether a whole group is marked
  // is registered. We do this because synthesis of the flat design ripples an
  // unregistered thermometer through one gate per column, which is too slow
  // from the repair register to the functional read data. The group register
  // follows the repair register one cycle late. No access sees that cycle,
  // because the chain shifts only while MBIST runs or reload holds repair-done
  // low, and both resume at least one cycle after the last shift.
  localparam LOW_BITS = 3;
  localparam GROUP_BITS = PCOL_BITS > LOW_BITS ? PCOL_BITS - LOW_BITS : 1;
  localparam GROUPS = ((PHYS_W - 1) >> LOW_BITS) + 1;

  genvar k;
  generate
    if (PCOL_BITS > LOW_BITS) begin : g_grouped
      localparam LOW_N = 1 << LOW_BITS;
      localparam GROUP_MAX = (1 << GROUP_BITS) - 1;
      wire [GROUP_BITS-1:0] skip_group = skip[PCOL_BITS-1:LOW_BITS];
      wire [LOW_BITS-1:0] skip_low = skip[LOW_BITS-1:0];
      wire [GROUPS-1:0] whole;
      wire [GROUPS-1:0] in_group;
      wire [LOW_N-1:0] low_mark;
      reg [GROUPS-1:0] whole_q;

      // whole groups, registered
      genvar g;
      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        localparam [GROUP_BITS-1:0] GROUP = g;
        assign in_group[g] = skip_valid && (skip_group == GROUP);
        if (BELOW != 0) begin : g_below
          if (g == GROUP_MAX) begin : g_last
            assign whole[g] = !skip_valid;
          end else begin : g_inner
            assign whole[g] = !skip_valid || (skip_group > GROUP);
          end
        end else begin : g_above
          if (g == 0) begin : g_first
            assign whole[g] = 1'b0;
          end else begin : g_inner
            assign whole[g] = skip_valid && (skip_group < GROUP);
          end
        end
      end

      always @(posedge clk) whole_q <= whole;

      // columns within the group of the skip
      genvar r;
      for (r = 0; r < LOW_N; r = r + 1) begin : g_low
        localparam [LOW_BITS-1:0] LOW = r;
        if (BELOW != 0) begin : g_below
          if (r == 0) begin : g_first
            assign low_mark[r] = 1'b1;
          end else begin : g_inner
            assign low_mark[r] = skip_low >= LOW;
          end
        end else begin : g_above
          if (r == LOW_N - 1) begin : g_last
            assign low_mark[r] = 1'b1;
          end else begin : g_inner
            assign low_mark[r] = skip_low <= LOW;
          end
        end
      end

      for (k = 1; k < PHYS_W; k = k + 1) begin : g_column
        assign mark[k] = whole_q[k>>LOW_BITS] || (in_group[k>>LOW_BITS] && low_mark[k&(LOW_N-1)]);
      end
    end else begin : g_direct
      for (k = 1; k < PHYS_W; k = k + 1) begin : g_column
        if (BELOW != 0) begin : g_below
          assign mark[k] = !skip_valid || (skip >= k);
        end else begin : g_above
          assign mark[k] = skip_valid && (skip <= k);
        end
      end
    end
  endgenerate

endmodule
