# M31: reset value of the MASK packet flag. The flag and the two mask flags
# it drives are left unmatched, with the compactor that reads them, and the
# proof has to show that they cannot reach a port before a committed CONFIG
# packet sets both mask flags again. The clock gates are latches on the node
# clock, so both copies are turned into a global-clock model first, and the
# initial values that clk2fflogic gives its sample registers are dropped so
# that the gold copy starts unknown everywhere. Even so an unchanged copy is
# reported different after five steps (stim_high_q), so this setup does not
# decide M31 yet.

[gold]
read_slang -I ../../../rtl/include ../../../rtl/wrap/fr_cg.v ../../../rtl/scan/fr_dcmp.v ../../../rtl/scan/fr_cmpt.v ../../../rtl/scan/fr_node_ring.v ../../../rtl/scan/fr_node.v --top fr_node
prep -flatten -top fr_node
clk2fflogic
setattr -unset init w:*

[gate]
read_slang -I ../../../rtl/include ../../../rtl/wrap/fr_cg.v ../../../rtl/scan/fr_dcmp.v ../../../rtl/scan/fr_cmpt.v ../../../rtl/scan/fr_node_ring.v mutant/fr_node.v --top fr_node
prep -flatten -top fr_node
clk2fflogic
setattr -unset init w:*

[match fr_node]
gold-nomatch pkt_mask_q
gold-nomatch mask_*
gold-nomatch response
gold-nomatch u_cmpt.*

[collect fr_node]
group *

[strategy sby]
use sby
engine abc pdr
depth 3
