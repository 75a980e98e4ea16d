[tasks]
prove_bits
prove_length
prove_same
prove_done: cfg_mutant
bmc
ring_bmc
lb_bmc: cfg_mutant

[options]
prove_bits: mode prove
prove_bits: timeout 170
prove_bits: depth 2
prove_length: mode prove
prove_length: timeout 170
prove_length: depth 2
prove_same: mode prove
prove_same: timeout 170
prove_same: depth 2
prove_done: mode prove
prove_done: timeout 170
prove_done: depth 2
bmc: mode bmc
bmc: depth 20
ring_bmc: mode bmc
ring_bmc: depth 20
lb_bmc: mode bmc
lb_bmc: depth 20

[engines]
smtbmc bitwuzla

[script]
# fr_cg_enable.v stands in for the clock gate wrapper, nothing else is
# replaced: every flop behind a gate loads at the clk edges where the gate
# enable is high, which is what the latch gate does at the cycle level.
prove_bits: read_slang -D MATCH_STATE -D GEO_BITS -D RING_RETURN -I . fr_cg_enable.v fr_host_crc16.v fr_host_in.v fr_host_pack.v fr_host_cfg.v fr_host_tail.v fr_host_status.v fr_host_src.v fr_host.v fr_host_mutant.v fr_host_miter.sv --top fr_host_miter
prove_length: read_slang -D MATCH_STATE -D GEO_PATTERN_LEN -I . fr_cg_enable.v fr_host_crc16.v fr_host_in.v fr_host_pack.v fr_host_cfg.v fr_host_tail.v fr_host_status.v fr_host_src.v fr_host.v fr_host_mutant.v fr_host_miter.sv --top fr_host_miter
prove_same: read_slang -D MATCH_STATE -I . fr_cg_enable.v fr_host_crc16.v fr_host_in.v fr_host_pack.v fr_host_cfg.v fr_host_tail.v fr_host_status.v fr_host_src.v fr_host.v fr_host_mutant.v fr_host_miter.sv --top fr_host_miter
prove_done: read_slang -D MATCH_STATE -D GEO_DONE -D LB_FREE -I . fr_cg_enable.v fr_host_crc16.v fr_host_in.v fr_host_pack.v fr_host_cfg.v fr_host_cfg_mutant.v fr_host_tail.v fr_host_status.v fr_host_src.v fr_host.v fr_host_mutant.v fr_host_miter.sv --top fr_host_miter
bmc: read_slang -I . fr_cg_enable.v fr_host_crc16.v fr_host_in.v fr_host_pack.v fr_host_cfg.v fr_host_tail.v fr_host_status.v fr_host_src.v fr_host.v fr_host_mutant.v fr_host_miter.sv --top fr_host_miter
ring_bmc: read_slang -D RING_RETURN -I . fr_cg_enable.v fr_host_crc16.v fr_host_in.v fr_host_pack.v fr_host_cfg.v fr_host_tail.v fr_host_status.v fr_host_src.v fr_host.v fr_host_mutant.v fr_host_miter.sv --top fr_host_miter
lb_bmc: read_slang -D LB_FREE -I . fr_cg_enable.v fr_host_crc16.v fr_host_in.v fr_host_pack.v fr_host_cfg.v fr_host_cfg_mutant.v fr_host_tail.v fr_host_status.v fr_host_src.v fr_host.v fr_host_mutant.v fr_host_miter.sv --top fr_host_miter
prep -flatten -top fr_host_miter
memory_map
tcl fr_cg_enable.tcl fr_host_miter

[files]
../../../rtl/include/fr_pkt.vh
../../../rtl/include/fr_seg.vh
../../../rtl/include/fr_axi.vh
../../../rtl/include/fr_build.vh
../../../rtl/scan/fr_host_crc16.v
../../../rtl/scan/fr_host_in.v
../../../rtl/scan/fr_host_pack.v
../../../rtl/scan/fr_host_cfg.v
../../../rtl/scan/fr_host_tail.v
../../../rtl/scan/fr_host_status.v
../../../rtl/scan/fr_host_src.v
../../../rtl/scan/fr_host.v
mutant/fr_host_mutant.v
cfg_mutant: mutant/fr_host_cfg_mutant.v
../../../formal/mutants/fr_cg_enable.v
../../../formal/mutants/fr_cg_enable.tcl
../../../formal/mutants/fr_host_miter.sv
