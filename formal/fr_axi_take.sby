[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 2
cover: mode cover
cover: depth 2

[engines]
smtbmc bitwuzla

[script]
# Two steps cover every state and input: the copies start equal in any state
# and take one edge. fr_cg_enable.v stands in for the clock gates, so a gated
# flop loads at the clk edges where its enable is high.
read_slang -I . fr_cg_enable.v fr_axi_wr.v fr_axi_rd.v fr_axi_take_prop.sv --top fr_axi_take_prop
prep -flatten -top fr_axi_take_prop
tcl fr_cg_enable.tcl fr_axi_take_prop

[files]
../rtl/include/fr_pkt.vh
../rtl/include/fr_seg.vh
../rtl/include/fr_axi.vh
../rtl/axi/fr_axi_wr.v
../rtl/axi/fr_axi_rd.v
mutants/fr_cg_enable.v
mutants/fr_cg_enable.tcl
fr_axi_take_prop.sv
