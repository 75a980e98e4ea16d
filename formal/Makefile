# Formal proofs with SymbiYosys. Every task must end as its .sby file expects
# (PASS, or FAIL where a known fault is kept as an expected failure), so an
# undecided proof fails the target. Each task gets its own prefix, because tasks
# of one .sby file that run in parallel under one prefix share a status
# database. Work folders go under build/formal.

BUILD := ../build/formal
export TMPDIR := /tmp
SBY := sby -f

# name.task of every proof that CI runs, longest first, so that make -j starts the long cover task
# at once and fits the short ones around it
PROOFS := \
  fr_host.cover \
  fr_node_ring.bmc \
  fr_fuse.chain_program_reload \
  fr_fuse.chain \
  fr_wrap.segments \
  fr_host.prove \
  fr_node_ring.prove \
  fr_wrap.modes \
  fr_hs.resets \
  fr_hs.prove \
  fr_hs.cover \
  fr_node_ring.cover \
  fr_fuse.otp \
  fr_axi_take.prove \
  fr_axi_take.cover

# Outside CI (make formal-long): the fuse cover takes about 10 minutes to
# reach a program pulse.
LONG := \
  fr_fuse.cover

.PHONY: all long clean $(PROOFS) $(LONG)

all: $(PROOFS)
	@echo "formal: all $(words $(PROOFS)) tasks ended as expected"

long: $(LONG)

# the fuse proofs run on a 3-word array with 1 record slot
$(BUILD)/reduced/fr_mem.vh: ../rtl/include/fr_mem.vh
	@mkdir -p $(dir $@)
	sed -e 's/^localparam FR_OTP_WORDS = 128;/localparam FR_OTP_WORDS = 3;/' \
	    -e 's/^localparam FR_REC_SLOTS = 58;/localparam FR_REC_SLOTS = 1;/' \
	    -e 's/^localparam FR_FUSE_BITS = 4096;/localparam FR_FUSE_BITS = 96;/' $< > $@
	@grep -q "FR_OTP_WORDS = 3;" $@ && grep -q "FR_REC_SLOTS = 1;" $@ && grep -q "FR_FUSE_BITS = 96;" $@

fr_fuse.otp fr_fuse.chain fr_fuse.chain_program_reload fr_fuse.cover: $(BUILD)/reduced/fr_mem.vh
fr_fuse.otp fr_fuse.chain fr_fuse.chain_program_reload fr_fuse.cover: export FR_FUSE_MEM_VH := $(abspath $(BUILD))/reduced/fr_mem.vh

$(PROOFS) $(LONG):
	@mkdir -p $(BUILD)
	$(SBY) --prefix $(BUILD)/$(subst .,_,$@) $(basename $@).sby $(subst .,,$(suffix $@))

clean:
	rm -rf $(BUILD)
