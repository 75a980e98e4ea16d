[tasks]
bmc
cover
prove

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 13

[engines]
prove: smtbmc yices
bmc: abc bmc3
cover: smtbmc boolector

[script]
prove: read_slang -D FORMAL -D FR_NODE_RING_INDUCTION fr_node_ring.v fr_node_ring_prop.sv --top fr_node_ring_prop
~prove: read_slang -D FORMAL fr_node_ring.v fr_node_ring_prop.sv --top fr_node_ring_prop
prep -top fr_node_ring_prop

[files]
../rtl/scan/fr_node_ring.v
fr_node_ring_prop.sv
