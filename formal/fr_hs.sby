[tasks]
prove
resets
cover

[options]
multiclock on
prove: mode prove
resets: mode prove
cover: mode cover
cover: depth 55

[engines]
prove: abc pdr
resets: abc pdr
cover: smtbmc boolector

[script]
read_slang fr_rst_sync.v fr_sync2.v fr_hs.v --top fr_hs -G WIDTH=4 -G SLOW_DST=0
rename fr_hs fr_hs_fast
read_slang fr_rst_sync.v fr_sync2.v fr_hs.v --top fr_hs -G WIDTH=4 -G SLOW_DST=1
rename fr_hs fr_hs_slow
expose fr_hs_fast/src_peer_up fr_hs_slow/src_peer_up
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
