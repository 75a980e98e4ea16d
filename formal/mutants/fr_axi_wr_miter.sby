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
prove: read_slang -D MATCH_STATE -I . fr_axi_wr.v fr_axi_wr_mutant.v fr_axi_wr_miter.sv --top fr_axi_wr_miter
bmc: read_slang -I . fr_axi_wr.v fr_axi_wr_mutant.v fr_axi_wr_miter.sv --top fr_axi_wr_miter
prep -flatten -top fr_axi_wr_miter

[files]
../../../rtl/include/fr_pkt.vh
../../../rtl/include/fr_seg.vh
../../../rtl/include/fr_axi.vh
../../../rtl/axi/fr_axi_wr.v
mutant/fr_axi_wr_mutant.v
../../../formal/mutants/fr_axi_wr_miter.sv
