[tasks]
prove
resets
cover

[options]
multiclock on
prove: mode prove
resets: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
resets: abc pdr
cover: smtbmc boolector

[script]
read_slang fr_rst_sync.v fr_sync2.v fr_hs.v --top fr_hs -G WIDTH=4
read_verilog -sv -formal fr_hs_prop.sv
prove: chparam -set RESETS 0 fr_hs_prop
resets: chparam -set RESETS 1 fr_hs_prop
cover: chparam -set RESETS 1 fr_hs_prop
prep -top fr_hs_prop

[files]
../rtl/wrap/fr_rst_sync.v
../rtl/wrap/fr_sync2.v
../rtl/wrap/fr_hs.v
fr_hs_prop.sv
