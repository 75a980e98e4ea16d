[tasks]
otp
chain
chain_program_reload
cover

[options]
otp: timeout 900
otp: depth 6
chain: timeout 900
chain_program_reload: timeout 900
chain_program_reload: mode prove
cover: timeout 1200
otp: mode prove
chain: mode prove
cover: mode cover
# A program pulse needs a reload, a step end and a record built first, so it
# comes near step 214. Checking starts at step 200 to keep the run short.
cover: depth 220
cover: skip 200

[engines]
# k-induction, strengthened by the helper invariants of the harness
otp: smtbmc yices
chain: abc pdr
chain_program_reload: abc pdr
cover: smtbmc yices

[script]
otp: read_slang -D FORMAL -I . fr_rst_sync.v fr_sync2.v fr_fuse_otp.v fr_fuse_chain.v fr_fuse_seq.v fr_fuse.v fr_fuse_prop.sv --top fr_fuse_prop -G PROPERTY=0
chain: read_slang -D FORMAL -I . fr_rst_sync.v fr_sync2.v fr_fuse_otp.v fr_fuse_chain.v fr_fuse_seq.v fr_fuse.v fr_fuse_prop.sv --top fr_fuse_prop -G PROPERTY=1
chain_program_reload: read_slang -D FORMAL -I . fr_rst_sync.v fr_sync2.v fr_fuse_otp.v fr_fuse_chain.v fr_fuse_seq.v fr_fuse.v fr_fuse_prop.sv --top fr_fuse_prop -G PROPERTY=3
cover: read_slang -D FORMAL -I . fr_rst_sync.v fr_sync2.v fr_fuse_otp.v fr_fuse_chain.v fr_fuse_seq.v fr_fuse.v fr_fuse_prop.sv --top fr_fuse_prop -G PROPERTY=2
prep -top fr_fuse_prop

[files]
# the reduced header, from formal/Makefile
fr_mem.vh $FR_FUSE_MEM_VH
../rtl/include/fr_seg.vh
../rtl/include/fr_build.vh
../rtl/include/fr_mem_fn.vh
../rtl/wrap/fr_rst_sync.v
../rtl/wrap/fr_sync2.v
../rtl/mem/fr_fuse_otp.v
../rtl/mem/fr_fuse_chain.v
../rtl/mem/fr_fuse_seq.v
../rtl/mem/fr_fuse.v
fr_fuse_prop.sv
