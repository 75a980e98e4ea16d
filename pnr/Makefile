# Place and route of every Froe-DFT unit with the OpenROAD flow scripts; run from the repository root with make pnr

ROOT := $(abspath ..)
export TMPDIR := /tmp
export FR_PNR_DIR ?= $(ROOT)/build/pnr
export FR_ROOT := $(ROOT)
export FR_SYN_OUT := $(FR_PNR_DIR)
FLOW_HOME ?= $(error FLOW_HOME must point to OpenROAD-flow-scripts)
NUM_CORES ?= 2

# The whole fr_top is far past what one layout run handles in reasonable time
# and memory, so the layout goes unit by unit, each in its make synth
# configuration. fr_node carries its fr_dcmp and fr_cmpt.
UNITS := fr_coll fr_grp fr_cap fr_lbist fr_node fr_wrap fr_mbist fr_fuse fr_tap fr_host fr_bira fr_axi

# The flow's makefile finds some of a step's outputs only once the step has run, so it runs
# serially even when make pnr is given -j; NUM_CORES sets its threads.
FLOW := $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/pnr/config.mk \
  WORK_HOME=$(FR_PNR_DIR)/flow NUM_CORES=$(NUM_CORES)

PYTHON ?= python3

.PHONY: all gate summary $(UNITS)
all:
	@$(MAKE) --no-print-directory -k $(UNITS) gate; status=$$?; \
	  $(MAKE) --no-print-directory summary; summary=$$?; exit $$((status || summary))

# Netlist from make synth. Tie cells and port buffers are added as the flow's
# own synthesis would, because layout needs a cell behind every constant and
# every port driven straight from another port. Any change to the RTL, the
# synthesis recipe or the flow configuration redoes the netlist and the layout.
$(FR_PNR_DIR)/netlist/%.v: $(wildcard $(ROOT)/rtl/*/*.v $(ROOT)/rtl/include/*.vh $(ROOT)/syn/*) $(ROOT)/pnr/config.mk
	$(MAKE) -C $(ROOT)/syn $*
	@mkdir -p $(FR_PNR_DIR)/netlist
	yosys -q -l $(FR_PNR_DIR)/netlist/$*.log -p "read_liberty -lib $$(bash $(ROOT)/syn/asap7_libs.sh)/*.lib; \
	  read_verilog $(FR_PNR_DIR)/syn/$*.v; hierarchy -top $*; \
	  hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L; \
	  splitnets -ports; insbuf -buf BUFx2_ASAP7_75t_R A Y; opt_clean -purge; \
	  write_verilog -noattr -noexpr $@"

$(UNITS): %: $(FR_PNR_DIR)/netlist/%.v
	@mkdir -p $(FR_PNR_DIR)/flow
	@date +%s > $(FR_PNR_DIR)/$*.start
	$(FLOW) FR_UNIT=$*
	@echo $$(( $$(date +%s) - $$(cat $(FR_PNR_DIR)/$*.start) )) > $(FR_PNR_DIR)/$*.seconds
	FR_UNIT=$* FR_RESULTS=$(FR_PNR_DIR)/flow/results/asap7/$*/base FR_REPORTS=$(FR_PNR_DIR)/flow/reports/asap7/$*/base \
	  FLOW_HOME=$(FLOW_HOME) openroad -no_init -no_splash -exit $(ROOT)/pnr/check.tcl > $(FR_PNR_DIR)/$*.check.log 2>&1; \
	  status=$$?; grep '^result' $(FR_PNR_DIR)/$*.check.log | sed 's/^/$*: /'; exit $$status

# The synthesized fr_top at two nodes and the small memory list, from X, in Icarus
gate:
	cd $(ROOT) && FR_BUILD_DIR=$(FR_PNR_DIR)/sim $(PYTHON) -m pytest -q -rA -m regression dv/tests/test_gate_level.py

summary:
	@bash $(ROOT)/pnr/summary.sh $(UNITS)
