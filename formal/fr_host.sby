[tasks]
prove
cover

[options]
multiclock on
prove: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -D FORMAL -I . fr_cg.v fr_host_crc16.v fr_host_in.v fr_host_pack.v fr_host_cfg.v fr_host_tail.v fr_host_status.v fr_host.v fr_host_prop.sv --top fr_host_prop
prep -top fr_host_prop

[files]
../rtl/include/fr_pkt.vh
../rtl/include/fr_seg.vh
../rtl/include/fr_build.vh
../rtl/wrap/fr_cg.v
../rtl/scan/fr_host_crc16.v
../rtl/scan/fr_host_in.v
../rtl/scan/fr_host_pack.v
../rtl/scan/fr_host_cfg.v
../rtl/scan/fr_host_tail.v
../rtl/scan/fr_host_status.v
../rtl/scan/fr_host.v
fr_host_prop.sv
