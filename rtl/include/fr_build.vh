// Build options, set by the file list of each build

`ifdef FR_NO_COMPARE
localparam FR_HAS_COMPARE = 0;
`else
localparam FR_HAS_COMPARE = 1;
`endif

`ifdef FR_RELOAD_ONLY
localparam FR_HAS_PROGRAM = 0;
`else
localparam FR_HAS_PROGRAM = 1;
`endif

`ifdef FR_NO_ROW_REPAIR
localparam FR_HAS_ROW_REPAIR = 0;
`else
localparam FR_HAS_ROW_REPAIR = 1;
`endif
