# M11 and M23: reset values of the latency-2 compare enable and row. Both
# registers drive fr_mbist ports directly (mb_rd2_en, mb_rd2_row), so leaving
# them unmatched cannot hide the change, and the run is expected to end in a
# counterexample at that port in the first cycle after reset.

[gold]
read_slang -I ../../../rtl/include ../../../rtl/mem/fr_mbist.v --top fr_mbist
prep -top fr_mbist

[gate]
read_slang -I ../../../rtl/include mutant/fr_mbist.v --top fr_mbist
prep -top fr_mbist

[match fr_mbist]
gold-nomatch rd2_en_q
gold-nomatch rd2_row_q

# one partition, so the run costs one solver start
[collect fr_mbist]
group *

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 3
