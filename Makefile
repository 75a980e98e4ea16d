# Froe-DFT build and check targets

PYTHON ?= python3
BUILDS := fr_top fr_top_nocmp fr_top_reload fr_top_norow
export TMPDIR := /tmp

.PHONY: all lint elab test regression coverage formal formal-long mutants synth pnr model regcheck clean

all: lint elab test

# each build is its own target, so make -j lints and elaborates them side by side
LINT_TARGETS := $(addprefix lint-,$(BUILDS)) lint-checkers lint-fr_wrap
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))
.PHONY: $(LINT_TARGETS) $(ELAB_TARGETS) elab-fr_wrap

lint: regcheck $(LINT_TARGETS)

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint $*: verilator"
	@verilator --lint-only -Wall rtl/lint.vlt -f rtl/$*.f --top-module fr_top
	@echo "lint $*: slang"
	@slang -q -f rtl/$*.f --top fr_top

lint-checkers:
	@echo "lint checkers: verilator, slang"
	@verilator --lint-only -Wall rtl/lint.vlt rtl/chk/fr_chk.vlt -f rtl/fr_top.f -f rtl/fr_chk.f --top-module fr_top
	@slang -q -f rtl/fr_top.f -f rtl/fr_chk.f --top fr_top

# the core wrapper sits outside fr_top, so it is linted and elaborated as a top of its own
lint-fr_wrap:
	@echo "lint fr_wrap: verilator, slang"
	@verilator --lint-only -Wall rtl/lint.vlt -f rtl/fr_top.f --top-module fr_wrap
	@verilator --lint-only -Wall rtl/lint.vlt rtl/chk/fr_chk.vlt -f rtl/fr_top.f -f rtl/fr_chk.f --top-module fr_wrap
	@slang -q -f rtl/fr_top.f --top fr_wrap
	@slang -q -f rtl/fr_top.f -f rtl/fr_chk.f --top fr_wrap

regcheck:
	$(PYTHON) tools/check_regs.py rtl/include/fr_seg.vh rtl/include/fr_axi.vh sw/fr_regs.h

elab: $(ELAB_TARGETS) elab-fr_wrap

$(ELAB_TARGETS): elab-%:
	@mkdir -p build
	@echo "elab $*"
	@FR_FILELIST=rtl/$*.f yosys -q -l build/elab_$*.log -c tools/elab.tcl

elab-fr_wrap:
	@mkdir -p build
	@echo "elab fr_wrap"
	@FR_FILELIST=rtl/fr_top.f FR_TOP=fr_wrap yosys -q -l build/elab_fr_wrap.log -c tools/elab.tcl

JOBS ?= $(shell nproc)
FR_BUILD_DIR ?= $(CURDIR)/build/sim
export FR_BUILD_DIR

# Verilator's makefiles compile through ccache when it is installed (CI pins it). A mutant's copy of
# the tree differs in one line, so its build takes nearly every object from the cache.
OBJCACHE ?= $(shell command -v ccache 2>/dev/null)
CCACHE_DIR ?= $(CURDIR)/build/ccache
export OBJCACHE CCACHE_DIR

# groups in the order dv/conftest.py gives them, longest first
PYTEST := $(PYTHON) -m pytest -q -rA -n $(JOBS) --dist loadgroup --no-loadscope-reorder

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

# unit by unit layout with the OpenROAD flow (needs FLOW_HOME); outside CI, before a release
pnr:
	$(MAKE) -C pnr PYTHON=$(PYTHON)

clean:
	rm -rf build
