# Froe-DFT

Froe-DFT is a design-for-test subsystem for a multi-core SoC, in Verilog-2005
for ASAP7 at 533 MHz. A packetized scan network carries compressed patterns
from a 32-bit pad deserializer to up to 32 cores and returns their compacted
responses in place. A memory test-and-repair subsystem runs a microcoded March
test on every SRAM, analyzes the fails for two spare rows and two spare
columns, and keeps the repairs in a 4,096-bit OTP fuse array. Both sit behind
an IEEE 1149.1 TAP, and in the field behind an AXI4 subordinate port that
reaches every register and the packet path with no tester.

```
 pad deserializer                                        pad serializer
   |                                                           ^
 +-v--------------------------- fr_host ----------------------+-+
 | head: hunt, CRC, CONFIG, pacing, capture hold | tail: CRC   |
 +-+---------------------------------------------------------^-+
   | 32-bit ring, one register stage per node                 |
 +-v-------+   +---------+         +---------+                |
 | fr_node |-->| fr_node |-- ... ->| fr_node |----------------+
 | dcmp    |   | dcmp    |         | dcmp    |     fr_cap: scan enable,
 | cmpt    |   | cmpt    |         | cmpt    |     capture req/ack
 +--+---^--+   +--+---^--+         +--+---^--+
   core 0        core 1              core N-1

 fr_lbist: PRPG packets into the head in place of pad words, MISR on the returned words
 TCK -> fr_tap (TAP, segment network) == handshake ==> fr_axi ==> clk-side registers
 AXI4 -> fr_axi: register map, update bus, PKT_IN queue into the head, PKT_OUT queue from the tail
 fr_mbist ==> fr_coll per memory ==> fr_grp x 4 ==> fr_bira x 4
 fr_fuse: repair image, OTP program/sense, reload, repair chain
```

## Features

- Packet bus with a 32-bit pad interface: header CRC-8, CRC-16/CCITT per packet, word-by-word
  hunt after a bad header, unconfigured and resync states so that a lost packet can never run
  patterns under an old geometry or compare against uncaptured data, six saturating drop counters.
- Up to 32 nodes (16 by default), each one register stage on the ring. Slots of 0 to 16 bits
  packed continuously across words, tracked with a word count and a 5-bit offset, straddling slots,
  responses written in place two slots later, bypass at one flop and no bits. The head computes the
  frame geometry once per CONFIG and sends each node its prefix, rank and span on the ring.
- Frames below 128 bits are word aligned on the ring and paced, so no core shifts more often than
  once every four cycles (133 MHz).
- Per node: a 48-bit ring decompressor with 8 injectors and a 64-output phase shifter, and a
  compactor with 64 chain masks down to 1, 2, 4 or 8 outputs; on-chip compare with sticky fail and
  the pattern and shift of the first failing compare.
- Capture sequencer with programmable settle and window, four-phase handshakes with up to 4 clock
  domains for 1 to 4 pulses, timeout, late acknowledge and dead-domain handling. It releases the
  head at the acknowledge and lets each handshake finish during the next shifts.
- Microcoded March engine: 16 instructions of up to 4 operations, row- or column-fast, four
  background kinds up to 144 bits, one operation per cycle, 4 groups in parallel with per-step
  ranges and clipping.
- Collars with a 2-entry row CAM and a two-step column shift, compare at read latency 1 or 2.
- One repair analyzer per group, sized by its own memories: one fail per cycle with no stall and no
  re-merge queue, a 4-entry failing-row table with one overflow entry, must-repair and overflow
  rules one record late, six-order final allocation for 2 spare rows and 2 spare columns, fails on
  used spares and replacement columns handled, and a failed spare row remembered across passes by a
  bad bit in the repair and the fuse record.
- Fuse controller: compressed records with skip counts and CRC-16 per record, programming that
  never pulses a burned bit and appends later passes, reload at reset that survives damaged records.
- IEEE 1149.1 TAP with IDCODE, BYPASS, a status snapshot and a seven-segment insertion-bit network.
  Segment updates cross to `clk` by a handshake whose halves see each other's reset only through a
  synchronizer, so an update cut by a reset is delivered whole or lost, and host
  and capture updates wait for the next pad packet boundary. The capture segment reads back the
  last values written, so a pending change can be withdrawn. During a `clk` reset the status read
  from TCK shows the reset state.
- Core-boundary wrapper (`fr_wrap`), placed by the integrator around a core outside `fr_top`: up
  to 512 input and 512 output cells in 64 segments in front of the core's chains, modes FUNCTIONAL,
  INWARD, OUTWARD and SAFE from each node's CONFIG word, changed only at a committed CONFIG trailer
  and never inside a capture, and a scan enable per core (`core_se`) that stays low for a bypassed
  core. Every functional input and output of a wrapped core passes one gate of the wrapper (an AO22,
  or an AO221 where its safe value is 1) in every mode, which is the wrapper's cost on the
  functional path.
- Logic BIST (`fr_lbist`): a run of 1 to 65,535 pseudo-random patterns started from the LBIST
  segment. A 64-bit PRPG fills the payload of K + 2 generated PATTERN and FLUSH packets, which the
  head takes in place of pad words at the bus rate of tester patterns, through each node's own
  decompressor and compactor and with the capture segment's settings on every capture. A 32-bit
  MISR takes every returned payload word and is compared with the expected signature. A start is
  decided at the same quiet point as host and capture updates, after them, and is refused on an
  unconfigured head or a configuration with compare mode. ABORT, a count of completed patterns and
  a capture-fault bit; LBIST busy and fail in the top segment and on two status outputs.
- AXI access (`fr_axi`): an AXI4 subordinate on `clk` (12-bit address, 32-bit data, INCR and
  FIXED bursts, a beat per cycle, one write burst at a time and read bursts back to back) with its own reset
  `axi_rst_n` and an enable `axi_en`. Registers give the IDCODE, a STATUS word, a 128-bit write
  image sent to any segment by UPDATE, and the read view of every segment. The TAP's updates and
  UPDATE writes share one update bus with registered pulses at least 4 cycles apart, and an
  UPDATE is answered once the unit shows its effect. A PKT_IN queue stands in for the pads at the
  head (host SOURCE field) and a PKT_OUT queue keeps the returned words (KEEP), guarded by a credit
  at the head because the ring cannot stall. Cuts of a PKT_IN burst at a logic BIST grant, a
  source change or a partial-strobe beat, with IN_TAKEN for the resend. Every error is an SLVERR
  that changes nothing.
- Build options: no on-chip compare (`rtl/fr_top_nocmp.f`), reload-only fuses
  (`rtl/fr_top_reload.f`), no row redundancy (`rtl/fr_top_norow.f`).

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file (`rtl/axi` holds the AXI port); `fr_top.f` and the three reduced builds `fr_top_nocmp.f`, `fr_top_reload.f`, `fr_top_norow.f`; `fr_chk.f` lists the bound assertion checkers |
| `rtl/include/` | localparam include files; `fr_dcmp_table.vh` is generated by `tools/gen_dcmp_table.py` |
| `dv/` | cocotb tests (`dv/tests`), transaction models (`dv/model`), testbench models (`dv/models`), testbench tops (`dv/tb`), the stand-in sample core (`dv/core`), the mutant table (`dv/mutants.tsv`) and coverage exclusions |
| `doc/` | interface specification, architecture, verification plan, random repair maps, design review, packet protocol model |
| `formal/` | SymbiYosys harnesses and tasks |
| `model/` | Murphi model of the packet protocol |
| `syn/` | the synthesis and timing recipe |
| `pnr/` | the unit-by-unit layout flow: one OpenROAD flow config, one SDC, the sign-off checks |
| `sw/fr_regs.h` | C register header for the segment network and the AXI register map |
| `tools/` | elaboration check, register header check, decompressor table generator, coverage report, mutant runner |

## Build and test

The tools are Verilator 5.052, slang, Yosys with slang, SymbiYosys and the
OpenROAD flow scripts with the ASAP7 platform, as on the `rtl-flow` machine.
Python packages and ccache are pinned in `.ci/run`.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each of the four builds, on the checkers and on `fr_wrap` as a top of its own; the register header check. The RTL is linted with no SYNCASYNCNET waiver; the checker runs add `rtl/chk/fr_chk.vlt`, because the checkers sample the resets in `disable iff` |
| `make elab` | Yosys reads each build and `fr_wrap` and fails on any latch outside the clock gate, combinational loop, undriven or multiply driven net |
| `make test` | the cocotb tests on Verilator (`python3 -m pytest dv/tests`), with line, branch and cover-point coverage collected |
| `make coverage` | merges the coverage of the last `make test` and fails below 90 percent of lines or branches or on an unhit cover point of the verification plan |
| `make formal` | the SymbiYosys tasks that CI runs (`formal/Makefile`) |
| `make mutants` | applies each row of `dv/mutants.tsv` to a copy of the tree and runs its test, longest first, stopping at the first failure; a row may name the one cocotb test that kills it (`cocotb:NAME`), and then only that test runs and must fail; these are deliberate test bugs, never part of the product |
| `make regression` | the memory top tests on the default memory list in all three memory builds, and the gate-level tests of the reduced top in Icarus (`test_gate_level`, about 20 minutes); run it before a release and after any change to the MBIST, collar, BIRA or fuse RTL or to the memory list (CI runs the memory tests on a small list and one March run on the default list) |
| `make formal-long` | the fuse cover task, which takes about 10 minutes to reach a program pulse; outside CI |
| `make model` | the Murphi packet protocol model (needs `rumur`) |
| `make synth` | every unit and the whole `fr_top` by one recipe, with a summary table |
| `make pnr` | places and routes every unit with the OpenROAD flow (`FLOW_HOME` set), unit by unit from one config and SDC because the whole design is about 85,000 cells; outside CI, before a release (several hours) |
| `bash .ci/run` | installs the pinned packages, then lint, elab, test, coverage, formal and mutants (formal runs beside the test and mutant stages on a quarter of the jobs, at a lower priority below four jobs), and prints `N passed, N failed`; `JOBS` sets make's and pytest's jobs |

The test command is `make test`.

The simulator builds compile through ccache when it is installed, with the cache in `build/ccache`,
and delete their objects and precompiled headers once linked (about 240 MB each), and `make mutants`
deletes each copy's builds once its test has run, so CI needs about 2.5 GB of disk.
A mutant's copy of the tree differs from the tree in one line, and it builds as the test stage does
(with coverage, from the tree's own source paths but for the mutated file), so its build takes nearly
every object from the test stage's cache; `make mutants` run alone compiles its first copies cold. The generated C++ is compiled
at `-O1`, and each build runs `make` with two jobs (`FR_BUILD_JOBS`) because pytest already runs
`JOBS` tests side by side. `dv/conftest.py` starts the longest test groups first.

## Measured results

Area and slack come from `make synth`: one recipe for every unit and for the whole design (slang,
flattened, ABC on ASAP7 RVT cells at the slow corner with one dont_use list), timed by OpenROAD's
STA before placement with the ports buffered and fanout repaired (`syn/fr_unit.sdc` gives the port
budgets); wires are not extracted. Latch time borrowing is reported and is 0 ps everywhere.

| Item | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Per-core slot (`fr_node` with `fr_dcmp`, `fr_cmpt`) | 1,200 cells or fewer | 2,194 cells, 264 ps slack | `make synth` |
| Core wrapper cell | at most 5 cells per cell (architecture budget) | 523 cells for 64 inputs and 64 outputs, 4.09 per cell, 700 ps slack | `make synth` |
| Collar, 1,024 x 64, 2R2C, RAM array excluded | 650 cells or fewer | 638 cells, 441 ps slack; 638 to 645 cells under eight harmless rewrites of the RTL (renamed wires, swapped blocks), made on copies | `make synth` |
| `fr_bira`, group 1 (the 144-bit memory) | 6,000 cells or fewer (architecture budget) | 7,134 cells, 462 ps slack | `make synth` |
| `fr_lbist` | at most 1,500 cells (architecture budget) | 1,482 cells, 753 ps slack | `make synth` |
| `fr_axi` | at most 4,000 cells and 188 ps (architecture budget) | 3,959 cells, 508 ps slack | `make synth` |
| Setup slack at 1,876 ps, every unit | at least 188 ps, no latch borrowing | met in every unit synthesized alone (smallest 264 ps, `fr_node`; `fr_bira` groups 0 to 3 at 515, 462, 444 and 549 ps) and in the whole `fr_top` at 417 ps, on a path from a memory enable input to a RAM address between the port budgets. Release 1.0 gave 182 ps on the `fr_bira` group 1 allocator path | `make synth` |
| Bus efficiency, 16 cores, widths 1 to 16, 256 shifts, settle and window 1, three capture patterns per seed | at least 97 percent | 14 of 20 seeds reach it: F of 128 bits or more 99.75 to 99.85 percent, seed 11 (F = 125) 97.41; seeds 1, 2, 4, 5, 7, 14 (F of 114 to 120 bits) are bounded at F / 128 and give 88.86 to 93.54. No-compare build: the same figures on seeds 1, 3, 6, 8, 11. Packing efficiency over pad words, as information: 99.70 to 99.85 percent | `make test` (`test_scan_efficiency`) |
| Bus efficiency from PKT_IN, the same 20 seeds, a write beat every cycle | within one point of the pad figure on the same set (architecture budget) | met on every seed, the same with KEEP on and a read every cycle and with KEEP off: 99.01 to 99.10 percent where the pads give 99.75 to 99.85 (closest 0.77 points below, seeds 18 and 20), 97.41 on seed 11 as on the pads, and 0.06 to 0.09 points above the pads on the six seeds bounded at F / 128. Measured from the first header's W beat to the beat four words after the last trailer, which can only understate it | `make test` (`test_axi_packets`) |
| Cubes with 2 percent care bits encoded by the model (16-bit chains, W = 8, P = 6) | at least 99 percent | 100.0 percent of 1,000 random cubes, and all 609 ATPG cubes of the sample core | `make test` (`test_scan_model`, `test_coverage_loss`) |
| Stuck-at coverage loss through the network, stand-in sample core | within 1 point | 99.71 percent direct with random fill, 99.40 through decompressor and compactor with X masks, loss 0.31 points | `make test` (`test_coverage_loss`) |
| BIRA agreement with an exhaustive 2R2C allocator, 2,000 random maps per group | at least 99 percent, never optimistic | default build 99.65, 99.60, 99.70, 99.50 percent (groups 0 to 3), no-row build 100 percent; never optimistic; RTL equal to the model on every map; misses printed | `make test` (`test_bira_unit`) |
| Line and branch coverage of the RTL | 90 percent each, every cover point | 94.78 percent of lines and 97.64 percent of branches in the 8-job CI run of this revision, and every cover point of the verification plan hit, those of `fr_lbist` and `fr_axi` included. The 36 exclusions come from the 5 rules in `dv/coverage_waivers.txt`, each with its reason | `make coverage` |
| Mutants | every one killed, at most two waived | 47 rows (23 control, 24 data path). In the CI run of this revision 38 were killed, 7 proved equivalent and 2 survived and are waived with their reasons (M11 and M23, reset values that differ at `fr_mbist`'s ports only in reset and the cycle after it). M26 is proved by eqy, and M17, M19, M31, M05, M51 and M54 by k-induction on hand-written miters. M47 to M54 were drawn over the lines added or changed for AXI access, and M49 left the table when the read buffer removed its line (`dv/mutants.tsv`, the verification plan) | `make mutants` |
| Logic BIST signature, random geometries, a stuck capture term, INWARD wrapped cores, runs after different traffic | the transaction model's signature | equal to the model on every run, PASS and FAIL as EXPECTED says, the model's first failing pattern found by shorter runs; the 2-node run pairs of the reload-only and no-row builds, added after the CI run, equal to the model when run alone | `make test` (`test_lbist_run`, `test_lbist_control`) |
| Logic BIST run length | as many cycles as the same packets from the pads | equal on `out_data`: 587 and 587 cycles for a paced frame, 560 and 560 for F of 140 bits | `make test` (`test_lbist_span`) |
| LBIST stuck-at coverage of the sample core, beside purely random chain loads behind the same mask | information, no target | 1,024 patterns: 95.62 percent (random 95.52); 4,096 patterns: 95.68 percent (random 95.85) | `make test` (`test_lbist_coverage`) |
| Packet protocol model | no violation | about 4,000 states, no error | `make model` |
| CI time | under 30 minutes on 8 cores, under 100 with 2 jobs | 8 jobs, empty HOME, on this revision, on a machine that was also running two layouts: 50.9 minutes (3,052 s), 218 passed and 0 failed. Lint took 38 s, elab 22 s, `make test` 2,388 s (213 passed, 7 expected failures), coverage 8 s and mutants 545 s, with formal (1,465 s) beside test and mutants. The revision before took 14.7 minutes (883 s) on an idle machine with 8 jobs and 53.8 minutes (3,226 s) with 2 jobs pinned to two cores; neither was measured on this revision (see the known issues) | `bash .ci/run` |

`make synth` (cells, worst setup slack after buffering, latch borrow), every unit and the whole
`fr_top` in one run on the RTL of this revision:

| Unit | Configuration | Cells | Slack (ps) | Borrow (ps) |
| --- | --- | --- | --- | --- |
| `fr_host` | default | 6,387 | 520 | 0 |
| `fr_node` | per-core slot | 2,194 | 264 | 0 |
| `fr_wrap` | 64 in, 64 out | 523 | 700 | 0 |
| `fr_cap` | default | 1,309 | 856 | 0 |
| `fr_tap` | default | 7,879 | 1,156 | 0 |
| `fr_axi` | default | 3,959 | 508 | 0 |
| `fr_lbist` | default | 1,482 | 753 | 0 |
| `fr_mbist` | default memory list | 3,188 | 876 | 0 |
| `fr_coll` | 1,024 x 64, 2R2C | 638 | 441 | 0 |
| `fr_grp` | group 1 | 393 | 885 | 0 |
| `fr_bira` | group 1 | 7,134 | 462 | 0 |
| `fr_fuse` | default memory list | 4,568 | 691 | 0 |
| `fr_top` | default, whole design | 85,295 | 417 | 0 |

The other BIRA groups, synthesized alone by the same scripts (`syn/synth_unit.sh fr_bira -G GROUP=g`
with the default memory list): group 0 4,386 cells and 515 ps, group 2 4,786 and 444 ps, group 3
2,613 and 549 ps. ABC moves these figures by about 130 cells and 70 ps with harmless rewrites. The
final allocation starts a cycle after the step end from a register, and the lowest-column searches
are trees, so every group keeps more than 400 ps alone.

`make pnr` lays out twelve units, each from its `make synth` netlist, one flow config and one SDC
(`pnr/`). All twelve pass with every net routed, no router DRC violation and no negative setup or
hold slack at the slow (WC) or fast (BC) corner. The SDC cuts `clk`/`tck` paths only into the synchronizer
flops, cuts `axi_en`, which reaches only a synchronizer, and `axi_rst_n`, which also holds the port's
VALID and READY outputs low and gates the one flop per channel that decides a handshake, and bounds
the handshake data by one `clk` period, so any other crossing is timed and fails. `fr_axi` was laid
out on the `make synth` netlist of this revision (166 minutes, a flow of two threads beside other
jobs), `fr_host` on the revision before, and `fr_tap` and `fr_fuse` on the one before that, whose RTL of those
units is the same as now. `fr_lbist`, `fr_node` and `fr_bira` were laid out on the logic BIST
revision, `fr_coll` on the release 1.0 revision and `fr_wrap` on the revision that adds the core
wrapper. Since then `fr_lbist` and `fr_mbist` changed in comments only. The other units were laid
out on earlier revisions whose RTL of that unit is the same as now.

| Unit | Cells, synthesis / layout | Setup slack WC / BC (ps) | Hold slack WC / BC (ps) |
| --- | --- | --- | --- |
| `fr_coll` (1,024 x 64) | 638 / 1,174 | 355 / 461 | 27 / 29 |
| `fr_grp` (group 1) | 393 / 962 | 763 / 1,092 | 10 / 21 |
| `fr_cap` | 1,324 / 1,782 | 675 / 1,075 | 24 / 31 |
| `fr_node` (per-core slot) | 2,194 / 2,743 | 328 / 408 | 13 / 18 |
| `fr_lbist` | 1,482 / 2,312 | 739 / 847 | 13 / 33 |
| `fr_wrap` (64 in, 64 out) | 523 / 1,121 | 555 / 751 | 21 / 26 |
| `fr_mbist` | 3,188 / 4,754 | 605 / 901 | 27 / 27 |
| `fr_fuse` | 4,568 / 6,142 | 428 / 681 | 26 / 28 |
| `fr_tap` | 7,879 / 10,828 | 977 / 1,200 | 36 / 31 |
| `fr_host` | 6,387 / 7,856 | 257 / 664 | 23 / 29 |
| `fr_bira` (group 1) | 7,134 / 8,522 | 191 / 848 | 30 / 38 |
| `fr_axi` | 3,959 / 6,710 | 414 / 443 | 19 / 25 |

The gate-level tests (`make regression`, `test_gate_level`) synthesize `fr_top` with 2 nodes and the
small memory list (53,747 cells on this revision) and run it in Icarus with the ASAP7 cell models: started from X,
every control output is known from the first cycle in reset until 200 cycles after repair-done, and
the TAP test of IDCODE, BYPASS and the snapshot passes. The control outputs include `core_se` and
`core_mode`, and `otp_addr` and `otp_bit` are checked from the third cycle in reset, because a reset
clears them at its third `clk` edge. The testbench holds the AXI inputs idle
and `axi_rst_n` low there, and the AXI handshake outputs count as control outputs. Both tests passed
on this revision (in `make regression`), on the revision that adds the core wrapper's outputs and on the release 1.0
revision; they were not run on the logic BIST revision. The routed netlists are not simulated.

The sample core in `dv/core` stands in for the team's own sample core netlist, which is not in the
repository: 64 chains of 16 scan cells and 1,803 two-input gates (10,486 stuck-at faults). The test
synthesizes it to a gate netlist with `dv/core/fr_sample_core.tcl` in the build folder, because
netlists are not committed. Its 609 cubes come from the PODEM generator in `dv/tests/fr_atpg.py`
and keep 2.24 percent care bits on average.

## Release 1.0

Release 1.0 holds every unit of the scan network and of the memory test-and-repair
subsystem listed under Features, in the default build and the three reduced builds, with the tests,
proofs, mutants and figures given above. Four targets are missed, each at its best figure:

| Target | Requirement | Best figure | Measured by |
| --- | --- | --- | --- |
| Per-core slot | 1,200 cells or fewer | 2,176 cells | `make synth` |
| `fr_bira`, group 1 | 6,000 cells or fewer (architecture budget) | 7,154 cells | `make synth` |
| Bus efficiency with frames under 128 bits | at least 97 percent | bounded at F / 128: 88.86 to 93.54 percent on the six seeds with F of 114 to 120 bits | `make test` (`test_scan_efficiency`) |
| Setup slack of the whole design | at least 188 ps | 182 ps (`fr_top`; every unit alone meets it) | `make synth` |

The collar meets its limit at 638 cells. On the release revision `fr_coll` was laid out again (the
RTL of the other units had not changed since their layout). On the release revision `make
regression` passed, all 26 items in 34.4 minutes with four jobs on a shared machine, the gate-level
tests included, and CI passed with two jobs in 86.4 minutes (5,183 s). Release 1.0 is commit
`f3749f6` of main, the revision that the layout table and the two-job CI run above name. The README
figures of release 1.0 (this section and the rows that name the release revision) were added in later
commits on main that change no code. The known issues that remain at release are listed below, with
those of the later work.

## Known issues

Each line is a miss, a test or proof that fails, or a part not built yet, with its reason. Failing
tests are marked as expected failures (strict), so CI shows them and does not fail on them.

- Per-core slot area: 2,194 cells against 1,200 (`make synth`), missed after two designs; 2,176
  before the wrapper's mode register and scan-enable gate, 2,190 before the mask loads moved a
  cycle later for slack.
  The node that parsed the CONFIG in place gave 2,086; taking the geometry from the head removed the
  cross-word adders and comparators but the slot engine that accepts any stride costs more. Most
  cells are in the bit-granular slot logic: position tracking about 405, slot extraction 364 and
  write-back 411 (the cell table is in the architecture document).
- `fr_bira` area: 7,134 cells for group 1 against the 6,000 budget (`make synth`), missed after two
  designs (9,151 before the second). The column bitmaps of the table with their votes and column
  searches take about 4,000 cells (the cell table is in the architecture document); a table that
  kept column indices instead of bitmaps would be far smaller, but the requirements fix bitmaps.
- Bus efficiency below 97 percent whenever F is 124 bits or less (seeds 1, 2, 4, 5, 7, 14 and
  no-compare seed 1, expected failures): the cores shift at most once per four cycles, which bounds
  the figure at F / 128.
- The BIRA overflow rule fires at four entries; firing it only at five would recover about two
  thirds of the remaining agreement misses (design review C5).
- A header that a hunt finds and the head drops counts as one word on the pads only once the head
  decides it, so the pads can take up to three more words first when an update arrives in those
  cycles (the specification states it).
- After a MASK, PATTERN or FLUSH header of the wrong length at a pad boundary, a waiting update
  waits for the claimed length or for the next header the head takes by length, normally the
  recovery CONFIG (design review C26, stated in the specification).
- The memory stress never meets a START or INS_WRITE in a run of 1,800 cycles or less, because the
  generator draws such a program again. It does not compare UPD_COUNT (an update in flight or queued
  at `rst_n` leaves the count open), nor the read-back of PULSE, SENSE, INS_ADDR and BG_INDEX, and
  during a run it checks MBIST_FAIL and UNREPAIRABLE as ranges. No run had both REFUSED bits set.
- Queued segment updates cross lowest segment first even when separate Update-DRs wrote them, so
  while the crossing is held (`rst_n` low or TCK stopped) they can cross out of scan order; a
  PROGRAM queued before a START then crosses after it and is refused. The specification states the
  order and tells the tester to wait on UPD_COUNT. The crossing pace of 6 TCK cycles per update
  holds for TCK at 50 MHz or slower only.
- The TAP stress holds each head state to a window of pad cycles, from the first word of the packet
  that causes it to its last word plus one TCK cycle and the 9-cycle status lag, because the
  specification fixes neither the cycle in a packet at which a drop is counted nor the head's
  pipeline. Few reads still fall inside a burst (0 or 1 per seed show a state other than the
  burst's first and last). Capture bits are held to the cycles of the capture table in the first
  sequence of each capture run only, and to order after it. The BIRA fields of a step are open
  until the repair-chain shift can start, because the specification bounds neither the analysis nor
  the image write after a step end. The aim at the repair-chain shift reads an internal net of
  `fr_top` (`rc_shift`), because an aim from the specification's timing missed the shift in all 19
  tries. Plans it cannot model (a START with a new repair during a programming pass, `rst_n` during
  a programming pass, a PULSE outside 10 to 40 cycles) are drawn again.
- The 16-node scan stress seeds send few corrupted compare PATTERNs (1 to 8 per seed), and their
  lost-packet rounds ahead of a CONFIG or a discard-unload PATTERN are made-up packets. The
  compare-mode stress (`test_scan_compare_stress`) covers both on four seeds: 39 to 54 corrupted
  PATTERNs per seed (payload and trailer CRC errors, with and without capture), 30 to 46 of them
  caring for an unknown response bit, and 61 to 82 of the set's own packets lost ahead of a
  discard-unload PATTERN, each held to a floor that every seed meets. Its X-reaching compare fields
  are bit errors placed on purpose, not random ones.
- `fr_lbist` is 1,482 cells against its budget of 1,500 (`make synth`), so the margin is 18 cells;
  harmless rewrites moved the count between 1,479 and 1,530 while it was designed. It has no clock
  gates, because any gate in it delays the whole clock tree at layout, and the flops that take the
  segment fields straight from the update data then miss hold by more than the flow can buffer (a
  gated version of 1,397 cells stopped at clock tree synthesis).
- The logic BIST tests run on the default build (2 and 16 nodes, and the 4-node wrapper build).
  Each reduced build gets one short run pair only, checked against the model: the history pair on
  the 16-node no-compare build, and a 2-node pair of 4-pattern runs that must pass and then fail on
  the reload-only and the no-row builds (`test_lbist_reduced`). The TAP stress sends START only
  with PATTERNS or SEED at zero, so it never starts a run.
- LBIST stuck-at coverage of the sample core after 4,096 patterns is 95.68 percent, slightly below
  the 95.85 percent of purely random chain loads behind the same mask (`make test`,
  `test_lbist_coverage`); the figure is information and has no target.
- The tail does not mask bits outside the frames of a returned packet; it relies on the head
  zeroing them and on every node writing only its own slots, which `fr_host_chk`
  (`a_tail_outside_frame_zero`) asserts in every test. Masking at the tail measured 74 more cells.
- The wrapper tests do not run the reduced builds, rings of more than five nodes, a capture-segment
  update while a CONFIG waits for a capture, or a late acknowledge after a domain went dead, and
  they run 3 and 4 capture pulses only with random patterns in normal mode, not in the compare-mode
  inward test. The wrapper model takes pulse p of every domain in one cycle, which holds only while
  the clock controllers have equal delays, as in the tests. The specification does not say whether a
  MASK header that reaches the head while a CONFIG waits is taken before a host update that crosses
  meanwhile; the test sends its MASK only after PENDING reads 1. The largest wrapper (512 inputs and
  512 outputs) runs only in `make regression`.
- The CI time of this revision was measured only on a machine that was also running two layouts
  (3,052 s with 8 jobs, past the 30-minute target); its time on an idle machine with 8 jobs and with
  2 jobs was not measured.
- `fr_axi` is 3,959 cells against its budget of 4,000 (`make synth`); ABC moved equivalent versions
  of it by up to 260 cells while it was designed.
- Bus efficiency from PKT_IN is 0.67 to 0.77 points below the pad figure where the pads reach about
  99.8 percent (closest seeds 18 and 20), so the one-point budget holds with little margin.
- With KEEP on, the default PKT_OUT of 32 words holds fewer words than a 32-node ring has in flight,
  so the credit throttles the stream there (the specification states it); the full rate is reached
  at 16 nodes.
- The update bus keeps no copy of the TAP update data, and its one-entry TAP slot keeps only the
  segment number, so both rely on the crossing holding its data until its next update, at least 6
  TCK cycles later, which holds for TCK at 50 MHz or slower only, as the crossing pace does.
- The AXI packet tests run on the default build only, and each reduced build runs one in-field logic
  BIST flow. IN_TAKEN wrapping past 65,535 and a burst of the reserved burst type are not tested, a PKT_OUT depth other than 32 runs only in
  the unit test (5 words), and the per-unit update timing test (`test_upd_units`) runs the default
  build only. The read in the response cycle drives the read address through internals of the
  cocotbext-axi master.
- The specification does not bound the cycles from an UPDATE's data beat to its pulse.
- `fr_host.v` holds about 820 lines of logic, past the 600 at which the house style splits a
  module (about 750 before the AXI path was added); it was not split, because its mutant rows and
  miters name its registers and lines.
- `fr_node` relies on the head's pacing for at least 4 cycles between slots of one node.
- A `rst_n` that falls as a program pulse rises leaves a pulse shorter than a cycle on `otp_prog`;
  what the OTP macro does with it is not specified. The OTP model samples only at `clk` edges, so
  `test_clk_reset_mid_pulse` cannot check a cut in the first cycle of a pulse, nor an `rst_n` pulse
  shorter than a cycle.
- Reset-domain crossings: `make lint` runs Verilator's SYNCASYNCNET on the RTL, which flags a reset
  read as data inside a flop but not a crossing through continuous assignments. No tool here checks
  those; every reset boundary of `fr_top` (the AXI port and its queues, both TAP crossings, the TAP
  controller and segment network, the capture, OTP, pad and core interfaces) was read for them,
  the AXI port's handshakes among them (each reaches one flop, design review D27), and
  the handshake's rules are proved by `fr_hs.resets` with resets changing at any step. Zero-delay
  simulation cannot show a torn register.
- A TAP update that the TCK side takes on the first or second TCK edge after `rst_n` falls is lost
  even when the reset has already ended, and the first snapshot after a short `clk` reset can be lost
  (the specification's loss windows, design review D14); UPD_COUNT shows a lost update. A source that
  kept an unacknowledged update and sent it again after the destination reset would close the first
  window. The TAP stress models the window, but no seed hits it.
- The AXI port sees `rst_n` on the first or second `clk` edge after it falls, so a write beat that
  it passes on before then is answered OKAY although the reset clears what it wrote, and a PKT_IN
  burst whose address comes on the first edge can be answered OKAY while the reset clears its words.
  Read beats fetched from the first edge on fail with SLVERR and zero data (the specification
  states all three).
- When `axi_rst_n` falls, up to five PKT_OUT words can be lost: the four fetched beats that wait for
  their R handshake and one more fetched on the edges before the port sees the reset. Software
  cannot tell how many, so it treats the packets still being returned as lost (the specification
  states the bound, design review D24).
- A read beat fetched on the edge at which `rst_n` falls keeps its whole word only because the reset
  reaches the port's synchronizer through one flop and the beat's data flops through a register and
  the read mux, and a W beat on the edge at which `axi_rst_n` falls is whole only because the W
  register sees the reset before the master's own reset changes WDATA (design review D26). Both rest
  on path length, which zero-delay simulation cannot show and no check here measures.
- `fr_axi_take.prove`, which shows that each AXI handshake reaches one flop, compares two copies of
  the port, so it has no concurrent assertion that simulation could run, as the requirements ask of
  every proof. Its consequence for the queues is checked in simulation by `test_inputs_between_edges`.
- The release 1.0 revision's head proof uses pdr's anytime schedule, whose time slices make it
  depend on machine load; later revisions run it as one output without that schedule.
- The fuse cover (`make formal-long`) takes about 10 minutes and runs outside CI.
- `make pnr`: see the layout results above for the units and revisions laid out; the whole `make
  pnr` was never run in one go (several hours at two flows at once), and its gate-level step was
  run through `make regression` only.
- `make regression` was run whole on this revision with four jobs, beside two layouts: all 27 items
  passed in 42.3 minutes, the gate-level tests and the three default-list memory items included. The runner cuts a
  results label past 120 characters and adds a hash, because the default-list item's label, built
  from its test names, was longer than the file system allows.
