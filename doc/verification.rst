Froe-DFT verification plan
==========================

We verify the block in three ways that share one set of rules. The cocotb
tests drive the ports and compare against the transaction model in
``dv/model``. Bound SystemVerilog checkers under ``rtl/chk`` watch handshakes,
invariants and cover points in every test run. SymbiYosys proves a few
properties at small sizes, where a random test is least likely to find a
fault: slot placement on the ring, the handshake crossing, ownership of the
repair chain, the OTP program rule and the head's configuration rule. Every
proved property is also written as a concurrent assertion in a bound checker,
so the tests check it at full size.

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
     - four-phase rules, one update in flight, each update delivered once
       with its own data within 4 destination edges
   * - ``fr_fuse_chk.sv``
     - ``fr_fuse``
     - OTP strobe rules, no pulse on a bit that last sensed as 1 or was
       pulsed since, chain shifts only between steps or during a reload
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
unless each one ends as expected: PASS, or FAIL for the two tasks kept as
expected failures of known faults. A task that runs out of time or returns
UNKNOWN fails the target. ``make formal-long`` runs the two fuse tasks that
have not been decided yet, outside CI. The work folders are under
``build/formal``.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Engine
     - Bound
     - Result and time
   * - ``fr_hs.prove``
     - every accepted update is delivered once, in order, with its own data,
       within 4 destination edges after the first source edge that follows
       the accept; both clocks free
     - abc pdr
     - unbounded
     - PASS, 29 s
   * - ``fr_hs.resets``
     - the same with a reset of either side at any time: an update may be
       lost but is never delivered twice or with other data
     - abc pdr
     - unbounded
     - FAIL, kept as an expected failure (see below)
   * - ``fr_host.prove``
     - a PATTERN header on the ring only while the head is configured, and
       only after a CONFIG left on the ring with COMMIT; pads, ring return,
       capture side and TCK writes free, ``NUM_NODES`` 2
     - abc pdr
     - unbounded
     - PASS, 12 s
   * - ``fr_host.cover``
     - a PATTERN header reaches the ring, so the proof above is not vacuous
     - smtbmc boolector
     - 60 steps
     - reached at step 57, 8 min
   * - ``fr_fuse.otp``
     - no program pulse on a fuse bit while it is burned
     - abc pdr
     - unbounded
     - undecided, stopped by its 900 s limit; run by ``make formal-long``
       outside CI until it can be decided
   * - ``fr_fuse.chain``
     - the repair chain shifts only while ``repair_done`` is low, or while
       MBIST runs between the last BIRA result of a step and the step-done
       strobe; no PROGRAM with RELOAD in one write
     - abc pdr
     - unbounded
     - PASS, 3 min
   * - ``fr_fuse.chain_program_reload``
     - the same with PROGRAM and RELOAD in one write allowed
     - abc pdr
     - unbounded
     - FAIL at step 204, 7 min, kept as an expected failure (see below)
   * - ``fr_fuse.cover``
     - a program pulse and a chain shift during a run are reachable
     - smtbmc boolector
     - 250 steps
     - chain shift during a run reached at step 113; program pulse not
       reached by step 150 when the 900 s limit stopped it; run by
       ``make formal-long`` outside CI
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

The bound that ``make formal`` runs is 13 cycles. One cycle is reset, the
longest packet of these sizes is 8 words (header, 6 payload words with N 2 and
S 12, trailer), and the ring adds 3 register stages, so 13 cycles take a whole
pattern through all three nodes and the ring output, with idle cycles wherever
the packets are shorter. A bound of 20 cycles, run once outside CI, takes two
such packets back to back and so also the state one pattern leaves for the
next. Longer streams are checked by ``fr_node_ring_chk`` in simulation, which
runs the same properties on every ring word of every test. An unbounded
engine (abc pdr) did not finish on this harness within 20 minutes.

The handshake crossing
~~~~~~~~~~~~~~~~~~~~~~

``formal/fr_hs_prop.sv`` drives ``fr_hs`` with both clocks as free inputs
under a global step (``multiclock on``). Both resets are applied at the
start. The source offers nothing before the destination's second edge after
reset, because the destination ignores a request that it finds high when it
leaves reset, and a reset never changes in the same step as its clock's
rising edge.

The ``resets`` task fails. Its trace shows two faults of the wrapper when
the clocks run at similar rates. A source reset that cuts a request which the
destination has already sampled, followed by a new update, makes the
destination see two request pulses and deliver the new update twice. When the
destination samples a cut request late, it delivers the source's hold
register, which the source had meanwhile loaded from ``src_data`` while it
waited for the old acknowledge, so it delivers data that was never accepted.
The task stays in the list with ``expect fail`` until the wrapper is changed.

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

The ``chain_program_reload`` task fails, and its trace shows a real case. A
PROGRAM with RELOAD in one write keeps ``repair_done`` high while the pass is
programmed, so a START is accepted, and the reload that follows the pass then
drops ``repair_done`` and shifts the repair chain while a step is testing. The
specification allows both halves (MBIST may start while a pass is programmed,
and PROGRAM with RELOAD reloads after the pass) but does not say what happens
when they meet. The ``chain`` task proves the rule for every other write.

The ``otp`` task did not finish. The rule is still checked in every test by
``a_pulse_reads_zero`` in ``fr_fuse_chk``, which is stronger: every pulse must
follow a sense of its word that read the bit as 0, with no pulse of that bit
since.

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

What was run
------------

The formal tasks that ``make formal`` runs were run on this revision, all in
parallel on 8 cores in about 7 minutes, and each ended as the table says; the
two ``make formal-long`` tasks were run once before, with the results in the
table. ``make coverage`` was run over the whole suite of ``make test`` (30
coverage files), with the March test's column-fast retest added after that run
and run alone: 92.37 percent of lines and 95.55 percent of branches, and every
cover point above hit. The 36 exclusions are the constant functions of the
memory list, the skip decode that Verilator does not instrument, and the RAM
array that the testbench replaces.
