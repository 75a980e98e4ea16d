[tasks]
prove
bmc
ring_prove prove ring
ring_bmc bmc ring

[options]
multiclock on
prove: mode prove
prove: timeout 180
bmc: mode bmc
bmc: depth 16

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
ring: read_slang -D FORMAL -D RING_RETURN -I . fr_cg.v fr_host_crc16.v fr_host_in.v fr_host_pack.v fr_host_cfg.v fr_host_tail.v fr_host_status.v fr_host.v fr_host_mutant.v fr_host_miter.sv --top fr_host_miter
~ring: read_slang -D FORMAL -I . fr_cg.v fr_host_crc16.v fr_host_in.v fr_host_pack.v fr_host_cfg.v fr_host_tail.v fr_host_status.v fr_host.v fr_host_mutant.v fr_host_miter.sv --top fr_host_miter
prep -top fr_host_miter
# Registers without a reset start at zero in both copies, so the two only
# differ where the mutant does.
setundef -zero -init

[files]
../../../rtl/include/fr_pkt.vh
../../../rtl/include/fr_seg.vh
../../../rtl/include/fr_build.vh
../../../rtl/wrap/fr_cg.v
../../../rtl/scan/fr_host_crc16.v
../../../rtl/scan/fr_host_in.v
../../../rtl/scan/fr_host_pack.v
../../../rtl/scan/fr_host_cfg.v
../../../rtl/scan/fr_host_tail.v
../../../rtl/scan/fr_host_status.v
../../../rtl/scan/fr_host.v
mutant/fr_host_mutant.v
../../../formal/mutants/fr_host_miter.sv
