module fr_node (
    clk,
    rst_n,
    node_index,
    ri_valid,
    ri_sop,
    ri_eop,
    ri_commit,
    ri_data,
    ro_valid,
    ro_sop,
    ro_eop,
    ro_commit,
    ro_data,
    core_shift,
    core_si,
    core_so,
    node_fail
);

`include "fr_pkt.vh"
`include "fr_build.vh"

  input wire clk;
  input wire rst_n;
  input wire [FR_NODE_IDX_W-1:0] node_index;

  // ring in
  input wire ri_valid;
  input wire ri_sop;
  input wire ri_eop;
  input wire ri_commit;
  input wire [FR_WORD_W-1:0] ri_data;

  // ring out
  output wire ro_valid;
  output wire ro_sop;
  output wire ro_eop;
  output wire ro_commit;
  output wire [FR_WORD_W-1:0] ro_data;

  // core chains
  output wire core_shift;
  output wire [FR_CHAINS-1:0] core_si;
  input wire [FR_CHAINS-1:0] core_so;

  output wire node_fail;

endmodule
