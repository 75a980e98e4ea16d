[tasks]
otp
chain
chain_program_reload
cover

[options]
otp: timeout 900
chain: timeout 900
chain_program_reload: timeout 900
chain_program_reload: mode prove
# A START accepted while a PROGRAM with RELOAD is still programming lets the
# reload shift the repair chain in the middle of a step (see the test plan).
chain_program_reload: expect fail
cover: timeout 900
otp: mode prove
chain: mode prove
cover: mode cover
cover: depth 250

[engines]
otp: abc pdr
chain: abc pdr
chain_program_reload: abc pdr
cover: smtbmc boolector

[script]
otp: read_slang -D FORMAL -I . fr_fuse_otp.v fr_fuse_chain.v fr_fuse_seq.v fr_fuse.v fr_fuse_prop.sv --top fr_fuse_prop -G PROPERTY=0
chain: read_slang -D FORMAL -I . fr_fuse_otp.v fr_fuse_chain.v fr_fuse_seq.v fr_fuse.v fr_fuse_prop.sv --top fr_fuse_prop -G PROPERTY=1
chain_program_reload: read_slang -D FORMAL -I . fr_fuse_otp.v fr_fuse_chain.v fr_fuse_seq.v fr_fuse.v fr_fuse_prop.sv --top fr_fuse_prop -G PROPERTY=3
cover: read_slang -D FORMAL -I . fr_fuse_otp.v fr_fuse_chain.v fr_fuse_seq.v fr_fuse.v fr_fuse_prop.sv --top fr_fuse_prop -G PROPERTY=2
prep -top fr_fuse_prop

[files]
../build/formal/reduced/fr_mem.vh
../rtl/include/fr_seg.vh
../rtl/include/fr_build.vh
../rtl/include/fr_mem_fn.vh
../rtl/mem/fr_fuse_otp.v
../rtl/mem/fr_fuse_chain.v
../rtl/mem/fr_fuse_seq.v
../rtl/mem/fr_fuse.v
fr_fuse_prop.sv
