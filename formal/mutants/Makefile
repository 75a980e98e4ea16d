# Equivalence proofs of surviving mutants. Each target writes the mutated copy
# of its unit into the build folder from the mutant table, then runs the proof
# there. The control targets plant a fault that does change the ports, on a
# nearby line or on top of the mutant, and must end with the same setup
# reporting a difference.

ROOT := ../..
BUILD := $(abspath $(ROOT)/build/eqy)
PYTHON ?= python3
EQY ?= eqy
SBY ?= sby
export TMPDIR := /tmp

# M17 and M19 are not decided (M17 differs at fr_host's own ports unless the
# ring returns only what the head sent); their targets stay for further work
# and are not part of all.
PROVED := M26
OPEN := M17 M19
CONTROLS := M17-control M19-control M26-control M26-gating

.PHONY: all controls clean $(PROVED) $(OPEN) $(CONTROLS)

all: $(PROVED) controls
	@echo "eqy: $(words $(PROVED)) mutants proved equivalent, $(words $(CONTROLS)) controls caught"

controls: $(CONTROLS)

# fr_mbist: eqy over the whole unit
M26:
	rm -rf $(BUILD)/$@ && mkdir -p $(BUILD)/$@
	$(PYTHON) mutate.py --id M26 --out $(BUILD)/$@/mutant/fr_mbist.v
	cp fr_mbist_m26.eqy $(BUILD)/$@/run.eqy
	cd $(BUILD)/$@ && $(EQY) -f run.eqy > eqy.log 2>&1; \
	  grep -q "DONE (PASS, rc=0)" $(BUILD)/$@/eqy.log || { tail -20 $(BUILD)/$@/eqy.log; exit 1; }

# M26-control: the refused flag set by reset. M26-gating: M26 with the update
# also taken in the first cycle after reset, so the all-ones data is used.
M26-control: CONTROL_ARGS := --file rtl/mem/fr_mbist.v --edit "refused_q <= 1'b0;" "refused_q <= 1'b1;"
M26-gating: CONTROL_ARGS := --id M26 --edit "upd_q <= 1'b0;" "upd_q <= 1'b1;"

M26-control M26-gating:
	rm -rf $(BUILD)/$@ && mkdir -p $(BUILD)/$@
	$(PYTHON) mutate.py $(CONTROL_ARGS) --out $(BUILD)/$@/mutant/fr_mbist.v
	cp fr_mbist_m26.eqy $(BUILD)/$@/run.eqy
	cd $(BUILD)/$@ && $(EQY) -f run.eqy > eqy.log 2>&1; \
	  grep -q "partitions not equivalent" $(BUILD)/$@/eqy.log || { tail -20 $(BUILD)/$@/eqy.log; exit 1; }

# fr_host: a miter of the two copies under SymbiYosys. M17 needs the ring
# assumption in fr_host_miter.sv, M19 runs with the ring tail free. Neither
# proof is decided within the 180 s limit of the prove task yet, so both
# targets fail.
M17: HOST_TASK := ring_prove
M17: HOST_ARGS := --id M17
M19: HOST_TASK := prove
M19: HOST_ARGS := --id M19
M17-control: HOST_TASK := ring_bmc
M17-control: HOST_ARGS := --id M17 --edit "unconfigured_q <= 1'b1;" "unconfigured_q <= 1'b0;"
M19-control: HOST_TASK := bmc
M19-control: HOST_ARGS := --id M19 --edit "unconfigured_q <= 1'b1;" "unconfigured_q <= 1'b0;"
M17 M19: HOST_EXPECT := PASS
M17-control M19-control: HOST_EXPECT := FAIL

M17 M19 M17-control M19-control:
	rm -rf $(BUILD)/$@ && mkdir -p $(BUILD)/$@
	$(PYTHON) mutate.py $(HOST_ARGS) --rename fr_host fr_host_mutant --out $(BUILD)/$@/mutant/fr_host_mutant.v
	cp fr_host_miter.sby $(BUILD)/$@/run.sby
	cd $(BUILD)/$@ && $(SBY) -f run.sby $(HOST_TASK) > sby.log 2>&1; \
	  grep -q "^$(HOST_EXPECT)" $(BUILD)/$@/run_$(HOST_TASK)/status || { tail -20 $(BUILD)/$@/sby.log; exit 1; }

clean:
	rm -rf $(BUILD)
