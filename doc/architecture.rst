Froe-DFT architecture
=====================

Froe-DFT carries compressed scan patterns from a pad deserializer to up to 32
cores over a 32-bit packet ring, and tests and repairs the SoC's SRAMs with a
shared microcoded March engine, one repair analyzer per memory group and a
4,096-bit OTP fuse array. The ports, formats and rules are in the interface
specification; this page explains how the units fit together and why.

Block diagram
-------------

::

   pad deserializer                                          pad serializer
     in_valid/ready/data                                     out_valid/data
          |                                                        ^
     +----v--------------------- fr_host ------------------------+ |
     | head: hunt, checks, CRC-16, CONFIG buffer, pacing, hold   | |
     | tail: repack, CRC-16, status                               +-+
     +----+-------------------------------------------------^----+
          | ring word (valid, sop, eop, commit, 32 data bits)  |
     +----v----+   +---------+         +---------+            |
     | fr_node |-->| fr_node |-- ... ->| fr_node |------------+
     | fr_dcmp |   | fr_dcmp |         | fr_dcmp |
     | fr_cmpt |   | fr_cmpt |         | fr_cmpt |    fr_cap: scan enable,
     +--+---^--+   +--+---^--+         +--+---^--+    capture req/ack
        |   |         |   |               |   |
      core 0 chains  core 1 ...         core N-1

   tck --> fr_tap (TAP, segment network) == fr_hs ==> clk-side registers
   fr_mbist ==> fr_coll (one per memory) ==> fr_grp x 4 ==> fr_bira x 4
   fr_fuse: repair image, OTP program/sense, reload, repair chain
   fr_top: all of the above, status aggregation, build options

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Role
   * - ``fr_host``
     - Bus head and tail. Checks packets, keeps the configuration, paces
       narrow frames, holds the stream during capture, rebuilds the CRC on the
       way out.
   * - ``fr_node``
     - One per core, one register stage on the ring. Finds its slots without a
       divider, feeds the decompressor, shifts the chains, writes responses in
       place and runs compares.
   * - ``fr_dcmp``
     - 48-bit ring generator with 8 injectors and a 64-output phase shifter.
   * - ``fr_cmpt``
     - Chain masks and the XOR tree from 64 chains to 8 and then O outputs.
   * - ``fr_cap``
     - Scan enable and the capture handshake with the clock controllers.
   * - ``fr_tap``
     - IEEE 1149.1 TAP and the segment network, crossing to ``clk`` through
       ``fr_hs``.
   * - ``fr_mbist``
     - March sequencer with a 16-instruction store and a 144-bit background.
   * - ``fr_coll``
     - Memory collar: test mux, row CAM, column shift, compare, repair
       register.
   * - ``fr_grp``
     - Per-group fail register, fail reduce and sticky fail bits.
   * - ``fr_bira``
     - Repair analysis for two spare rows and two spare columns, one fail per
       cycle.
   * - ``fr_fuse``
     - Repair image, repair chain, record compression, OTP programming and
       reload.

Clocks
------

``clk`` runs at 533 MHz (1,876 ps) and ``tck`` at 50 MHz, asynchronous to each
other. Every single-bit crossing uses ``fr_sync2`` and every multi-bit one uses
``fr_hs``, a four-phase handshake whose destination ignores a request that was
already high when it left reset. The only other crossing is the clock
controllers' acknowledges, each synchronized in ``fr_cap``.

Scan delivery
-------------

The ring is a plain pipeline with no backpressure, so the spacing of words that
leaves the head is the spacing every node sees. That is what lets the head
alone guarantee the core shift rate. A core's chains are timed for one shift
every four cycles (133 MHz). When the frame is 128 bits or wider a node's
slots are at least four words apart anyway. A narrower frame is placed on
whole ring words and the head sends at most one frame every four cycles, so
bus efficiency for such a configuration is bounded by F / 128. With the
customer's design point (16 cores of 8 bits, F = 128) the ring runs full.

Each node tracks its next slot as a word count and a 5-bit offset and adds the
frame stride after each slot, so no node divides. A slot of more than 8
stimulus bits steps the decompressor twice; the node has four cycles between
slots, so the two steps are sequential.

The slot tracking of a node is its own module, ``fr_node_ring``, written for
any ring word width so that the slot invariant can be proved on a 4-bit ring.
It sees the ring word and the node's geometry and knows nothing of opcodes or
CONFIG words; ``fr_node`` decodes those and owns the ring register. Its ports
are fixed as below, because the proof harness instantiates it directly.

.. list-table:: ``fr_node_ring`` parameters and ports
   :header-rows: 1

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``WORD_W``, ``WORD_BITS_W``
     - param
     -
     - ring word width (32) and its log2 (5)
   * - ``SLOT_W``, ``SLOT_W_W``
     - param
     -
     - largest slot width (16, at most ``WORD_W``) and the width of a W value (5)
   * - ``SKIP_W``, ``COUNT_W``
     - param
     -
     - width of a word count (5) and of a slot count (17)
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and asynchronous reset
   * - ``ri_valid``, ``ri_sop``, ``ri_eop``, ``ri_data``
     - in
     - 1, 1, 1, ``WORD_W``
     - ring word entering the node
   * - ``pkt_live``
     - in
     - 1
     - sampled with a header word: the packet carries slots of this node
       (PATTERN or FLUSH, node configured and enabled)
   * - ``slot_count``
     - in
     - ``COUNT_W``
     - slots of this node in the packet (N or D), sampled with the header
   * - ``slot_width``
     - in
     - ``SLOT_W_W``
     - W, 1 to ``SLOT_W``, stable while a packet passes
   * - ``prefix_words``, ``prefix_bits``
     - in
     - ``SKIP_W``, ``WORD_BITS_W``
     - prefix offset ``x = prefix_words x WORD_W + prefix_bits``, stable
   * - ``stride_words``, ``stride_bits``
     - in
     - ``SKIP_W``, ``WORD_BITS_W``
     - ring stride S in the same form, at least ``WORD_W``, stable
   * - ``wb_data``
     - in
     - ``SLOT_W``
     - value written into the next slot to start, sampled in its first word
   * - ``slot_start``
     - out
     - 1
     - the input word holds the first bit of a slot; ``wb_data`` is taken
   * - ``slot_done``
     - out
     - 1
     - the input word holds the last bit of slot ``slot_index``
   * - ``slot_index``
     - out
     - ``COUNT_W``
     - index of the slot completing, counted from 0 in each packet
   * - ``slot_data``
     - out
     - ``SLOT_W``
     - the W bits of that slot with ``slot_done``, bit ``t`` being slot bit ``t``;
       bits at and above W are undefined
   * - ``wo_data``
     - out
     - ``WORD_W``
     - ``ri_data`` with every bit of this node's slots replaced by the
       ``wb_data`` bit of its slot, combinational

Slot ``k`` of a packet is ring stream bits ``kS + x`` to ``kS + x + W - 1``,
counted over the payload words from the first after the header. Both
``slot_start`` and ``slot_done`` can be high in one cycle, for the same slot or
for the end of one slot and the start of the next.

Responses are written with a fixed lag of two slots. The response of a shift is
only stable a cycle after the shift. The first word of slot ``k + 2``, where
the write-back value is taken, can come as few as seven words after the word
that completes slot ``k`` (S = 128, W = 8, x = 25), which is five cycles after
a shift that follows two steps. That still leaves a registered compactor and a
registered write.

Inside ``fr_node_ring`` a straddling slot is read through a window made of the
top ``SLOT_W - 1`` bits of the previous payload word and the current word, so
the end of one slot and the start of the next can share a word. Its write-back
value is rotated into place once, in the slot's first word, and the part that
belongs to the next word is held. The module has no clock gates, so that it can
be proved on its own. Stimulus bits are registered in the completing word and
the decompressor steps in the next cycle, or the next two. The phase shifter
reads the stepped state, so the shift still comes one or two cycles after the
completing word, and every clock-gate enable in the node is either a register
or the payload decode of the input word ANDed with registers.

A response waits in one of two entries chosen by a parity bit that turns at
every slot of the node, counted across PATTERN and FLUSH packets and not
restarted by a header, because slots ``k`` and ``k + 2`` of that count have
the same parity. The per-packet slot index would not do, since with an odd N
the first slot of the next packet has the parity of the last one. The entry is read when
slot ``k + 2`` starts and refilled by that slot's own shift. The origin of a
failing compare is not carried with the response. Its shift number is derived
from the slot index ``k`` of the compare, as ``k - 2 - P``, or ``N - 2 + k - P``
in the first two slots of a packet, and zero when P + C is 1. Its pattern
number is the node's pattern count, to which each committed PATTERN or CLEAR
is applied only after the next two slots, the last ones that can still compare
a response of the earlier pattern. For example, with N = 1 the response of
pattern 5 is compared in the single slot of pattern 7, and the count reads 5
there because the commits of patterns 5 and 6 are still waiting. A committed
CONFIG drops the waiting commits along with the count, so the first pattern
after it is pattern 0.

The per-core slot (``fr_node`` with ``fr_dcmp`` and ``fr_cmpt``) is counted by
``make synth``. The rows below split it by function. They come from a
partitioned synthesis of the same RTL, in which each function's cells are
grouped by their source lines and mapped group by group with the same libraries,
so their sums run a few percent above the flat totals. The first column is the
design that parsed the CONFIG in place, the second the present one.

.. list-table:: Per-core slot cells
   :header-rows: 1

   * - Function
     - Before
     - After
   * - Ring stage (word decode, packet state, STATUS insert, register)
     - 144
     - 114
   * - Position tracking (slot position, slot count, phase)
     - 320
     - 405
   * - Slot extraction (alignment, held bits, stimulus registers)
     - 284
     - 364
   * - Write-back (pending responses, rotation, region, held part)
     - 292
     - 411
   * - Decompressor ring
     - 110
     - 109
   * - Phase shifter
     - 115
     - 116
   * - Masks
     - 148
     - 143
   * - XOR tree
     - 89
     - 89
   * - Compare
     - 104
     - 104
   * - Status (pattern count, origin, sticky fail)
     - 205
     - 216
   * - Configuration (word index, CONFIG and geometry registers)
     - 324
     - 204
   * - Clock gates
     - 22
     - 22
   * - Sum of the rows
     - 2,157
     - 2,297
   * - ``make synth`` total
     - 2,086
     - 2,170

The slot is above its budget of 1,200 cells. Most of its cells sit in the
bit-granular slot logic (position tracking, extraction and write-back), where
every word-wide selection costs about two cells per bit, because the library
set has no two-input multiplexer and registers with a hold need one. Taking
the geometry from the head removed the adders and comparators across CONFIG
words, but a slot engine that must accept any stride of a word or more, and a
word that ends one slot and starts the next, costs more than the one it
replaced.

The head keeps the last accepted configuration and goes unconfigured on any
event that could have lost a CONFIG, including every header CRC failure,
because the opcode of a bad header cannot be trusted. After any lost MASK,
PATTERN or FLUSH it enters resync and forwards no further ones until a PATTERN
with the discard-unload flag, so a compare can never be run against chains
that hold uncaptured stimulus.

Memory test and repair
----------------------

The four groups run in parallel, one memory per group per step. The sequencer
broadcasts the command and, one and two cycles later, the read's row, column
and expected data, so the collars keep no address pipeline. Each step's row
and column ranges are the maxima over its memories, taken separately, and each
collar clips.

The BIRA engine keeps only the row match and bitmap merge in its one-cycle
loop. The must-repair rules act one record late: while a record merges, the
round for it decides on the table as the previous record left it, and the
decision is registered and applied in the next cycle, masked into every read
of the table until then. That is why the table has one overflow entry beyond
its four, and why there is no queue of fails to merge again. Each engine is
sized by the widest and tallest memories of its own group, and the final
six-order allocation runs in a few dozen cycles after the step ends.

The fuse controller owns the repair image and is the only driver of the repair
chain. Records are compressed with skip counts; each carries a CRC-16 that
also covers the memory index it resolves to, so a lost position can only make
records bad, never apply a repair to the wrong memory, and reload re-finds the
position by trying the CRC at each candidate index.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Requirement
     - How it is met
   * - Clock
     - 533 MHz at the slow ASAP7 corner
     - every path at most about one 32-bit add or eight XOR levels
   * - Per-core slot
     - node, decompressor and compactor in 1,200 cells or fewer
     - not met (2,170 cells); the geometry comes from the head, but the
       bit-granular slot logic holds about 1,200 cells alone
   * - Collar, 1,024 x 64, 2R2C
     - 650 cells or fewer
     - no parallel repair load, no address pipeline, fail reduce at the group
   * - Bus efficiency
     - at least 97 percent, 16 cores, widths 1 to 16, 256 shifts
     - head forwards the next header and warm-up during drain and capture
   * - Encoding
     - at least 99 percent of cubes with 2 percent care bits
     - 8 injectors, warm-up of 6 slots
   * - BIRA
     - never optimistic, 99 percent agreement on 2,000 maps
     - exact six-order search, an overflow rule, table overflow the only loss
