[tasks]
modes
segments

[options]
mode prove

[engines]
abc pdr

[script]
modes: read_slang -D FORMAL -I . fr_wrap_cell.v fr_wrap.v fr_wrap_ref.sv fr_wrap_prop.sv --top fr_wrap_prop -G SIZE=0
segments: read_slang -D FORMAL -I . fr_wrap_cell.v fr_wrap.v fr_wrap_ref.sv fr_wrap_prop.sv --top fr_wrap_prop -G SIZE=1
prep -top fr_wrap_prop

[files]
../rtl/include/fr_pkt.vh
../rtl/scan/fr_wrap_cell.v
../rtl/scan/fr_wrap.v
fr_wrap_ref.sv
fr_wrap_prop.sv
