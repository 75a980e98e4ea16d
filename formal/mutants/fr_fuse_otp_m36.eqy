# M36: reset value of the OTP bit index. The index drives otp_bit directly, so
# the proof is expected to end in a counterexample at the port right after
# reset, while the strobes are low.

[gold]
read_slang -I ../../../rtl/include ../../../rtl/wrap/fr_rst_sync.v ../../../rtl/wrap/fr_sync2.v ../../../rtl/mem/fr_fuse_otp.v --top fr_fuse_otp
prep -top fr_fuse_otp

[gate]
read_slang -I ../../../rtl/include ../../../rtl/wrap/fr_rst_sync.v ../../../rtl/wrap/fr_sync2.v mutant/fr_fuse_otp.v --top fr_fuse_otp
prep -top fr_fuse_otp

[collect fr_fuse_otp]
group *

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 3
