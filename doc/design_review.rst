Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, working concrete cases through it. A second set of
cases came from a later reading of the plan and the requirements. Each row
gives the failing case, its severity, the fix, and the test or run that covers
it. Tests are pytest modules under ``dv/tests`` and run by ``make test``.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A clock controller never acknowledges. A request that cannot be
       withdrawn hangs the next capture and defers the TCK write that would
       disable the domain forever. Simply dropping it lets a late acknowledge
       be taken by the next capture.
     - high
     - Timeout and a second bound; a domain that misses it is dead, left out
       of later requests and counted idle until a TCK write re-enables it. No
       request is raised while its synchronized acknowledge is high.
     - ``test_scan_capture``: dead domain, late and stuck acknowledge; ``fr_cap_chk``
   * - R2
     - A CONFIG with a CRC error is dropped, and the next PATTERN has the same
       length under the old geometry, so every node loads wrong bits.
     - high
     - A dropped or rejected CONFIG leaves the head unconfigured, and MASK,
       PATTERN and FLUSH are dropped until a good CONFIG.
     - ``test_scan_errors``: dropped CONFIG by CRC and by header, then patterns
   * - R3
     - Compare mode, PATTERN n+1 fails its CRC. Its lag entries survive and a
       plain re-send compares uncaptured stimulus, committing a false fail.
     - high
     - A trailer without commit discards pending responses; discard-unload
       flag; recovery is n-1 with discard-unload, then n and n+1.
     - ``test_scan_errors``: compare recovery with no false fail, and with a planted defect
   * - R4
     - The pass-start bit of a second pass's first fuse record reads 0, so
       reload resolves it into the first pass and a memory silently keeps an
       old repair.
     - high
     - The record header has its own check; a payload CRC failure flags its
       memory, a header failure flags the memories it may have hidden.
     - ``test_mem_top``: damaged records (skip, pass-start, payload, weak start bit); ``test_mem_model``: two passes with flips
   * - R5
     - All cores bypassed but one of width 1: padding each frame to a word
       puts padding through the whole pattern.
     - medium
     - Packets stay continuous for every F. Narrow frames are repacked onto
       ring words at the head and packed back at the tail.
     - ``test_scan_basic``: one core of width 1, frame widths 1, 26, 31, 32, 127, 128, 129
   * - R6
     - A 512 x 4 and a 256 x 16 memory in one step: a row range from the
       larger memory never visits rows 256 to 511 of the first.
     - high
     - Row and column ranges are each the maximum over the step's memories,
       and collars clip both.
     - ``test_mem_top``: two shapes in one step (memories 4 and 6, far rows), default and no-row builds
   * - R7
     - A capture PATTERN fails its CRC and the head holds the next payload for
       a release that never comes.
     - high
     - Only a committed capture trailer starts a capture and arms the hold.
     - ``test_scan_errors``: payload CRC error on each packet type, capture PATTERN included, then traffic
   * - R8
     - The last D responses of a pattern set would land in a packet that never
       comes.
     - medium
     - A FLUSH of D frames ends a set.
     - ``test_scan_basic`` (every set ends with FLUSH); ``make model``; ``test_scan_model``: lag over PATTERN and FLUSH
   * - R9
     - Normal mode with W = 5 and O = 8 writes responses into the next node's
       slot.
     - medium
     - Normal mode requires O <= W; the host rejects the CONFIG.
     - ``test_scan_errors``: CONFIG rules (O above W and four other rules)
   * - R10
     - Normal mode limited to 8 stimulus bits makes widths 1 to 16 impossible
       without compare mode.
     - high
     - Normal mode takes W up to 16, stepping the decompressor twice above 8.
     - ``test_scan_efficiency`` (normal mode, widths 1 to 16), ``test_scan_basic``: every width; not measured in the no-compare build
   * - R11
     - The capture sequence plus the drain costs 33 to 36 cycles per pattern,
       leaving efficiency at or below 97 percent.
     - medium
     - The head forwards the next header and warm-up frames during drain and
       capture and holds only the first shift word.
     - ``test_scan_efficiency``
   * - R12
     - The BIRA must-repair update is about 35 logic levels and cannot close
       in one cycle with forwarding.
     - high
     - Only row match and merge in the one-cycle loop; counts, votes and
       allocation pipelined with clearing of stages in flight.
     - ``test_bira_unit``: back-to-back fails on one row and on a retiring row, random sequences; ``make synth`` timing of ``fr_bira``
   * - R13
     - The collar for 1,024 x 64 counts 644 to 657 cells before fanout,
       against 650.
     - medium
     - No address pipeline and fail reduce at the group.
     - ``make synth`` (``syn/coll.ys``): 633 cells

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - One active core of width 1 makes F = 1, so the head sent 32 frames in 32
       cycles and the core shifted at 533 MHz, while core chains are timed for
       133 MHz. Any F below 128 had shifts closer than four cycles, and a lone
       core of width 16 needed two decompressor steps per cycle.
     - high
     - Frames below 128 bits start on a fresh ring word and leave the head at
       most one per four cycles; a node's shifts are then at least four cycles
       apart and its two decompressor steps can be sequential. Efficiency for
       such a configuration is bounded by F / 128.
     - ``test_scan_basic`` with the core models' spacing count and ``fr_node_chk``; frame widths below and at 128
   * - S2
     - Compare mode, PATTERN 5 is dropped and PATTERN 6 arrives with a good
       CRC. Its expected bits describe response 5 but the chains hold stimulus
       5, so a false sticky fail is committed. A dropped MASK does the same.
     - high
     - After a dropped or skipped MASK, PATTERN or FLUSH, or any bad header,
       the head enters resync and drops MASK, FLUSH and PATTERN until a
       PATTERN with the discard-unload flag.
     - ``test_scan_errors``: payload CRC and length errors on MASK, PATTERN and FLUSH with recovery; ``make model``
   * - S3
     - A CONFIG with a corrupted header is dropped as a bad header, so the old
       geometry stays active and a later PATTERN of the same length passes.
     - high
     - Every header CRC failure makes the head unconfigured.
     - ``test_scan_errors``: dropped CONFIG by header; ``make model``
   * - S4
     - A weak start bit reads 0, reload ends the image early and later
       programming overwrites burned records.
     - high
     - The image ends after the last non-blank slot; a non-blank slot with
       start 0 is a failed header, and appends go after the last non-blank
       slot.
     - ``test_mem_top``: damaged records, weak start bit of a second pass
   * - S5
     - A controller accepts a request just before the timeout and pulses after
       the request was dropped, corrupting the next pattern's load.
     - high
     - A timed-out request stays high and the host stays held until the
       acknowledge rises and falls, or the domain goes dead.
     - ``test_scan_capture``: late acknowledge after the timeout
   * - S6
     - A bad header bit in the first record of a pass discards every later
       record of that pass.
     - high
     - Reload tries each candidate index against the next records' CRC, which
       covers the index, and flags only the memories in the gap.
     - ``test_mem_top``: damaged records, skip of the first record; ``test_mem_model``: two passes with flips

Found during design
-------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - A bit-line defect plus two single cells: the fifth table row arrives
       before the bit-line's column reaches its third row, so BIRA called the
       map unrepairable. Agreement with the exhaustive allocator was 93.95
       percent on mixed random maps.
     - medium
     - A fifth row may stay in the table until the must-repair rules have run;
       only five rows left after them is an overflow. Agreement rose to 97.25
       percent, still under 99 (listed in the README).
     - ``test_bira_unit``: agreement on 2,000 maps, random sequences
   * - D2
     - A pad gap inside a frame below 128 bits let the later words of two
       frames reach a node 3 cycles apart, though frame starts were 4 apart.
     - high
     - Each word position of a frame is paced on its own.
     - ``test_scan_basic`` with 16 nodes and pad gaps; ``fr_host_chk``

Review of the later architecture changes
----------------------------------------

Three changes went through the same kind of review, by a reviewer who had only
the requirements and the plan: the head computing the ring geometry and the
node's slot engine, the compare origin derived at compare time, and the BIRA
reference that acts one record late.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - N = 3, patterns A then B. If the response entry were picked by the
       parity of the per-packet slot index, B's slot 0 would return A's slot
       2 response instead of slot 1's, and compares would use the wrong
       expected bits. With N = 1 the lag would become one slot.
     - high
     - The plan now says the parity bit turns at every slot of the node
       across PATTERN and FLUSH packets, as the node already does.
     - ``test_scan_basic``: every width with N = 19 and random sets;
       ``test_scan_errors``: compare recovery
   * - C2
     - Row 5 takes spare row 0, spare 0 fails and row 5 moves to spare 1,
       which clears entry 0. In a later pass row 9 fails and takes spare 0
       again, so the map is called repaired and the retest fails.
     - high
     - None yet. Keeping the bad entry works only for spare 0, because entry
       1 wins in the CAM; a bad bit per spare row in the repair layout and
       the fuse record is needed. Listed in the README.
     - none yet
   * - C3
     - A PATTERN commit is waiting to reach the pattern count when a CONFIG
       comes. If the waiting commit survived, the first fail after the
       CONFIG would report pattern 1 instead of 0.
     - medium
     - The plan states that a committed CONFIG drops the waiting commits,
       which the node does.
     - no directed test yet; ``fr_node_chk`` and the compare tests of
       ``test_scan_errors`` cover the count without a CONFIG in between
   * - C4
     - I above 8, the last slot ends in the last payload word and the next
       PATTERN header follows the trailer at once. If the ring reset at the
       header met the second step of that slot, either the last shift's
       stimulus or the next pattern's seed would be wrong.
     - medium
     - The specification now says the first step of a pattern starts from
       zero after every step of the slots before it. The node clears the
       ring one cycle after the header, a cycle after the last possible step.
     - ``test_scan_basic``: random sets with widths up to 16 and
       back-to-back packets; no directed test of the closest case
   * - C5
     - Records (8,{2}), (8,{2,5}), (2,{1,5}), (9,{3}), (1,{4}): the overflow
       rule at four entries spends a spare column on column 5 after step end
       and the map is called unrepairable, though rows 8 and 2 with columns
       3 and 4 repair it.
     - medium
     - None; the rule is never optimistic and the agreement target is met
       (99.50 percent or more per group). Firing it only at five entries
       would recover about two thirds of the misses. Listed in the README.
     - ``test_bira_unit``: agreement on 2,000 maps per group, misses printed
   * - C6
     - The architecture said decisions land a few cycles late with up to
       three rows beyond the table, which cannot reproduce a reference that
       acts one record late with a fifth entry.
     - medium
     - The architecture now describes the one-record-late engine with one
       overflow entry, as built.
     - ``test_bira_unit``: RTL equal to the model on every map and directed
       case
   * - C7
     - With N = 1 the last response of a pattern lands in the PATTERN after
       next, not the next one as the wording said.
     - low
     - Reworded.
     - ``test_scan_model``: response lag over PATTERN and FLUSH
   * - C8
     - The write-back margin was stated as eight cycles; the first word of
       slot k + 2 can come seven words after slot k completes (S = 128, W =
       8, x = 25), five cycles after a two-step shift.
     - low
     - Reworded; the registered compactor and write still fit.
     - ``fr_node_chk``; ``test_scan_basic`` with two-step slots
