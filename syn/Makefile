# ASAP7 cell counts and setup slack of every unit and of fr_top (RVT, slow corner); run from the repository root with make synth

ROOT := $(abspath ..)
export TMPDIR := /tmp
export FR_SYN_OUT ?= build

# Units are built with the default memory list of fr_top, so that the memory
# units are sized as they are in the design. fr_bira and fr_grp take group 1,
# which holds the 144-bit memory.
MEM_LIST := 512'h00000000_00000000_00000000_00000000_00000000_00000000_00000000_00000000_06082020_07104100_05482040_04202200_02902080_03203400_01202010_00402100
ARGS_fr_mbist := -G "MEM_LIST=$(MEM_LIST)"
ARGS_fr_fuse := -G "MEM_LIST=$(MEM_LIST)"
ARGS_fr_bira := -G GROUP=1 -G "MEM_LIST=$(MEM_LIST)"
ARGS_fr_grp := -G GROUP=1 -G "MEM_LIST=$(MEM_LIST)"
ARGS_fr_coll := -G ROWS=256 -G ROW_BITS=8 -G COL_BITS=2 -G WIDTH=64 -G PCOL_BITS=7 -G LATENCY=1
ARGS_fr_wrap := -G NUM_IN=64 -G NUM_OUT=64

UNITS := fr_host fr_node fr_wrap fr_cap fr_lbist fr_tap fr_axi fr_mbist fr_coll fr_grp fr_bira fr_fuse fr_top

.PHONY: all summary $(UNITS)
all: $(UNITS)
	@$(MAKE) --no-print-directory summary

$(UNITS):
	@cd $(ROOT) && bash syn/synth_unit.sh $@ $(ARGS_$@) && bash syn/timing_unit.sh $@

summary:
	@cd $(ROOT) && bash syn/summary.sh $(UNITS)
