# Froe-DFT build and check targets

PYTHON ?= python3
BUILDS := fr_top fr_top_nocmp fr_top_reload fr_top_norow
export TMPDIR := /tmp

.PHONY: all lint elab test regression coverage formal formal-long mutants synth model regcheck clean

all: lint elab test

lint: regcheck
	@for build in $(BUILDS); do \
	  echo "lint $$build: verilator"; \
	  verilator --lint-only -Wall rtl/lint.vlt -f rtl/$$build.f --top-module fr_top || exit 1; \
	  echo "lint $$build: slang"; \
	  slang -q -f rtl/$$build.f --top fr_top || exit 1; \
	done
	@echo "lint checkers: verilator, slang"
	@verilator --lint-only -Wall rtl/lint.vlt -f rtl/fr_top.f -f rtl/fr_chk.f --top-module fr_top
	@slang -q -f rtl/fr_top.f -f rtl/fr_chk.f --top fr_top

regcheck:
	$(PYTHON) tools/check_regs.py rtl/include/fr_seg.vh sw/fr_regs.h

elab:
	@mkdir -p build
	@for build in $(BUILDS); do \
	  echo "elab $$build"; \
	  FR_FILELIST=rtl/$$build.f yosys -q -l build/elab_$$build.log -c tools/elab.tcl || exit 1; \
	done

JOBS ?= $(shell nproc)
FR_BUILD_DIR ?= $(CURDIR)/build/sim
export FR_BUILD_DIR
PYTEST := $(PYTHON) -m pytest -q -rA -n $(JOBS) --dist loadgroup

# every run writes line, branch and user coverage to $(FR_BUILD_DIR)/coverage for make coverage
test:
	rm -rf $(FR_BUILD_DIR)/coverage
	FR_COVERAGE=1 $(PYTEST) -m "not regression" $(PYTEST_ARGS) dv/tests

# the memory tests on the default memory list, about an hour on 8 cores (README)
regression:
	$(PYTEST) -m regression $(PYTEST_ARGS) dv/tests

coverage:
	$(PYTHON) tools/coverage.py

formal:
	$(MAKE) -C formal -j $(JOBS)

# undecided proofs, outside CI (README)
formal-long:
	$(MAKE) -C formal -j $(JOBS) long

mutants:
	$(PYTHON) tools/mutants.py run

model:
	@mkdir -p build/model
	rumur --deadlock-detection stuck --output build/model/fr_packets.c model/fr_packets.m
	cc -std=c11 -O2 -mcx16 -o build/model/fr_packets build/model/fr_packets.c -lpthread
	build/model/fr_packets > build/model/fr_packets.log; tail -4 build/model/fr_packets.log
	grep -q "No error found" build/model/fr_packets.log

synth:
	$(MAKE) -C syn

clean:
	rm -rf build
