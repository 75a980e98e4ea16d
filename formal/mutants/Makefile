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

# M36 is not equivalent (the bit index drives otp_bit, which shows the
# reset value until the first operation), so its target expects a difference;
# the OTP model of the testbench catches it.
# M11 and M23 are not equivalent at the ports of fr_mbist (both registers drive
# a port directly, so the reset value shows on mb_rd2_en or mb_rd2_row until
# the first clock edge after reset), so their targets expect a difference.
# The values are not used outside the unit, because the compare in fr_coll
# is also qualified by mb_test, which stays low until the first START. Showing
# that needs fr_coll and fr_grp inside the miter.
# M17, M19, M31 and M05 are proved by k-induction on hand-written miters of two
# copies, with every register of the two copies asserted equal except the
# few that the mutant may leave apart, and each of those tied to the state in
# which it is not read. Both copies start in reset, with the registers that
# have no reset starting at any value that is the same in both.
PROVED := M26 M17 M19 M31 M05 M51 M54
DIFFERENT := M11 M23 M36
CONTROLS := M26-control M26-gating M36-control M36-identity M11-identity \
  M17-control M17-free M19-control host-identity M31-control M31-identity M05-control \
  M51-control M54-control

.PHONY: all controls clean $(PROVED) $(DIFFERENT) $(CONTROLS)

all: $(PROVED) $(DIFFERENT) controls
	@echo "eqy: $(words $(PROVED)) mutants proved equivalent, $(words $(DIFFERENT)) shown different, $(words $(CONTROLS)) controls caught"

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

# fr_mbist compare pipeline: eqy over the whole unit with the latency-2 enable
# and row left unmatched. M11-identity compares an unchanged copy under the
# same setup and must pass, so the differences of M11 and M23 come from the
# mutants and not from the setup.
M11: RD2_ARGS := --id M11
M11: RD2_EXPECT := partitions not equivalent
M23: RD2_ARGS := --id M23
M23: RD2_EXPECT := partitions not equivalent
M11-identity: RD2_ARGS := --file rtl/mem/fr_mbist.v --edit "rd2_en_q   <= rd1_en_q;" "rd2_en_q   <= rd1_en_q;"
M11-identity: RD2_EXPECT := DONE (PASS, rc=0)

M11 M23 M11-identity:
	rm -rf $(BUILD)/$@ && mkdir -p $(BUILD)/$@
	$(PYTHON) mutate.py $(RD2_ARGS) --out $(BUILD)/$@/mutant/fr_mbist.v
	cp fr_mbist_rd2.eqy $(BUILD)/$@/run.eqy
	cd $(BUILD)/$@ && $(EQY) -f run.eqy > eqy.log 2>&1; \
	  grep -q "$(RD2_EXPECT)" $(BUILD)/$@/eqy.log || { tail -20 $(BUILD)/$@/eqy.log; exit 1; }

# fr_fuse_otp: eqy over the whole unit. M36 and its control on the address
# line must be reported different, and an unchanged copy must be proved equal,
# so the setup is shown to decide both ways.
M36: OTP_ARGS := --id M36
M36: OTP_EXPECT := partitions not equivalent
M36-control: OTP_ARGS := --file rtl/mem/fr_fuse_otp.v --edit "addr_q <= {FR_OTP_ADDR_W{1'b0}};" "addr_q <= {FR_OTP_ADDR_W{1'b1}};"
M36-control: OTP_EXPECT := partitions not equivalent
M36-identity: OTP_ARGS := --file rtl/mem/fr_fuse_otp.v --edit "bit_q  <= op_bit;" "bit_q  <= op_bit;"
M36-identity: OTP_EXPECT := DONE (PASS, rc=0)

M36 M36-control M36-identity:
	rm -rf $(BUILD)/$@ && mkdir -p $(BUILD)/$@
	$(PYTHON) mutate.py $(OTP_ARGS) --out $(BUILD)/$@/mutant/fr_fuse_otp.v
	cp fr_fuse_otp_m36.eqy $(BUILD)/$@/run.eqy
	cd $(BUILD)/$@ && $(EQY) -f run.eqy > eqy.log 2>&1; \
	  grep -q "$(OTP_EXPECT)" $(BUILD)/$@/eqy.log || { tail -20 $(BUILD)/$@/eqy.log; exit 1; }

# fr_node: sby miter of two copies (fr_node_miter.sv). The clock gate
# wrapper is replaced by fr_cg_enable.v and fr_cg_enable.tcl, which turn the
# gated flops into flops with an enable on clk, and nothing else is changed.
# M31 is proved with its three registers kept apart, the identity run proves
# an unchanged copy with every register matched, and the control (the CONFIG
# packet flag set by reset) must show a difference at the ports within the
# bounded run.
M31: NODE_TASK := prove_mask
M31: NODE_ARGS := --id M31
M31: NODE_EXPECT := PASS
M31-identity: NODE_TASK := prove_same
M31-identity: NODE_ARGS := --file rtl/scan/fr_node.v --edit "pkt_mask_q <= 1'b0;" "pkt_mask_q <= 1'b0;"
M31-identity: NODE_EXPECT := PASS
M31-control: NODE_TASK := bmc
M31-control: NODE_ARGS := --file rtl/scan/fr_node.v --edit "pkt_config_q <= 1'b0;" "pkt_config_q <= 1'b1;"
M31-control: NODE_EXPECT := FAIL

M31 M31-identity M31-control:
	rm -rf $(BUILD)/$@ && mkdir -p $(BUILD)/$@
	$(PYTHON) mutate.py $(NODE_ARGS) --rename fr_node fr_node_mutant --out $(BUILD)/$@/mutant/fr_node_mutant.v
	cp fr_node_miter.sby $(BUILD)/$@/run.sby
	cd $(BUILD)/$@ && $(SBY) -f run.sby $(NODE_TASK) > sby.log 2>&1; \
	  grep -q "^$(NODE_EXPECT)" $(BUILD)/$@/run_$(NODE_TASK)/status || { tail -20 $(BUILD)/$@/sby.log; exit 1; }

# fr_host: sby miter of two copies with NUM_NODES = 2 (fr_host_miter.sv), with
# the same clock gate replacement. M19 runs with the ring tail free. M17 needs
# the ring environment RING_RETURN, in which the tail receives every word the
# head sent, two cycles later, with the same sideband, header and trailer and
# any payload data, and nothing else. The stages reset with the host. Without
# it M17 does differ, because a CONFIG header arriving at the tail before the
# head has sent one loads the frame width, and M17-free shows that. The
# controls clear the unconfigured flag at reset on top of the mutant, which
# must show a difference at the ports in the same environment.
M17: HOST_TASK := prove_bits
M17: HOST_ARGS := --id M17
M17: HOST_EXPECT := PASS
M19: HOST_TASK := prove_length
M19: HOST_ARGS := --id M19
M19: HOST_EXPECT := PASS
host-identity: HOST_TASK := prove_same
host-identity: HOST_ARGS := --file rtl/scan/fr_host.v --edit "geo_bits_q <= {FR_FRAME_W_W{1'b0}};" "geo_bits_q <= {FR_FRAME_W_W{1'b0}};"
host-identity: HOST_EXPECT := PASS
M17-free: HOST_TASK := bmc
M17-free: HOST_ARGS := --id M17
M17-free: HOST_EXPECT := FAIL
M17-control: HOST_TASK := ring_bmc
M17-control: HOST_ARGS := --id M17 --edit "unconfigured_q <= 1'b1;" "unconfigured_q <= 1'b0;"
M17-control: HOST_EXPECT := FAIL
M19-control: HOST_TASK := bmc
M19-control: HOST_ARGS := --id M19 --edit "unconfigured_q <= 1'b1;" "unconfigured_q <= 1'b0;"
M19-control: HOST_EXPECT := FAIL

M17 M19 host-identity M17-free M17-control M19-control:
	rm -rf $(BUILD)/$@ && mkdir -p $(BUILD)/$@
	$(PYTHON) mutate.py $(HOST_ARGS) --rename fr_host fr_host_mutant --out $(BUILD)/$@/mutant/fr_host_mutant.v
	cp fr_host_miter.sby $(BUILD)/$@/run.sby
	cd $(BUILD)/$@ && $(SBY) -f run.sby $(HOST_TASK) > sby.log 2>&1; \
	  grep -q "^$(HOST_EXPECT)" $(BUILD)/$@/run_$(HOST_TASK)/status || { tail -20 $(BUILD)/$@/sby.log; exit 1; }

# M05 is in fr_host_cfg, so the mutated copy is renamed and the second copy
# of fr_host instantiates it, in the same host miter. Its proof keeps the
# CONFIG checker's done flag apart, and it runs with the logic BIST inputs
# free (LB_FREE), so generated words are covered as well as pad words. The
# control also sets the flag at a CONFIG start, on top of the mutant, so the
# check decides before the multiply ends, which must show at the ports.
M05: CFG_TASK := prove_done
M05: CFG_ARGS := --id M05
M05: CFG_EXPECT := PASS
M05-control: CFG_TASK := lb_bmc
M05-control: CFG_ARGS := --id M05 --edit "geo_done_q <= 1'b0;" "geo_done_q <= 1'b1;"
M05-control: CFG_EXPECT := FAIL

M05 M05-control:
	rm -rf $(BUILD)/$@ && mkdir -p $(BUILD)/$@
	$(PYTHON) mutate.py $(CFG_ARGS) --rename fr_host_cfg fr_host_cfg_mutant --out $(BUILD)/$@/mutant/fr_host_cfg_mutant.v
	$(PYTHON) mutate.py --file rtl/scan/fr_host.v --edit "fr_host_cfg u_cfg (" "fr_host_cfg_mutant u_cfg (" \
	  --rename fr_host fr_host_mutant --out $(BUILD)/$@/mutant/fr_host_mutant.v
	cp fr_host_miter.sby $(BUILD)/$@/run.sby
	cd $(BUILD)/$@ && $(SBY) -f run.sby $(CFG_TASK) > sby.log 2>&1; \
	  grep -q "^$(CFG_EXPECT)" $(BUILD)/$@/run_$(CFG_TASK)/status || { tail -20 $(BUILD)/$@/sby.log; exit 1; }

# M51 is in fr_axi_wr, whose beat address is loaded by every address handshake
# and read only with a beat. Its miter keeps the address apart only while no
# burst is open. The control also stops the mutant from loading the address, so
# its beats go to the reset address, which must show at the ports.
M51: WR_TASK := prove
M51: WR_ARGS := --id M51
M51: WR_EXPECT := PASS
M51-control: WR_TASK := bmc
M51-control: WR_ARGS := --id M51 --edit "word_q <= aw_word;" "word_q <= word_q;"
M51-control: WR_EXPECT := FAIL

# M54 is the reset value of the UPDATE gap count. The port leaves every reset
# with its view of rst_n low, which forces the count to zero at the first edge,
# so the reset value is never read. The control drops that forcing.
M54: WR_TASK := prove
M54: WR_ARGS := --id M54
M54: WR_EXPECT := PASS
M54-control: WR_TASK := bmc
M54-control: WR_ARGS := --id M54 --edit "if (!core_rst_n) gap_next = {GAP_W{1'b0}};" "if (1'b0) gap_next = {GAP_W{1'b0}};"
M54-control: WR_EXPECT := FAIL

M51 M51-control M54 M54-control:
	rm -rf $(BUILD)/$@ && mkdir -p $(BUILD)/$@
	$(PYTHON) mutate.py $(WR_ARGS) --rename fr_axi_wr fr_axi_wr_mutant --out $(BUILD)/$@/mutant/fr_axi_wr_mutant.v
	cp fr_axi_wr_miter.sby $(BUILD)/$@/run.sby
	cd $(BUILD)/$@ && $(SBY) -f run.sby $(WR_TASK) > sby.log 2>&1; \
	  grep -q "^$(WR_EXPECT)" $(BUILD)/$@/run_$(WR_TASK)/status || { tail -20 $(BUILD)/$@/sby.log; exit 1; }

clean:
	rm -rf $(BUILD)
