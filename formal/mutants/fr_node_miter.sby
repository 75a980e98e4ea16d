[tasks]
prove_mask
prove_same
bmc

[options]
prove_mask: mode prove
prove_mask: timeout 170
prove_mask: depth 2
prove_same: mode prove
prove_same: timeout 170
prove_same: depth 2
bmc: mode bmc
bmc: depth 24

[engines]
prove_mask: smtbmc bitwuzla
prove_same: smtbmc bitwuzla
bmc: smtbmc bitwuzla

[script]
# fr_cg_enable.v stands in for the clock gate wrapper, nothing else is
# replaced: every flop behind a gate loads at the clk edges where the gate
# enable is high, which is what the latch gate does at the cycle level.
prove_mask: read_slang -D MATCH_STATE -D M31_MASK -I . fr_cg_enable.v fr_dcmp.v fr_cmpt.v fr_node_ring.v fr_node.v fr_node_mutant.v fr_node_miter.sv --top fr_node_miter
prove_same: read_slang -D MATCH_STATE -I . fr_cg_enable.v fr_dcmp.v fr_cmpt.v fr_node_ring.v fr_node.v fr_node_mutant.v fr_node_miter.sv --top fr_node_miter
bmc: read_slang -I . fr_cg_enable.v fr_dcmp.v fr_cmpt.v fr_node_ring.v fr_node.v fr_node_mutant.v fr_node_miter.sv --top fr_node_miter
prep -flatten -top fr_node_miter
tcl fr_cg_enable.tcl fr_node_miter

[files]
../../../rtl/include/fr_pkt.vh
../../../rtl/include/fr_build.vh
../../../rtl/include/fr_dcmp_table.vh
../../../rtl/scan/fr_dcmp.v
../../../rtl/scan/fr_cmpt.v
../../../rtl/scan/fr_node_ring.v
../../../rtl/scan/fr_node.v
mutant/fr_node_mutant.v
../../../formal/mutants/fr_cg_enable.v
../../../formal/mutants/fr_cg_enable.tcl
../../../formal/mutants/fr_node_miter.sv
