[tasks]
prove
cover

[options]
multiclock on
prove: mode prove
cover: mode cover
cover: depth 60

[engines]
# One output, the OR of the assertions, and pdr's second -l turns off the
# anytime schedule that sby asks for. That schedule gives each output a time
# slice, so the search depended on machine load, and one loaded run was still
# going after 40 minutes where others proved in seconds.
prove: abc orpos; pdr -l
cover: smtbmc boolector

[script]
read_slang -D FORMAL -I . fr_cg.v fr_host_crc16.v fr_host_in.v fr_host_pack.v fr_host_cfg.v fr_host_tail.v fr_host_status.v fr_host_src.v fr_host.v fr_host_prop.sv --top fr_host_prop
prep -top fr_host_prop

[files]
../rtl/include/fr_pkt.vh
../rtl/include/fr_seg.vh
../rtl/include/fr_axi.vh
../rtl/include/fr_build.vh
../rtl/wrap/fr_cg.v
../rtl/scan/fr_host_crc16.v
../rtl/scan/fr_host_in.v
../rtl/scan/fr_host_pack.v
../rtl/scan/fr_host_cfg.v
../rtl/scan/fr_host_tail.v
../rtl/scan/fr_host_status.v
../rtl/scan/fr_host_src.v
../rtl/scan/fr_host.v
fr_host_prop.sv
