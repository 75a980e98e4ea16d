# M26: reset value of the MBIST segment update data. The update register and
# everything decoded from it are left unmatched, so they sit in one partition
# with the registers that read them, and the proof has to show that the data
# is never read before the first segment write loads it.

[gold]
read_slang -I ../../../rtl/include ../../../rtl/mem/fr_mbist.v --top fr_mbist
prep -top fr_mbist

[gate]
read_slang -I ../../../rtl/include mutant/fr_mbist.v --top fr_mbist
prep -top fr_mbist

[match fr_mbist]
gold-nomatch upd_q
gold-nomatch upd_data_q
gold-nomatch wr_*
gold-nomatch run_go

# one partition, so the run costs one solver start
[collect fr_mbist]
group *

# The sby strategy keeps the gold registers unknown until reset, so only
# states reached from reset are compared. Three steps are enough for the proof,
# because the update flag is rewritten every cycle and rises only on the
# edge that loads the data.
[strategy sby]
use sby
engine smtbmc bitwuzla
depth 3
