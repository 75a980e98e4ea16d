Froe-DFT verification plan
==========================

We verify the block in three ways that share one set of rules. The cocotb
tests drive the ports and compare against the transaction model in
``dv/model``. Bound SystemVerilog checkers under ``rtl/chk`` watch handshakes,
invariants and cover points in every test run. SymbiYosys proves a few
properties at small sizes, where a random test is least likely to find a
fault: slot placement on the ring, the handshake crossing, ownership of the
repair chain, the OTP program rule, the head's configuration rule and the
AXI port's handshakes. Every proved property is also written as a concurrent
assertion in a bound checker, so the tests check it at full size, except the
handshake property, which compares two copies of the port.

Checkers
--------

.. list-table::
   :header-rows: 1

   * - File
     - Bound to
     - Checks
   * - ``fr_node_ring_chk.sv``
     - ``fr_node_ring``
     - slot starts, completions, indexes and data, and the write-back of
       every ring word, against a reference that counts stream bits; slot
       cover points
   * - ``fr_hs_chk.sv``
     - ``fr_hs``
     - four-phase rules, each side's view of the other reset, one update in
       flight, each update delivered at most once, whole and with its own
       data, within 3 destination edges outside the loss windows, first takes
       and progress
   * - ``fr_fuse_chk.sv``
     - ``fr_fuse``
     - OTP strobe rules, address and bit held from a cycle before each
       strobe to a cycle after it also across ``rst_n`` and zero after a
       reset until the first operation, no pulse on a bit that last sensed as
       1 or was pulsed since, chain shifts only between steps or during a
       reload
   * - ``fr_cover_chk.sv``
     - ``fr_host``, ``fr_cap``, ``fr_mbist``, ``fr_coll``, ``fr_bira``,
       ``fr_fuse``, ``fr_dcmp``
     - the cover points below, and no PATTERN header on the ring while the
       head is unconfigured or before a committed CONFIG
   * - ``fr_tap_chk.sv``
     - ``fr_tap``
     - TAP state, TDO enable, nothing leaves the TCK side in TRST, one write
       strobe at a time

The other checkers in ``rtl/fr_chk.f`` belong to their units and are not
listed here.

Formal proofs
-------------

``make formal`` runs the tasks that CI runs in ``formal/Makefile`` and fails
unless every task passes. A task that runs out of time or returns UNKNOWN
fails the target. ``make formal-long`` runs the fuse cover task, which takes
about 10 minutes, outside CI. The work folders are under ``build/formal``.
Times below were taken on a loaded machine.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Engine
     - Bound
     - Result and time
   * - ``fr_hs.prove``
     - both modes (the update crossing, and the snapshot crossing whose source
       waits for the acknowledge after its own reset), with the faster clock
       at least 3 times the slower: the rules and every entry but the
       snapshot's first take of the specification's crossing table
     - abc pdr
     - unbounded
     - PASS, 34 s
   * - ``fr_hs.resets``
     - the same with either reset changing in any step, pulses shorter than a
       cycle of the other clock included
     - abc pdr
     - unbounded
     - PASS, 60 s
   * - ``fr_hs.cover``
     - 13 covers: a delivery after each reset alone, the loss windows and
       each bound of the table reached exactly
     - smtbmc boolector
     - 55 steps
     - all 13 reached by step 50, 25 s
   * - ``fr_host.prove``
     - a PATTERN header on the ring only while the head is configured, and
       only after a CONFIG left on the ring with COMMIT; pads, ring return,
       capture side and TCK writes free, the logic BIST inputs held low,
       ``NUM_NODES`` 2; a second lemma keeps every ring packet closed while the
       head is between packets or skipping one
     - abc pdr
     - unbounded
     - PASS, 4 s
   * - ``fr_host.cover``
     - a PATTERN header reaches the ring, so the proof above is not vacuous
     - smtbmc boolector
     - 60 steps
     - both cover points reached (steps 15 and 57), about 4 min
   * - ``fr_fuse.otp``
     - no program pulse on a fuse bit while it is burned
     - smtbmc yices, k-induction
     - unbounded, induction depth 6
     - PASS, about 5 s
   * - ``fr_fuse.chain``
     - the repair chain shifts only while ``repair_done`` is low, or while
       MBIST runs between the last BIRA result of a step and the step-done
       strobe, and a run never sees ``repair_done`` low; no PROGRAM with
       RELOAD in one write
     - abc pdr
     - unbounded
     - PASS, 70 s
   * - ``fr_fuse.chain_program_reload``
     - the same with PROGRAM and RELOAD in one write allowed
     - abc pdr
     - unbounded
     - PASS, 102 s
   * - ``fr_fuse.cover``
     - a program pulse and a chain shift during a run are reachable
     - smtbmc yices
     - 220 steps
     - chain shift during a run reached at step 200, program pulse at step
       214, 8.5 min; run by ``make formal-long`` outside CI
   * - ``fr_node_ring.cover``
     - a packet with slots in all three nodes reaches the ring output, and a
       straddling second slot completes in the last node
     - smtbmc boolector
     - 13 steps
     - reached at steps 5 and 6, 3 s
   * - ``fr_node_ring.bmc``
     - the slot invariant on three nodes (below)
     - abc bmc3
     - 13 cycles
     - PASS, 2.6 min; a 20-cycle run outside CI also passed, 22.5 min
   * - ``fr_node_ring.prove``
     - the same slot invariant for every stream of packets and idle cycles
     - smtbmc yices, k-induction
     - unbounded, induction depth 2
     - PASS, 15 s
   * - ``fr_wrap.modes``
     - the wrapper's mode table for ``core_in`` and ``fabric_out``, the
       shift, capture or hold of every cell, and the segment outputs, from
       any cell values, with mode, strobes and all inputs free in every
       cycle; ``NUM_IN`` 3 and ``NUM_OUT`` 2 under all 32 safe values
     - abc pdr
     - unbounded
     - PASS, 14 to 39 s
   * - ``fr_wrap.segments``
     - the same on segments three cells deep (``NUM_IN`` 66 and ``NUM_OUT``
       67) and on the 66 by 3 example of the interface, one fixed safe
       pattern each
     - abc pdr
     - unbounded
     - PASS, 29 to 50 s
   * - ``fr_axi_take.prove``
     - Each AXI handshake reaches one flop. Two copies of ``fr_axi_wr`` and
       ``fr_axi_rd`` start in any equal state and take one edge with equal
       inputs, except the master's VALIDs and READYs. Every flop but the AW,
       W, B, AR and R decision flops must stay equal. The property compares
       two copies and has no simulation counterpart, and its consequence for
       the queues is checked by ``test_inputs_between_edges``
     - smtbmc bitwuzla
     - two steps, which cover every state and input
     - PASS, under 1 s (FAIL on the port before each handshake reached one
       flop)
   * - ``fr_axi_take.cover``
     - the two copies' decision flops differ on both sides, so the check is
       not empty
     - smtbmc bitwuzla
     - two steps
     - PASS, under 1 s

The slot invariant
~~~~~~~~~~~~~~~~~~

The harness ``formal/fr_node_ring_prop.sv`` instantiates three
``fr_node_ring`` with ``WORD_W`` 4, ``WORD_BITS_W`` 2, ``SLOT_W`` 4,
``SLOT_W_W`` 3, ``SKIP_W`` 3 and ``COUNT_W`` 4, each followed by a register
stage as on the ring. The geometry is free and constant: each node enabled or
not, W from 1 to 4, at least one node enabled. The harness computes F as the
sum of the enabled widths, each prefix as the running sum, the stride S as
either F (allowed when F is 4 or more) or 4 x ceil(F / 4), and N from 1 to 2,
and sends every packet with exactly ceil(((N - 1) x S + F) / 4) payload words.
Ring words come with free idle cycles, free data and a free write-back value
in every cycle, and bit 0 of a header says whether the packet carries slots.

One payload bit position p is free and constant, and every packet is checked
at p. Slot k of a node with prefix x and width W holds stream bits kS + x to
kS + x + W - 1. The proof shows for every node:

* a slot is reported done exactly in the word that holds its last bit, with
  its index, and started exactly in the word that holds its first bit, and
  never outside the payload of a packet that carries the node's slots;
* when p is slot bit t of slot k, ``slot_data`` bit t equals the stimulus bit
  at p in the cycle ``slot_done`` reports slot k;
* when p is in a slot of the node, ``wo_data`` carries at p the ``wb_data``
  bit t sampled in the slot's first word, and otherwise the input bit passes
  unchanged, as do headers and trailers.

At the ring output bit p then carries the write-back bit of its owner, or the
stimulus when no node owns it. Because p is free, these cover every bit of
every word, so each stimulus bit lands in exactly one slot bit of one node and
each written-back bit in its own slot.

The ``bmc`` task runs to 13 cycles. One cycle is reset, the
longest packet of these sizes is 8 words (header, 6 payload words with N 2 and
S 12, trailer), and the ring adds 3 register stages, so 13 cycles take a whole
pattern through all three nodes and the ring output, with idle cycles wherever
the packets are shorter. A bound of 20 cycles, run once outside CI, takes two
such packets back to back and so also the state one pattern leaves for the
next.

The ``prove`` task takes the same properties to streams of any length by
k-induction at depth 2 (smtbmc with yices, about 15 s on one core). Induction
only closes when the harness says what the node registers hold between words,
so the property file adds invariants that only this task compiles (the macro
``FR_NODE_RING_INDUCTION``). From the payload words counted at a node's input
and the geometry they give the number of slots started and done, and from
these ``index_q``, ``live_q`` and ``straddle_q``, the skip count and bit offset
of the next slot, and the held offset of a straddling slot. Others tie the held
top bits and held write-back bits to the tracked bit, and match the word counts
on both sides of the source and of each register stage. The invariants are
assertions, proved together with the slot invariant, and the task adds no
assumption to the harness.

We checked that the proof can fail by planting one-line faults in a copy of
``fr_node_ring.v``: the stride carry ignored in the skip count, a slot that
ends on a word boundary taken as straddling, the last-slot test one index
late, the held bits taken one bit low, and the write-back rotated by the held
offset. On each of them the induction step fails, so the ``prove`` task ends
UNKNOWN and ``make formal`` fails, and the ``bmc`` task gives a trace within 4
cycles. Leaving ``live_q`` set at a trailer still proves, because every slot
of a packet completes before its trailer. At full size the same properties are
checked by ``fr_node_ring_chk`` on every ring word of every test.

The handshake crossing
~~~~~~~~~~~~~~~~~~~~~~

``formal/fr_hs_prop.sv`` drives ``fr_hs`` (``WIDTH`` 4, read by slang) with
both clocks and both resets as free inputs under the global clock (the harness
itself is read with ``read_verilog -formal`` to get ``$global_clock``). The
source offers updates freely, with no assumption on ``src_valid``. The
``prove`` task applies both resets only at the start, and the ``resets`` task
lets either reset change in any step, clock edges included. The old wrapper
fails the new harness at step 12 with a double delivery, and five one-line
faults planted in copies of the new one each fail it. Lowering any of the
edge bounds by one also fails, so the bounds are tight.

Fuse controller
~~~~~~~~~~~~~~~

``formal/fr_fuse_prop.sv`` runs ``fr_fuse`` with one memory of 16 rows, 4
columns and 1 bit, and an OTP array reduced to 3 words and one record slot
(``formal/Makefile`` derives the include file with these three figures
changed), so that a reload ends within a few dozen cycles. One fuse bit
at a free, constant address and bit is modelled exactly: it may start burned,
a pulse may or may not burn it, and a sense of its word returns it. Every
other bit reads free data. The BIRA, MBIST and TCK inputs are free, except
that MBIST starts only with ``repair_done`` high and not within three cycles
of a fuse segment write (segment updates reach the units one at a time), each
group reports once per step, and a run ends only between steps.

Before the RELOAD rule of the specification was written, the
``chain_program_reload`` task failed with a real case: a PROGRAM with RELOAD in
one write kept ``repair_done`` high while the pass was programmed, so a START
was accepted and the reload then shifted the repair chain during a step. With
``repair_done`` dropped at the write, the task passes, and with that line
removed it fails again at step 116.

The ``otp`` task closes by k-induction because the harness adds invariants
on the OTP sequencer state and on the sensed word against the tracked fuse bit,
each proved with the rule. Forcing every bit to be pulsed makes it fail. In
simulation the rule is also checked by ``a_pulse_reads_zero`` in
``fr_fuse_chk``: every pulse must follow a sense of its word that read the bit
as 0, with no pulse of that bit since.

Core wrapper
~~~~~~~~~~~~

``formal/fr_wrap_prop.sv`` drives ``fr_wrap`` with the shift strobe, the
capture enable, the mode, ``si`` and the functional inputs free in every
cycle. The cells have no reset, so the proof starts from any cell values.
``formal/fr_wrap_ref.sv`` checks each wrapper against the mode table and the
cell rules of the interface specification. It reads cell ``k`` from the
wrapper's ``cell_q`` and places it in segment ``k mod 64`` at depth
``k div 64``. After every edge a cell must hold what the cell before it (or
``si``) held on a shift, its functional input on a capture in a mode that
captures it, and its own value otherwise. ``so[c]`` must carry the deepest
cell of segment ``c``, or ``si[c]`` where the segment is empty. Each check
needs only the step before it, so the proof covers every state.

The segment count is fixed at 64, so the ``modes`` task has one cell in each
of five segments and 59 empty ones. It runs 32 copies of the wrapper, one for
each ``SAFE_IN`` and ``SAFE_OUT`` value. The ``segments`` task adds segments
two and three cells deep, with input and output cells at depth 1.

We checked that the proof can fail by planting one-line faults in copies of
``fr_wrap`` and ``fr_wrap_cell``: output cells capturing in OUTWARD, input
cells holding during a shift, input cells capturing during a shift, ``SAFE_IN``
driven in INWARD, the INWARD path taken from the scan input, the safe bit of
every input or every output taken from bit 0, a deeper cell fed from the next
segment, ``so`` taken from depth 0, and an empty segment driven low. Each of
the ten failed its task. In simulation the same rules are checked on every
edge of every wrapper test by ``fr_wrap_chk`` (``a_core_in_*``,
``a_fabric_out_*``, ``a_cell_update`` and ``a_segment_out``).

Memory test and repair
----------------------

The memory top tests in ``dv/tests/test_mem_top.py`` drive ``fr_tb`` through
the TAP and inject stuck-at cells into the RAM models, spare rows and spare IO
bits included. After every run, PROGRAM and reload they compare the MBIST
segment, the BIRA segment of every memory (status, repair with its bad bits,
changed and flag bits), the bits the repair chain shifts, the OTP words and the
fuse segment with the model. CI runs them on a small memory list with the
structure of the default one (two steps per group, both read latencies, 144-bit
and 8-bit words), where a March C- run takes 3,200 cycles. ``make regression``
runs them on the default list.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``test_march_c``
     - March C- with a different defect kind on every memory, then a
       column-fast retest with another background
   * - ``test_two_shapes_one_step``
     - two memories of different shapes in one step, defects in the far rows
       and columns of each
   * - ``test_fuse_program_reload``
     - PROGRAM, reload after reset and retest, then a second pass whose new
       fail is on a used spare row
   * - ``test_bad_spare_rows_three_passes``
     - three passes with PROGRAM after each and a reload at the end. Row 5
       takes spare row 0, spare row 0 fails and row 5 moves to spare row 1,
       then row 9 fails in one bit and must take a column. A second memory has
       both spare rows in use and each fails in a later pass, and a third
       starts from a record with spare row 1 bad. Every retest passes, and the
       repair chain never shifts inside a step
   * - ``test_program_with_reload``
     - a START sent once a PROGRAM alone has begun runs, and its step ends
       shift the chain. Then PROGRAM and RELOAD in one write, with STARTs sent
       back to back both while the pass is programmed and while the array is
       reloaded: every one is refused, repair-done is low from before the
       first OTP operation until after the last, and a START after it runs.
       START in the same scan as PROGRAM and RELOAD runs, because the MBIST
       segment crosses first, and the fuse update is refused
   * - ``test_random_two_passes``
     - random defects on every memory in two passes (seeds 1 and 2), the
       second also on the spare rows and replacement columns in use, with a
       random March program, PROGRAM after each pass, reload and retest
   * - ``test_fuse_full``
     - 55 of the 58 slots preloaded, a pass of four records sets FULL and
       burns nothing, a pass of three fills the array, and the full array
       reloads
   * - ``test_fuse_damaged_records``
     - flipped skip, pass-start and payload bits and a weak start bit in a
       two-pass image
   * - ``test_clk_reset_mid_run``, ``test_tck_reset_mid_run``,
       ``test_tap_access_after_clk_reset``
     - each reset alone during a run, and accesses in the first cycles after
       it
   * - ``test_clk_reset_mid_pulse``
     - ``rst_n`` alone inside a program pulse in six passes, from 1 to 19
       edges into the pulse, 0 to 1,875 ps after the edge, and low for 1 to 4
       cycles. The strobe falls with ``rst_n``, address and bit hold for one
       cycle after the fall and read 0 from the end of the reset until the
       reload senses, and the OTP model counts nothing but the cut pulse's
       width. Each reload applies the bits actually burned, and a last pass
       appends and reloads the cumulative repair, which passes its retest
   * - ``test_reload_only_refuses_program``
     - in the reload-only build a PROGRAM is refused and burns nothing

The random tests in ``dv/tests/test_mem_stress.py`` mix, on the same small
list, what the directed tests take one at a time. CI runs seed 1 and ``make
regression`` seeds 2 to 4, where the seed sets both the stimulus and the
simulator's initial state.

Every status bit that these tests read is compared with the model, also
during a run, except UPD_COUNT. The model keeps the MBIST and fuse REFUSED
bits apart. Each is set by a refused update of its own segment, cleared by an
accepted one and by ``rst_n``, and kept by an ignored one, and the top
segment's REFUSED is checked as their OR on every read of it. The scan side
stays idle, so the top bits that it drives must keep their reset values.
During a run, a bit that the run changes at a step end may show its value
from before the run or after it.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``test_random_passes``
     - three passes of random March programs (1 to 16 instructions, four
       operations per element, stripes, random 144-bit backgrounds) and random
       faults, spare rows and IO bits included, with PROGRAM after each, status
       reads and, in four runs of five, one request that the running unit
       refuses, then RELOAD and a retest in which a memory fails exactly when
       a stuck cell is reachable through its repair. Every run takes at least
       one TCK access or the test fails. A START or INS_WRITE needs a run of
       more than 1,800 cycles, so such a program is drawn again until its run
       is long enough. Runs of up to 3,200 cycles get a fuse request in the
       same scan as START, and a run too short for the status reads gets a
       SNAPSHOT. The fuse REFUSED bit is read against the model after every
       refused PROGRAM or RELOAD
   * - ``test_damaged_images``
     - eight images of 2 to 58 slots damaged in a header, a payload, a CRC,
       blank slots or by weak bits, reloaded by ``rst_n`` or RELOAD
   * - ``test_program_meets_requests``
     - a nearly full array, START with a refused PROGRAM or RELOAD in one
       scan during a pass, ``rst_n`` in the middle of a pass, further passes
       until FULL
   * - ``test_program_errors``, ``test_pulse_zero``
     - a weak bit inside a new record, SENSE of 0 and 1, and a PROGRAM with
       PULSE 0 followed by a real pass, which must start at the same slot
   * - ``test_clk_reset_mid_run``
     - ``rst_n`` at a random point of a run whose START scan also carried a
       RELOAD. The refused RELOAD is read back before the cut, in the fuse
       segment or, when the cut comes early, in SNAPSHOT, and the test fails
       on a seed that does not read it. Then a START with its instruction
       write that crosses before repair-done, functional accesses from the
       first repair-done cycle, and the next run

The BIRA engine also has a bench of its own (``test_bira_unit.py``), which
plays random repair maps and directed cases on all four engines at once. The
maps and cases are described in the Random repair maps document.

Scan delivery, TAP and resets
-----------------------------

The scan top tests (``test_scan_*.py``) queue packets in the pad model of
``fr_tb`` and compare every returned word, the chain contents and shift count
of every core, and the drop counters read through the TAP with the model. The
pad model checks the reset rules of the pads in every cycle, and the core and
clock-controller models check shift spacing and the four-phase handshake.
Most modules run with 2 and with 16 nodes. The cases below are the ones that
need a particular order or timing.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``test_capture_settle_window``
     - SETTLE and WINDOW of 0, 1 and up to 12 with different pulse counts per
       domain. Each request rises SETTLE cycles after ``scan_en`` falls and
       falls 3 cycles after its acknowledge rises, ``scan_en`` rises WINDOW + 2
       cycles after the last acknowledge rises, every pulse comes while
       ``scan_en`` is low, and the next shift comes SETTLE cycles after
       ``scan_en`` rises plus a fixed ring delay
   * - ``test_restart_behind_commit``
     - a CONFIG or a CLEAR directly behind the trailer of a committed compare
       PATTERN, with and without capture; the first fail after it reports
       pattern 0
   * - ``test_two_step_last_slot``
     - a last slot of 16 stimulus bits ending in the last payload word, in one
       word or straddling, with the next PATTERN header directly behind the
       trailer, in frames below and above 128 bits
   * - ``test_unconfigured_after_reset``
     - MASK, PATTERN and FLUSH of lengths 0 to 256, and a PATTERN of 65,535,
       before the first CONFIG. Each is counted once as unconfigured, nothing
       reaches a node or the capture sequencer, and the first CONFIG then
       works. The head leaves reset hunting, so the packets before the first
       STATUS are dropped as one word each and the rest are skipped by their
       lengths. Drop counters, UNCONFIGURED and RESYNC match the model
   * - ``test_wrong_length_unconfigured``
     - after a dropped CONFIG any length is skipped as unconfigured, and in
       resync a wrong length is a length drop and a hunt. The wrong lengths in
       resync are headers alone, because a hunt over payload makes the head
       unconfigured
   * - ``test_lost_header_behind_each_hunt_start``
     - a format error, a wrong STATUS length and a CONFIG of the wrong length,
       each a header alone, then a compare PATTERN whose header fails its
       CRC-8, and the same loss behind a CONFIG rejected by a rule. The lost
       header counts one header CRC drop, the head goes unconfigured and into
       resync, the PATTERN behind it commits nothing, and after the recovery
       (CONFIG first) no good core fails
   * - ``test_hunt_finds_header_at_once``
     - a format error or a wrong STATUS or CLEAR length directly followed by a
       good PATTERN, which commits with the head still configured, and a
       wrong PATTERN length followed by one of the right length, which is
       skipped in resync
   * - ``test_one_header_crc_drop_per_hunt``
     - one hunt over a lost PATTERN and 40 words with bad CRC-8s counts one
       header CRC drop, and the next hunt after a STATUS counts its own
   * - ``test_update_across_length_error``
     - a drop-counter clear waits behind a PATTERN whose header claims two
       words too many. The pads stop after the header and first payload word
       of the next PATTERN, which the unconfigured hunt drops as one word, and
       the clear is applied there. A MASK alias behind the stop is counted
       after it
   * - ``test_update_during_hunt_meets_alias``
     - a drop-counter clear shifted in with the pads cut right behind a MASK
       alias of 40 words that a hunt found, unconfigured after a lost header
       and configured after a format error. PENDING falls within the crossing
       time
   * - ``test_clk_reset_mid_packet_alias``
     - ``rst_n`` inside a PATTERN whose rest, with a MASK alias of 40 words,
       still comes on the pads. The head leaves reset hunting, so the words
       with a bad CRC-8 count no header CRC drop. It drops the alias as one
       word and takes the recovery CONFIG
   * - ``test_clk_reset_alias_first_then_update``
     - the same with the alias as the first word after ``rst_n`` and the pads
       cut right behind it. A drop-counter clear shifted in then is applied
       within the crossing time
   * - ``test_failed_status_or_clear_keeps_pending``
     - a STATUS, and then a CLEAR, with a bad CRC-16 between compare
       PATTERNs ``n`` and ``n + 1``, and a defect that shows only in the last
       shift of ``n``. The pending responses survive, so the sticky fail
       reports pattern ``n`` and shift 15
   * - ``test_update_waits_for_claimed_length``
     - a PATTERN header that claims 1,000 words more than its packet has. A
       drop-counter clear shifted in during it stays PENDING until the head
       takes the recovery CONFIG, and a bad STATUS behind the CONFIG counts
       after the clear
   * - ``test_resync_skips_found_pattern_by_length``
     - a stray FLUSH header of the wrong length, then a PATTERN of the right
       length with a CLEAR packet in its payload. The PATTERN that the hunt
       finds is skipped by its length in resync (one length and one resync
       drop, head still configured) and the CLEAR is not taken
   * - ``test_top_pending``
     - the top segment's PENDING with only a host update, only a capture
       update, both and neither held back by a packet still coming in
   * - ``test_trst_mid_update``, ``test_clk_reset_mid_update``
     - ``trst_n`` or ``rst_n`` at 20 or 15 points from before Update-DR of an
       MBIST segment write to after its crossing, in mid-traffic. UPD_COUNT
       says whether the write arrived, and the instruction store, background
       and address fields must then hold all of it or none of it. A DR scan
       from the first TCK edge after ``trst_n`` reads IDCODE, and a STATUS
       offered from the first cycle after ``rst_n`` is taken when ``in_ready``
       first rises
   * - ``test_update_after_clk_reset``
     - an Update-DR 0.3 to 19 ns after ``rst_n`` rises is delivered whole
   * - ``test_clk_reset_assert_in_cycle``
     - ``rst_n`` falling at five points of a cycle while the head takes words
       silences the pads at once

Reset edges in these tests are kept 100 ps away from ``clk`` edges, because a
reset that falls in the same step as a clock edge races the pad model's check.

``test_scan_stress.py`` sends random pattern sets in bursts with 2 nodes (40
sets per seed) and 16 nodes (10 sets per seed). CONFIGs change widths, modes
and bypassed nodes, frames fall below and above 32 bits, and MASK, capture
and discard-unload PATTERNs, FLUSH, STATUS and CLEAR are mixed with input
gaps and late acknowledges. At most one fault goes into a burst: a header
CRC-8 error, a payload CRC-16 error, a wrong length, a format error, a
rejected CONFIG or a cut packet. Three more kinds aim at the hunt. Payload
words of a packet whose header is lost are replaced by MASK, PATTERN or FLUSH
headers with a good CRC-8 (design review C17), some with the length that the
geometry gives, a lone header with a format error or a wrong fixed length is
followed by a header with a bad CRC-8 (C22), and a compare PATTERN or FLUSH
that fails its CRC-16 cares for every response bit, unknown ones included,
with random expected bits. Such a corrupted compare PATTERN follows a pattern
that captures, behind a MASK that opens the chains of every compare node, so
that it meets the unknown cells of the capture. Lost MASK, PATTERN or FLUSH
headers are followed at once by an alias with the length that the geometry
gives, which the head skips in resync, in alias faults and ahead of CONFIG and
discard-unload PATTERNs. Each seed counts the corrupted compare PATTERNs that
reach an unknown response bit and the resync skips of an alias, prints both
and fails below a floor (more than half of the corrupted compare PATTERNs,
and a floor of skips per set).

The tester learns what was lost only from what comes back. A packet of the
set whose own trailer does not return with COMMIT is lost, and so are the
responses that the next packet would carry when a MASK, PATTERN or FLUSH
trailer returns without COMMIT. After a loss the tester sends a STATUS and
recovers as the specification says, with CONFIG first when that trailer reads
UNCONFIGURED or a CONFIG was lost.
Host and capture updates are shifted in while a packet is cut on the pads.
Every returned word, DROPPED included on every trailer, and every chain, drop
counter, UNCONFIGURED, RESYNC and PENDING bit and the compare results are
checked against the model. ``test_hunt_hides_lost_header`` and
``test_hunt_drops_alias`` are the smallest streams of the C22 and C17 cases.

``test_scan_compare_stress.py`` runs compare-mode pattern sets on the 16-node
build (seeds 1 to 4, 10 sets each) and puts bit errors into the set's own
packets while the tester streams them, the recovery case of design review R3
at scale. A set has 4 to 7 PATTERNs, most of them with capture and some
unload-only. Its MASK opens the X-source chains of every compare core, and
the expected and mask fields come from a defect-free copy of the model, so a
good PATTERN never cares for an unknown response bit. A hit PATTERN mostly
gets a burst in its compare fields. Every slot that holds an unknown response
bit then cares for it with a random expected bit, and one slot with a known
pending response expects the wrong value, so a compare committed by mistake
would set a sticky fail. A payload error keeps the tester's trailer. A trailer
error recomputes the CRC-16 over the changed payload and then flips 1 to 3 of
its bits. Payload and trailer errors take turns, and about one hit in seven is
a single bit flip instead. PATTERNs are hit mostly when the compare cores hold
unknown cells or responses that they unload. CONFIG, MASK, FLUSH and
discard-unload PATTERNs are hit too, and any packet can take a header CRC-8
error, which leaves the head unconfigured. Eight hits at most go into a set.

Up to three packets of the set are on the pads behind a hit one before the
tester learns of the loss. The head skips them in resync or while
unconfigured, or drops them in its hunt, so the packets lost ahead of the
recovery's CONFIG or discard-unload PATTERN are the tester's own. The tester
then sends a STATUS and recovers as in ``test_scan_stress.py``. A CLEAR starts
each set, so the sticky fail and its pattern and shift numbers in every
returned STATUS belong to the set. Every third set has a defect in one cell of
an open chain of a compare core, chosen so that the set sent without errors
shows it. A set without a defect must end with no sticky fail in the model,
and one with a defect with a fail in that node alone. Returned words, chains,
drop counters, head state and ``sts_scan_fail`` are checked against the model
as in the scan stress. Each seed prints its counts and fails below these
floors.

.. list-table::
   :header-rows: 1

   * - Count per seed
     - Floor
   * - corrupted PATTERNs (CRC-16 errors, discard-unload ones not counted)
     - 30
   * - corrupted PATTERNs of each kind (payload or trailer error, with or
       without capture)
     - 4
   * - corrupted PATTERNs whose mask fields care for an unknown response bit
     - 25, and more than half
   * - corrupted PATTERNs whose compares fail on known bits if committed
     - 25
   * - recoveries
     - 50
   * - recoveries that start with CONFIG
     - 6
   * - packets of the set lost ahead of a discard-unload PATTERN
     - 40
   * - packets of the set lost ahead of a CONFIG
     - 8
   * - sets with a defect, each with its fail expected by the model and seen
       in the returned STATUS
     - 3

``test_tap_stress.py`` drives the TAP pins bit by bit on the 2-node build
(seeds 1 to 3 in CI and 4 to 6 in ``make regression``, 45 operations each)
and checks ``tdo_en`` in every TCK cycle and every bit shifted out of TDO
against a register model written from the specification
(``fr_tap_stress.py``). Instructions are BYPASS, IDCODE,
SNAPSHOT, SEGNET and unknown codes. Scans walk through Pause and Exit2, shift
too few or too many bits now and then, and are cut by five TMS ones. SEGNET
scans open and close random insertion bits and write random fields and action
bits into every open segment. Between scans we run safe March programs and
reloads with a long SENSE, so that MBIST and fuse updates and a START before
repair-done are refused. We cut a packet on the pads so that host and capture
updates wait with PENDING (the capture fields read the last value written),
send packet bursts, and pulse ``trst_n`` and ``rst_n`` at random points, with
a scan edge or a STATUS packet right after the release. The specification
bounds when a change shows in a Capture-DR but not the exact cycle, so the
model keeps every ``clk`` side history still possible (which queued updates
and unit events have happened, and which updates a reset dropped) and a read
fails when it fits none of them. The k updates of one scan are delivered
within 6k - 3 TCK cycles and show in a Capture-DR at most 9 cycles later, so
a segment-writing Update-DR normally comes at least 6k + 6 TCK cycles after
one that wrote k segments, and every read from then on must show all k
updates. A reload must end within the bound given for the fuse segment. One
operation breaks the pacing on purpose: an Update-DR with no shift follows
four cycles after a write and replaces the updates still queued, which must
then cross lowest segment first. Test-Logic-Reset through TMS keeps queued
updates. The fuse BUSY bit must stay low through the repair-chain shifts of an
MBIST run, and some reads are aimed into that shift at a step end. The
testbench watches the chain's shift enable inside ``fr_top`` for this, because
the specification bounds neither the BIRA analysis nor the image write between
the step end and the shift. The image fields that a step end changes may show
old or new values until the shift can start. While a packet burst runs, every
read of the drop counters, UNCONFIGURED and RESYNC must match one of the head
states that the packets pass through, in order, and up to six reads are aimed
into the burst while the pads still hold words. Each read is also held to the
cycles in which the pad model took the words. A head state can show from the
cycle the pads took the first word of the packet that moves the head into it,
and must show once they have taken that packet's last word, plus one TCK cycle
and the 9-cycle status lag, because the specification fixes neither the cycle
within a packet in which a drop is counted nor the head's pipeline. Capture
PATTERNs run with one domain whose controller never acknowledges, so BUSY,
TIMEOUT, DEAD and the fault bits each read 0 and 1, and the domain is brought
back by a late acknowledge and a CLEAR. In the first sequence of such a run,
BUSY, TIMEOUT, DEAD and the release must show at the cycles of the
specification's capture table, counted from the requests that the pad model
logs, within 3 cycles and the status lag. The memories carry injected faults,
some of them unrepairable, and after each PROGRAM the OTP array is compared
with the model's image. Every seed must burn fuses in at least one PROGRAM:
while none has, the March run ahead of a PROGRAM draws new faults (up to eight
sets) until the model gives a new repair.

``test_review_corners.py`` and ``test_design_review.py`` hold one top test per
case of the design review (status reads during a ``clk`` reset, updates
queued at ``trst_n``, capture windows with dead domains, aliased headers
during a hunt, updates that meet a header).

Core wrapper
~~~~~~~~~~~~

``test_wrap_top.py`` runs on ``fr_wrap_tb``, a four-node top in which cores 0,
1 and 2 (C, A and B) are ``fr_wcore_model`` cores behind ``fr_wrap`` and node
3 keeps the plain core model. A has 40 inputs and 72 outputs and B the
reverse, so each wrapper has 112 cells and its chains 0 to 47 are two cells
longer than the core's own chains and the others one cell longer. C has one
input, tied high, and two outputs, so segments 3 to 63 of its wrapper are
plain wires. The five-node build of ``make regression`` adds core D on node
4, with 512 inputs and 512 outputs, the largest wrapper, 16 cells on every
segment and its inputs tied to a fixed random value. Output
``j`` of A drives input ``j`` of B and output ``j`` of B drives input ``j`` of
A. These 112 wires pass through a fault table that the test fills, with
none, one or two stuck-at or bridge faults for each capture sequence. The
second fault of a pair acts on the wires as the first leaves them. Each wrapper
takes exactly the clock, shift strobe and capture enable of its core.

The wrapped core model has the chains and capture function of the plain core
model without X sources. Its inputs are XORed into the function and its
outputs are small functions of its cells. It runs that function on every
clock edge of its domain's capture pulses or of a free-running functional
clock that the test switches on, as long as its ``core_se`` is low, and a
clock edge with ``core_se`` high loads scan data and is counted. The
transaction model mirrors the wrapped cores, their segments and the wires. It
keeps the wrapper cells unknown until shifts fill them, because they have no
reset, and solves seeds for wrapped chains like any other.

A monitor on each wrapper counts the cycles in which a fabric output differs
from SAFE_OUT in INWARD or SAFE, a core input differs from SAFE_IN in OUTWARD
or SAFE, or a functional path in FUNCTIONAL is not a plain wire. It also
counts a mode or scan enable that is set while ``rst_n`` is low, ``core_se``
high with ``scan_en`` low, and a mode change while ``scan_en`` is low. A test
fails on any count, and on a mode it uses in which no cycle was checked. The
testbench logs every change of ``core_mode`` and ``core_se`` with its cycle,
and the cycle of every returned word.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``test_inward_functional_neighbour``
     - DOMAIN_EN leaves out B's domain and A's domain takes two pulses. A
       runs in INWARD and compare mode on six patterns solved from cubes on
       all 40 input cells and 3 percent of its core cells, with node 0 in the
       same patterns, while B, bypassed, runs its function in every cycle.
       B's state afterwards must equal a Python run of its function for the
       same number of cycles on A's SAFE_OUT, with no shift and no clock edge
       under a high scan enable. A defect planted in A then sets A's sticky
       fail as the model says, and a FORCE_UNCONFIGURED write changes no mode
   * - ``test_outward_wires``
     - A and B in OUTWARD with the plain core of node 3 in the same patterns,
       and A's and B's clock controllers acknowledging 3 and 6 cycles late,
       so that their pulses come in different cycles. Three fault-free
       patterns, then one fault per capture: stuck-at 0 and
       1 on each of the 112 wires and a bridge on each of the 111 pairs of
       neighbouring wires, AND and OR in turn, each with stimulus solved to
       drive the wire against the fault. Then 16 bridges between wires 45
       apart, most of them joining an A-to-B wire to a B-to-A wire, and six
       pairs of faults on four different wires in one capture. Every
       returned word matches the model of the faulty wires, the unload of
       every fault's capture differs from the fault-free model and that of
       the fault-free patterns does not, and the unload of each pair also
       differs from the model with either of its faults alone. The wires are
       then tested in on-chip compare mode (8 stimulus bits and 2 outputs on
       A and B) with expected values from the fault-free model. Two
       fault-free captures pass, a bridge from an A-to-B wire to a B-to-A
       wire fails B only, and a pair of stuck-at faults, one in each
       direction, fails both. The sticky fail, pattern and shift read by
       STATUS match the model of the faulty wires, and a CLEAR follows each
       STATUS
   * - ``test_mode_changes``
     - eight CONFIGs, each right behind a capture PATTERN, take A, B, C and D
       through all four modes and switch nodes on and off, with a CONFIG
       that fails its CRC-16 and one with the reserved bit set among them.
       The clock controllers acknowledge 24 cycles late, so every CONFIG has
       been checked long before the release and must wait for it. Responses
       match the model, which captures under the mode in effect before the
       CONFIG. Every change of a node's mode or scan enable comes NUM_NODES -
       n cycles before its CONFIG's returned trailer and at least 2 x
       NUM_NODES + 36 cycles after the capture request before it, which is
       the earliest a CONFIG forwarded after the release can arrive. None
       comes inside a capture, and the dropped CONFIGs change nothing. The
       capture segment gives A's domain four pulses and those of B and C
       three, so their inward captures run the core function and the output
       cell capture three or four times. Then A's clock controller never
       acknowledges an inward capture of A and B, with TIMEOUT and RELEASE
       of 1,500. The domain goes dead, the CONFIG right behind that capture
       returns with CAP_FAULT, and its mode changes come at least TIMEOUT +
       RELEASE cycles after the request. A FORCE_UNCONFIGURED write made
       while that CONFIG waits reads back PENDING and is applied after the
       CONFIG, so the MASK and PATTERN behind it are dropped as unconfigured.
       The same CONFIG again then runs A and B in OUTWARD, and A's dead
       domain captures nothing
   * - ``test_reset_mid_pattern``
     - ``rst_n`` alone after seven shifts of an inward pattern of A, with
       random gaps on the pads. Every
       mode is FUNCTIONAL and every scan enable low during the reset and
       until the next CONFIG, A's chains hold the model's state after those
       seven shifts and A's fabric outputs are at once the outputs of that
       state. The next unload shows that the wrapper cells kept what the cut
       pattern left in them
   * - ``test_wrap_top_initial_state``
     - ``test_mode_changes`` and ``test_reset_mid_pattern`` again from the
       random initial state of seed 2
   * - ``test_wrap_top_largest``
     - the tests above on a five-node build with core D, in ``make
       regression`` only, because D's 1,024 wrapper cells double the C++
       that Verilator generates
   * - ``test_wrapper_model_layout``, ``test_wrapper_model_config_and_faults``
     - the model alone: the specification's 66-input example, the MODE field
       and CONFIG rules, and the fault functions

Logic BIST
~~~~~~~~~~

The LBIST model (``dv/model/fr_lbist_model.py``) sits on top of the scan
model. From SEED, PATTERNS and the geometry in effect it builds the K + 2
packets of a run, with the PRPG words as their payload, and sends them through
the scan model as good packets, so the decompressors, chains, capture
functions, compactors and response lag are the ones the scan tests already
check. It returns each packet as the tail sends it back (the generated header
with its zero CRC-8 field, and a trailer with the status and a CRC-16 rebuilt
over the returned words), the MISR over the returned payload words and
COMPLETED. The MISR also carries which of its bits depend on an unknown
response bit, and a test fails before the run when any does, because the
signature would then be undefined.

The model is checked on its own, without a simulator. The PRPG gives the
specification's SEED 1 example, its words match the bit recurrence, a galois
Fibonacci LFSR built from the characteristic polynomial gives the same bits,
and Berlekamp-Massey finds that polynomial in them. Both polynomials are
primitive in galois, the MISR gives the specification's example, and a MISR
over 50 random words equals the remainder of their polynomial. A run does not
depend on earlier chain contents or pending responses when C covers the
chains, and does depend on them when it does not.

``test_lbist_run.py`` uses the 16-node ``fr_tb`` build of the scan tests and
the 4-node ``fr_wrap_tb`` build of the wrapper tests. ``test_lbist_history``
also runs on the 16-node no-compare build of the efficiency seeds, and
``test_lbist_reduced`` runs on 2-node ``fr_tb`` builds of the reload-only and
no-row options, the two simulator builds that the LBIST tests add. A test
sends CONFIG and MASK on the pads and writes START, PATTERNS, SEED and
EXPECTED through the TAP. Every returned word is compared with the
model, and then the LBIST segment must read DONE, PASS or FAIL as EXPECTED
says, COMPLETED of K, the model's SIGNATURE, the write fields as written and
no other status bit, with ``sts_lbist_busy`` low and ``sts_lbist_fail`` equal
to FAIL. The masks block every chain that can capture an unknown value. With
p capture pulses that is the X-source chains and every chain that p - 1 steps
of the capture function can reach from them, taking each AND term as passing
the X. Both core models have a planted fault for these tests: ``stuck`` holds
the AND term of cell ``stuck_position`` of chain ``stuck_chain`` at
``stuck_value``. It is off by default, and the model plants the same fault.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``test_lbist_geometries``
     - random seeds and geometries with every node's C of 16 to 18: frames of
       28 bits, repacked and paced, with one node above 8 stimulus bits; one
       node of width 1; 11 nodes of 9 to 16 bits (F of 134) with warm-ups up
       to 15 and K of 23; 6 nodes with 6 more chains masked at random; K of
       1; and 8 nodes in all four domains, three of them taking 2, 3 and 4
       pulses and the fourth left out. Two of the runs are repeated with one
       EXPECTED bit flipped and must give FAIL with the same signature
   * - ``test_lbist_fault_search``
     - the AND term of one cell stuck at 0, chosen so that the model's first
       failing pattern is at least 3. The run of 12 patterns fails with the
       model's signature, and runs with smaller K, judged by PASS and FAIL
       alone, find the model's first failing pattern by halving. The same
       run passes once the fault is removed
   * - ``test_lbist_history``
     - two runs with one seed, the first after three capture PATTERNs and
       the second after another geometry, its patterns, the first CONFIG and
       MASK again and a PATTERN that leaves pending responses. Both give the
       same signature (design review L3)
   * - ``test_lbist_reduced``
     - two nodes of random width with C of 16 to 18, in the reload-only and
       the no-row build. A run of 4 patterns with the model's signature as
       EXPECTED must pass. After a capture PATTERN and a PATTERN that leaves
       pending responses, the same run with one EXPECTED bit flipped must
       fail with the model's signature
   * - ``test_lbist_span``
     - a run and the same packets with good CRCs from pads that never gap
       take the same number of cycles on ``out_data``, from the first
       returned header to the last returned trailer, for a paced frame and
       one over 128 bits. Through the run ``in_ready`` stays low and
       ``sts_lbist_busy`` high, and the pin must fall within two cycles of
       the last trailer
   * - ``test_lbist_inward``
     - cores A, B and C of ``fr_wrap_tb`` in INWARD mode, A above 8 stimulus
       bits, with the plain core of node 3. Two runs give the model's
       signatures, a stuck AND term in A fails as the model says, and the
       wrapper monitors find no fabric output away from SAFE_OUT in any
       cycle
   * - ``test_lbist_model_*``
     - the model alone, as above

``test_lbist_coverage.py`` gives the stuck-at coverage that logic BIST
reaches on the sample core, as information with no target. The core sits on
one node with 8 stimulus bits, a warm-up of 6, C of 16 and 8 outputs, and the
model runs 4,096 patterns from one seed. The chain contents that its
decompressor loads for each pattern are fault-simulated with kyupy, and a
fault counts when the compactor outputs differ for every value of the sensor
inputs. The mask of a run is fixed, so chain 26, the one the sensor reaches,
is blocked in every pattern. The same number of purely random loads, judged
behind the same mask, gives the second column. Aliasing in the MISR is not
counted. The test took 75 s on one core, most of it kyupy's compilation and
the first batch of 64 patterns, in which every fault is simulated, so it runs
in CI.

.. list-table::
   :header-rows: 1

   * - Patterns
     - LBIST
     - Purely random
   * - 1,024
     - 95.62 percent
     - 95.52 percent
   * - 4,096
     - 95.68 percent
     - 95.85 percent

``test_lbist_control.py`` uses the 2-node ``fr_tb`` build and checks how a
run is started, refused, aborted and reset. Expected signatures come from the
LBIST model, and the segment bits are read through the TAP after each step.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``test_start_during_config``
     - START while a CONFIG with a CRC-16 error streams, and while a CONFIG
       that sets compare mode streams: both refused at the decision, no
       packet sent, the pads taken again (design review L1)
   * - ``test_start_meets_config_header``
     - START crossing while the header of a failing CONFIG is offered, swept
       over the crossing: every trial is either refused at the decision or
       granted on the old configuration, never half of each, and is read back
       before the next
   * - ``test_start_with_force_unconfigured``
     - START and FORCE_UNCONFIGURED in one scan: refused at the decision
   * - ``test_capture_update_before_start``
     - new capture settings written after a capture PATTERN and before
       START, behind late acknowledges: the run uses them and gives the
       model's signature (design review L2), and a run's own captures keep
       the old pulse counts while a capture update waits
   * - ``test_start_after_reset``
     - START after ``rst_n`` with no CONFIG is refused; after CONFIG and MASK
       a run passes (design review L4); the segment reads zero after reset
   * - ``test_refused_on_arrival``
     - PATTERNS or SEED of zero, START while pending and while running, and a
       changed field during a run are refused; read-back polls during a run
       leave REFUSED clear
   * - ``test_abort``
     - ABORT of a pending start and in mid-run: ABORTED, no DONE, PASS or
       FAIL; a tester pattern set that starts with a discard-unload PATTERN
       then passes against the scan model
   * - ``test_updates_and_pads_wait_for_run``
     - host and capture updates during a run show PENDING and are applied
       after it; pad words offered during the run wait with ``in_ready`` low
       in every cycle and are taken after it
   * - ``test_capture_faults_in_run``
     - a capture timeout and a dead domain during a run set CAP_FAULT, and
       the run completes with the model's signature
   * - ``test_resets_in_run``
     - ``trst_n`` alone in mid-run leaves the run going to the model's
       signature and loses a START that is crossing; ``rst_n`` alone ends the
       run and clears the segment; a pad word and a TAP scan in the first
       cycle after each reset
   * - ``test_status_follows_segment``
     - LBIST_BUSY and LBIST_FAIL of the top segment, SNAPSHOT and the status
       outputs follow the segment, a failing run on a planted defect included

The TAP stress (``test_tap_stress``) has the seventh segment in its chain and
register model. Its write fields must read back, START is sent only with
PATTERNS or SEED at zero so that it is refused as it arrives, ABORT and field
writes clear REFUSED, and ``sts_lbist_busy`` and ``sts_lbist_fail`` stay low.

AXI access
~~~~~~~~~~

The AXI tests drive the port with the cocotbext-axi master through the bench
in ``dv/tests/fr_axi.py``. The bench issues every burst on the master's own
channels, so that it can give each beat its own strobes and see each beat's
response, and it checks BID, RID, RLAST, that no response comes with no burst
outstanding and that no VALID or READY is high during ``axi_rst_n``. The
testbench tops pass the AXI inputs to ``fr_top`` only once a test attaches
the bench (``axi_attach``), so every other test sees the port idle and in
reset. The register map model (``dv/model/fr_axi_model.py``) gives the
outcome of any burst beat by beat, the image, the value an UPDATE sends, the
STATUS word, the SOURCE and KEEP shadows, the PKT_IN refusals, cuts and
IN_TAKEN, and PKT_OUT as a queue of the words that the scan model returns.
The bench also checks the port's timing on every burst: no B sooner than the
edge after the last W handshake, and no R beat sooner than the third edge
after its fetch, with the fetch edges worked out from the AR handshakes by
the rule of the specification. ``fr_axi_chk`` asserts the AXI rules at the
port (VALID and payload held until READY, one B per burst after its last
beat, RLAST, IDs echoed, no handshake in reset), the W register and the read
buffer against a small model of each (a beat enters only by a handshake and
leaves whole, at most four beats wait, a beat is offered on the second edge
after its fetch, a beat fetched after the port saw ``rst_n`` fails), PKT_OUT never written when full, update pulses at least
UPD_GAP apart, each with the segment and data of its source, the data held
for UPD_GAP cycles from each pulse, the crossing's data changed only by a
pulse and at the crossing's pace, no image write while an UPDATE is decoded
and the TAP slot never overrun, and ``fr_host_chk`` asserts the
credit and, per returned packet, pad words out at most ring words in.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``test_axi_unit``
     - ``fr_axi`` alone with a modelled head: every register and SLVERR case,
       image strobes, UPDATE spacing, the TAP slot and a tie, with TAP
       updates at the crossing's pace (at least 64 cycles apart), the response
       delay, PKT_IN flow under ready patterns, the three cuts with 2,000
       words resent from IN_TAKEN, PKT_OUT fill, stalls and empty reads (also
       at RET_DEPTH 5), ``rst_n`` and ``axi_rst_n`` alone in mid-burst and the
       first cycle after each; the B, W and R timing of the port
       (``test_port_timing``); every master input moved between ``clk``
       edges, at offsets from 1 ps to 1,998 ps, and ``axi_rst_n`` falling at
       eight points of a cycle in PKT_IN, IMAGE and PKT_OUT bursts, with a
       watch that fails on any change of the port's strobes and words into
       PKT_IN, PKT_OUT and the image away from a rising edge
       (``test_inputs_between_edges``); ``rst_n`` falling at seven points
       around the fetch edge of a read beat, on a segment view and on IMAGE
       (``test_core_reset_fetch``); read bursts of at least three IDs in flight at
       once, mixing registers and PKT_OUT with refused bursts between them,
       each AR and R handshake on the edge that the Port rules give, and four
       beats fetched ahead across a burst boundary while RREADY stalls
       (``test_read_overlap``); a PKT_IN address taken on the first or second edge
       after ``rst_n`` falls, and a PKT_IN beat with WSTRB turning partial
       as ``axi_rst_n`` falls, with the queue, IN_TAKEN and the resend
       checked (``test_reset_statements``); W beats offered before their
       address, while the port is idle and while a burst waits for its B,
       and every VALID and READY of the master moved between edges with the
       port's handshake outputs watched for any change away from an edge
       (``test_w_before_address``)
   * - ``test_axi_access``
     - the register map on the 2-node build: ID, STATUS, IMAGE under random
       strobes and bursts, register bursts with a failing beat in the middle,
       exclusive access, every view against a TAP capture, every SLVERR case
       followed by the state read back unchanged, ``axi_en`` low and falling
       inside a burst; in-field flows with ``trst_n`` low throughout (CONFIG
       and MASK from PKT_IN, LBIST PASS and the model's failing signature with
       a stuck capture term, an MBIST run with a memory fault, the BIRA view, a
       fuse PROGRAM and reloads by ``rst_n`` and by RELOAD); ``rst_n`` alone in
       mid-burst (read, write and UPDATE) followed by an access on the same
       ID, ``axi_rst_n`` alone in mid-burst, the image cleared at power-up,
       the first access after each reset, ``trst_n`` alone during AXI
       traffic; the LBIST flow in the no-compare, reload-only and no-row
       builds
   * - ``test_axi_packets``
     - random pattern sets from PKT_IN with KEEP on 16 and 32 nodes under read
       stalls and long read pauses (CREDIT_WAIT seen), every word compared in
       PKT_OUT and on ``out_data``; compare-mode sets with KEEP off at full
       rate; corrupted packets in long streams and a full-rate stretch before
       and after them; SOURCE changes with pad traffic and with PKT_IN
       traffic in mid-packet; cuts by a grant (also of an idle queue), by a
       TAP START during a burst and by partial strobes, each resent from
       IN_TAKEN; the KEEP, CONFIG, MASK and START sequence of design review
       A5; the bus efficiency from PKT_IN on the efficiency seeds
   * - ``test_axi_updates``
     - back-to-back UPDATEs to all seven segments with view reads beside them,
       refusals while MBIST or the reload runs; a read whose address
       handshake lands in the cycle of each UPDATE's B handshake; a TAP update
       and an AXI UPDATE swept across the crossing, on the capture segment and
       with two UPDATEs to MBIST around a TAP update inside the gap; read-back
       scans and an AXI read-modify-write of the host segment while a SOURCE
       change is pending
   * - ``test_axi_update_hold``
     - the image rewritten by a burst whose address comes as soon as an
       UPDATE's B response does, after plain, deferred (host, capture) and
       LBIST START updates of every segment; the same after an ``axi_rst_n``
       alone falling 0 to 3 cycles after the pulse, with no B; a TAP update
       swept across one and two UPDATEs to MBIST, each followed by a rewrite;
       a FIXED UPDATE burst over all segments and INCR bursts from IMAGE 3
       and IMAGE 0 into UPDATE; every view against the model
   * - ``test_upd_units``
     - ``fr_cap``, ``fr_mbist``, ``fr_fuse`` and ``fr_lbist`` on one update
       bus with pulses exactly UPD_GAP apart, every view checked in the
       fourth cycle after each pulse against small models
   * - ``test_reset_crossings``
     - each reset alone at the AXI port and the TAP crossing: ``axi_rst_n`` at
       16 points of a KEEP read of PKT_OUT and 14 of a PKT_IN burst, with the
       kept words, OUT_HELD, IN_TAKEN and a following stream checked against
       the model; ``rst_n`` at three points of a cycle with bursts and
       addresses waiting, and the first address after it on its specified
       edge; ``axi_rst_n`` while an UPDATE waits, each segment old or whole;
       ``trst_n`` swept around the delivery of a TAP update with UPD_COUNT;
       ``rst_n`` while a TAP update crosses and another waits; Capture-DR
       swept over the fall of ``rst_n``; ``axi_rst_n`` falling at seven
       points between edges with WVALID and RREADY dropping and WSTRB and
       WDATA changing at the same instant, in a KEEP stream from PKT_IN, with
       the resend from IN_TAKEN and the returned stream checked
       (``test_axi_rst_between_edges``); ``rst_n`` falling around the fetch
       edge of a top segment read after a failing MBIST run, SLVERR and zero
       before it and the whole word after it (``test_rst_at_view_fetch``)

Coverage
--------

``make test`` builds every simulation with line and user coverage
(``FR_COVERAGE=1``) and each run writes ``$FR_BUILD_DIR/coverage/*.dat``.
``make coverage`` runs ``tools/coverage.py``, which merges the files with
``verilator_coverage``, writes ``build/coverage/coverage_report.txt`` and
fails when:

* there is no coverage data;
* line or branch coverage over the design is below 90 percent;
* a design file of ``rtl/fr_top.f`` has no data and no file exclusion;
* an exclusion has no reason, or matches nothing;
* a cover point of the table below is missing from the checkers or was never
  hit.

The design is every file under ``rtl`` except the checkers in ``rtl/chk``.
Testbench models under ``dv`` are not counted. A line is a Verilator line
point (one per statement block) and a branch is one arm of an ``if`` or
``case``. Counts are summed over instances and builds.

Exclusions are in ``dv/coverage_waivers.txt``, one per line as ``kind | file
glob | source regex | reason``. The kind is ``line``, ``branch``, ``all`` or
``file``. A line or branch is excluded when its file matches the glob and its
source line matches the regex (an empty regex matches every line).

Cover points
~~~~~~~~~~~~

Each cover point is a ``cover property`` in a bound checker, written on the
unit's ports.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Unit
     - Hit when
   * - ``cov_straddle_last_shift``
     - ``fr_node_ring``
     - a PATTERN slot that started in an earlier word completes in the last
       frame (slot N - 1)
   * - ``cov_slot_width_00``
     - ``fr_node_ring``
     - a PATTERN header passes a node that has no slots (W of 0)
   * - ``cov_slot_width_01`` to ``cov_slot_width_16``
     - ``fr_node_ring``
     - a slot of that width completes
   * - ``cov_two_step_slot``
     - ``fr_dcmp``
     - two decompressor steps within three cycles, which only a slot with
       more than 8 stimulus bits makes
   * - ``cov_lag_pattern_0``, ``cov_lag_pattern_1``, ``cov_lag_flush_0``,
       ``cov_lag_flush_1``
     - ``fr_node_ring``
     - slot 0 or 1 of a PATTERN or FLUSH that directly follows a PATTERN
       with slots, where the responses of the previous pattern's last two
       shifts land
   * - ``cov_drop_header_crc``, ``cov_drop_length_format``,
       ``cov_drop_payload_crc``, ``cov_drop_config_rule``,
       ``cov_drop_unconfigured``, ``cov_drop_resync``
     - ``fr_host``
     - the drop counter of that cause advances
   * - ``cov_resync_entry``, ``cov_resync_exit``
     - ``fr_host``
     - ``host_resync`` rises, falls
   * - ``cov_deferred_host_write``, ``cov_deferred_cap_write``
     - ``fr_host``, ``fr_cap``
     - a pending TCK update of the host or capture segment is applied
   * - ``cov_capture_pulses_1`` to ``cov_capture_pulses_4``
     - ``fr_cap``
     - a capture request rises with that pulse count
   * - ``cov_capture_timeout``
     - ``fr_cap``
     - the sticky TIMEOUT bit sets
   * - ``cov_wrap_capture_inward``, ``cov_wrap_capture_outward``
     - ``fr_wrap``
     - a capture enable without a shift in INWARD or OUTWARD
   * - ``cov_config_waits_capture``
     - ``fr_top``
     - an accepted CONFIG waits for the capture sequence to go idle
   * - ``cov_march_write_0``, ``cov_march_write_1``, ``cov_march_read_0``,
       ``cov_march_read_1``
     - ``fr_mbist``
     - a write of 0 or 1, or a read expecting 0 or 1, in data bit 0
   * - ``cov_march_four_operations``
     - ``fr_mbist``
     - four operations in a row at one address
   * - ``cov_order_row_up``, ``cov_order_row_down``, ``cov_order_column_up``,
       ``cov_order_column_down``
     - ``fr_mbist``
     - consecutive commands step the row (row-fast) or the column
       (column-fast) by one up or down
   * - ``cov_read_latency_1``, ``cov_read_latency_2``
     - ``fr_coll``
     - a compare in a collar of that read latency
   * - ``cov_bira_clean``, ``cov_bira_repaired``, ``cov_bira_unrepairable``
     - ``fr_bira``
     - a step ends with that status
   * - ``cov_fail_on_used_spare``
     - ``fr_bira``
     - a fail record with a spare-row hit
   * - ``cov_fuse_full``
     - ``fr_fuse``
     - FULL sets
   * - ``cov_damaged_record``
     - ``fr_fuse``
     - a reload ends with a memory flagged
   * - ``cov_lbist_grant``, ``cov_lbist_completed_run``
     - ``fr_lbist``
     - a start is granted, and a run ends with DONE
   * - ``cov_lbist_refused_at_decision``
     - ``fr_lbist``
     - a pending start is refused at the quiet point
   * - ``cov_lbist_abort_pending``, ``cov_lbist_abort_running``
     - ``fr_lbist``
     - ABORT withdraws a pending start, and ABORT ends a run
   * - ``cov_lbist_cap_fault_in_run``
     - ``fr_lbist``
     - CAP_FAULT is set while a run goes on
   * - ``cov_update_response``, ``cov_write_refused``
     - ``fr_axi``
     - an UPDATE is answered, and a write burst is refused whole
   * - ``cov_tap_into_slot``, ``cov_tap_and_update_tie``,
       ``cov_slot_ahead_of_update``
     - ``fr_axi``
     - a TAP update waits in the slot, meets an UPDATE in one cycle, and goes
       ahead of a waiting UPDATE
   * - ``cov_cut_in_burst``, ``cov_strobe_cut``
     - ``fr_axi``
     - a grant or source change cuts a PKT_IN burst, and a beat with partial
       strobes cuts one
   * - ``cov_in_full_stall``, ``cov_out_full``, ``cov_out_empty_read``
     - ``fr_axi``
     - PKT_IN holds WREADY low when full, PKT_OUT fills, and a read beat meets
       an empty PKT_OUT
   * - ``cov_core_reset_in_write``, ``cov_core_reset_in_read``
     - ``fr_axi``
     - ``rst_n`` falls inside a write and a read burst
   * - ``cov_address_before_core_reset_seen``, ``cov_update_pulse_swallowed``
     - ``fr_axi``
     - an address is taken while ``rst_n`` is low but not yet seen, and
       ``rst_n`` swallows a granted UPDATE pulse
   * - ``cov_w_before_address``, ``cov_w_beat_waits``
     - ``fr_axi``
     - a W beat is taken before its address, and a beat waits in the W
       register while the master offers the next
   * - ``cov_ar_on_last_fetch``, ``cov_r_buffer_full``, ``cov_r_late_fail``
     - ``fr_axi``
     - a read address is taken on the edge that fetches the last beat of the
       burst before, four beats wait in the read buffer, and a beat fetched
       whole fails before it is offered

Mutants
-------

``dv/mutants.tsv`` holds 47 one-line faults drawn by ``tools/mutants.py``
(half in control logic; M37 to M40 come from a later draw over the lines that
the core wrapper added or changed, M41 to M46 from one over ``fr_lbist`` and
the lines changed since the core wrapper, and M47 to M54 from one over the
lines added or changed for AXI access, all of which fell in ``fr_axi``; M49
has left the table with its line), each
with the test that should catch it. They are
deliberate test bugs, applied to a copy of the tree, never to the product.
``make mutants`` runs each on its copy; a mutant is killed when one of its
tests fails on a check (an error of the test environment, such as a missing
file, is no kill). A test column may name one cocotb test of its module as
``cocotb:NAME``. Only that test then runs, and the mutant is killed only if it
fails. A row whose test column reads ``equivalent:`` is settled by
the proof it names instead: M26 (the reset value of the MBIST update data,
which is read only after an update has loaded it) is proved equivalent to
``fr_mbist`` by eqy (``formal/mutants``, sby strategy with bitwuzla, depth 3),
and the same setup reports a difference for the reset value of the refused
flag and for M26 with an update taken in the first cycle after reset.

M17, M19 (reset values of the head's geometry registers), M05 (the reset
value of the head's CONFIG done flag) and M31 (the reset value of the node's
packet-type flag) are proved by k-induction on miters of two copies written by
hand (``fr_host_miter.sv``, ``fr_node_miter.sv``), with
every register asserted equal in both copies except those the mutant may
leave apart, each of which is tied to the state in which it is not read. The
node's clock-gate wrapper is turned into an enable on ``clk`` for these runs
only. M17 holds only with the ring modeled as returning what the head sent,
two cycles later, because ``fr_host`` alone does differ at its ports. For
each miter an unchanged copy passes and a fault on a nearby line is reported
different. M05 is proved on the head miter with the mutated ``fr_host_cfg``
in the second copy. The
flag is read only in the CONFIG check state, and the head enters that state
only through an accepted CONFIG header, whose start clears the flag in both
copies. The proof keeps the flag apart only while the head is outside the
CONFIG store, trailer and check states, and it runs with the logic BIST
inputs free, so generated words are covered as well as pad words. Its control
also sets the flag at a CONFIG start, so the check decides before the multiply
ends, and the same setup reports a difference at the ports. M51 (the reset
value of the AXI write beat address) is proved on a miter of two copies of
``fr_axi_wr`` (``fr_axi_wr_miter.sv``), with every other register equal and
the addresses kept apart only while no burst is open, because the address
loads at every edge at which AWREADY is high and only a beat reads it. The
registers without a reset are compared only while they are read. M54 (the
reset value of the UPDATE gap count) is proved on the same miter, with the
counts kept apart only while the port sees ``rst_n`` low, which clears the
count. Each control stops the mutant's register from loading or clearing,
and the same setup reports a difference. M36 (the OTP bit
index's reset value) is killed by the OTP model's check of the idle address
and bit. M11 and M23 are waived: they differ at ``fr_mbist``'s ports only in
reset and the cycle after it. Rows whose line has gone from the RTL leave the
table, and later draws add rows to keep 30.

What was run
------------

The figures of each run are in the README with the make target that measured
them. The tables above give each formal task's result as last run, and the
cover points and exclusions that ``make coverage`` checks.
