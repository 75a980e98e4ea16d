[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 2
prove: timeout 170
bmc: mode bmc
bmc: depth 20

[engines]
smtbmc bitwuzla

[script]
# fr_cg_enable.v stands in for the clock gate of the W register, which then
# loads at the clk edges where its enable is high.
prove: read_slang -D MATCH_STATE -I . fr_cg_enable.v fr_axi_wr.v fr_axi_wr_mutant.v fr_axi_wr_miter.sv --top fr_axi_wr_miter
bmc: read_slang -I . fr_cg_enable.v fr_axi_wr.v fr_axi_wr_mutant.v fr_axi_wr_miter.sv --top fr_axi_wr_miter
prep -flatten -top fr_axi_wr_miter
tcl fr_cg_enable.tcl fr_axi_wr_miter

[files]
../../../rtl/include/fr_pkt.vh
../../../rtl/include/fr_seg.vh
../../../rtl/include/fr_axi.vh
../../../rtl/axi/fr_axi_wr.v
mutant/fr_axi_wr_mutant.v
../../../formal/mutants/fr_cg_enable.v
../../../formal/mutants/fr_cg_enable.tcl
../../../formal/mutants/fr_axi_wr_miter.sv
