# ASAP7 cell counts and setup slack per unit (RVT, slow corner); run from the repository root with make synth

UNITS := fr_host fr_node fr_cap fr_tap fr_mbist fr_bira fr_fuse
COLLAR := -G ROWS=256 -G ROW_BITS=8 -G COL_BITS=2 -G WIDTH=64 -G PCOL_BITS=7 -G LATENCY=1 --blackboxed-module fr_ram_array
ROOT := $(abspath ..)
export TMPDIR := /tmp

.PHONY: all $(UNITS) fr_coll
all: $(UNITS) fr_coll

$(UNITS):
	@cd $(ROOT) && bash syn/synth_unit.sh $@ && bash syn/timing_unit.sh $@

# The collar's own recipe keeps the column-skip decode as its own module, as the
# RTL asks, which is the count held against the collar target.
fr_coll:
	@cd $(ROOT) && bash syn/synth_unit.sh fr_coll $(COLLAR) && bash syn/timing_unit.sh fr_coll
	@cd $(ROOT) && yosys -q -l build/syn/coll_ys.log -s syn/coll.ys > /dev/null && \
	  echo "fr_coll (syn/coll.ys): $$(awk '/cells$$/ {n = $$1} END {print n}' build/syn/coll_ys.log) cells"
