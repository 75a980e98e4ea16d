// Thermometer of one skipped column of the collar
(* keep_hierarchy *)
module fr_coll_therm #(
    parameter PHYS_W    = 66,
    parameter PCOL_BITS = 7,
    parameter BELOW     = 1
) (
    input  wire                 skip_valid,
    input  wire [PCOL_BITS-1:0] skip,
    output wire [   PHYS_W-1:1] mark
);

  // With BELOW set, mark[k] tells that physical column k is at or below the
  // skip, or that there is no skip. Otherwise it tells that column k is at or
  // above a valid skip. Column 0 is left out.
  genvar k;
  generate
    for (k = 1; k < PHYS_W; k = k + 1) begin : g_column
      if (BELOW != 0) begin : g_below
        assign mark[k] = !skip_valid || (skip >= k);
      end else begin : g_above
        assign mark[k] = skip_valid && (skip <= k);
      end
    end
  endgenerate

endmodule
