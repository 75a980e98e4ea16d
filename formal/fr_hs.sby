[tasks]
prove
resets

[options]
multiclock on
mode prove
# A reset of either side in mid-transfer can deliver an update twice, or
# deliver data the source never handed over (see the test plan). This task
# is kept as an expected failure until the wrapper is changed.
resets: expect fail

[engines]
abc pdr

[script]
prove: read_slang -D FORMAL fr_sync2.v fr_hs.v fr_hs_prop.sv --top fr_hs_prop -G RESETS=0
resets: read_slang -D FORMAL fr_sync2.v fr_hs.v fr_hs_prop.sv --top fr_hs_prop -G RESETS=1
prep -top fr_hs_prop

[files]
../rtl/wrap/fr_sync2.v
../rtl/wrap/fr_hs.v
fr_hs_prop.sv
