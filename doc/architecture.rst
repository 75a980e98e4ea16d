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

   tck --> fr_tap (TAP, segment network) == fr_hs ==> fr_axi ==> clk-side registers
   AXI4 --> fr_axi: registers, update bus, PKT_IN to the head, PKT_OUT from the tail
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
   * - ``fr_wrap``
     - Core-boundary wrapper, one per core outside ``fr_top``: wrapper cells
       (``fr_wrap_cell``) in front of the core's chains and a mode mux on every
       functional input and output.
   * - ``fr_lbist``
     - Logic BIST: PRPG and packet generator in front of the head, MISR at
       the tail, and the ``clk`` side of the LBIST segment.
   * - ``fr_tap``
     - IEEE 1149.1 TAP and the segment network, crossing to ``clk`` through
       ``fr_hs``.
   * - ``fr_axi``
     - AXI4 subordinate for in-field access: register map, write image, the
       update bus that merges TAP updates and UPDATE writes, PKT_IN and
       PKT_OUT queues.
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
``fr_hs``, a four-phase handshake. Each half of ``fr_hs`` is reset by its own domain alone and sees the other
domain's reset through a reset synchronizer followed by ``fr_sync2`` on its own
clock, so one domain's reset reaches the other's registers only at that
domain's clock edges. Request and acknowledge leave a destination reset at 1,
so a request from before it is never taken again. A source in front of a
slower destination (the snapshot) waits after its own reset until it has seen
the acknowledge high. A transfer cut by a reset is delivered whole or lost, and
the specification lists the short windows in which a take is lost. The only other
crossing is the clock controllers' acknowledges, each synchronized in
``fr_cap``.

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
slot ``k + 2`` starts and refilled by that slot's own shift. A discard-unload
PATTERN clears both entries at each of its slots, because with N = 1 its one
slot never reads the entry of the other parity. The origin of a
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

The capture round trip sits between the last shift of one pattern and the
first of the next, so we keep it short. The sequence goes on as soon as every
clock controller has acknowledged, because a controller pulses before it
acknowledges. Each request then falls and its acknowledge falls in the
background, during the window, the settle and the next shifts, and only the
next request to that domain waits for the fall. The window counts from the
cycle in which the last synchronized acknowledge is seen. With 16 nodes and
settle, window and pulse count of 1 the head may send the held shift word 26
cycles after the trailer, which is about when the next header and six warm-up
frames have gone out anyway, so the hold costs next to nothing.

Core wrapper
------------

The wrapper lets a core be tested alone (inward) and the wires between cores
be tested with the cores left out (outward). We kept it out of the scan path:
its cells form 64 segments, each placed in front of one core chain, so the node
drives and reads the same 64 chains and a wrapped core just has longer chains.
The cells are scan cells of the core and take its own clock, shift strobe and
capture enable. A capture pulse from a clock controller of another domain would
otherwise have to cross into ``clk``, and a short pulse can be missed or caught
metastable, so the wrapper adds no crossing at all.

A wrapper cell is one flop without reset and two AND-OR muxes. The flop's
next state picks the previous cell, the functional value or itself through
three one-hot selects, and the functional path picks the functional value, the
flop or the safe value through three more. All six selects are decoded once per
wrapper from the mode, ``shift`` and ``capture``. In ``make synth`` a cell maps
to four ASAP7 cells: the flop, an AO221 and an AND2 for its next state, and an
AO22 for the functional path (an AO221 where the safe value is 1). There is no
update stage, so OUTWARD fabric outputs ripple while the cells shift, which
only matters to logic that is not scanned.

Each node keeps its core's mode and scan-enable gate in three flops with
reset, loaded from a two-bit staging register at the committed CONFIG trailer.
The gate is one AND of the global ``scan_en`` with the node's enable, so a core
left out of a test keeps its own flops out of scan mode. The head stores MODE
with the rest of the CONFIG word and keeps an accepted CONFIG in its check
state while its capture hold is armed. That flag already runs from the
committed capture trailer to the release, so it covers a capture that is armed
and one that runs, and the wait needs no new signal from ``fr_cap``.

.. list-table:: Wrapper and mode figures from ``make synth``
   :header-rows: 1

   * - Unit
     - Before
     - After
   * - ``fr_wrap``, 64 inputs and 64 outputs
     -
     - 523 cells (4.1 per wrapper cell), 700 ps slack
   * - ``fr_node`` (per-core slot)
     - 2,176 cells, 223 ps slack
     - 2,190 cells, 188 ps slack
   * - ``fr_host``
     - 5,954 cells, 385 ps slack
     - 6,018 cells, 415 ps slack

The slot grows by 14 cells, the mode register, the enable and the gate. Its
worst path is the same before and after (``ri_valid`` to the enable of a mask
clock gate), and the slack moved with the mapping of that shared logic. The
host grows by two stored MODE bits per node position and the wait.

Logic BIST
----------

Logic BIST reuses the whole scan path. ``fr_lbist`` is a second source at the
head's input: once granted, it hands the head complete PATTERN and FLUSH
packets built from a PRPG, in place of the words of the pad input queue, and
a MISR watches the words that the tail sends out. Nothing in the nodes,
decompressors, compactors or the capture sequencer changes, so the per-core
slot does not grow. The head still checks lengths, repacks, paces and holds
for capture, so a generated pattern moves exactly like a tester pattern.

We grant a run at the same quiet point at which the host and capture updates
are applied, and only once neither is pending, because a start decided on the
configuration of one cycle earlier can meet a CONFIG that fails its CRC or a
capture setting that is still waiting (design review L1 and L2). The head
takes the header check and CRC-16 of the generated packets as good, so the
generator builds no CRC (L5).

.. list-table:: Interface between ``fr_lbist`` and the other units
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``upd_valid[6]``, ``upd_data[113:0]``
     - ``fr_axi``, ``fr_lbist``
     - LBIST segment update on the update bus (``fr_lbist`` ports
       ``tap_wr_lbist`` and ``tap_wr_lbist_data``), one cycle; the data holds
       for UPD_GAP cycles from the pulse, and ``fr_lbist`` decodes the update
       a cycle later
   * - ``seg_lbist_rd[175:0]``
     - ``fr_lbist``, ``fr_tap``
     - LBIST segment read view
   * - ``lb_pending``
     - ``fr_lbist``, ``fr_host``
     - a start waits, so the pads stop at the next boundary as for an
       update
   * - ``lb_quiet``
     - ``fr_host``, ``fr_lbist``
     - quiet point for a start: pads and head at a boundary with
       ``in_ready`` low, ring empty, no hold armed, ``cap_hs_idle``, no host
       or capture update pending, no run active
   * - ``lb_geo_ok``
     - ``fr_host``, ``fr_lbist``
     - head configured and no enabled node in compare mode (registered)
   * - ``lb_pattern_len[15:0]``, ``lb_flush_len[15:0]``
     - ``fr_host``, ``fr_lbist``
     - PATTERN and FLUSH lengths of the geometry in effect
   * - ``lb_active``
     - ``fr_lbist``, ``fr_host``
     - run granted and not ended (registered); the head takes its words from
       ``lb_data``, keeps ``in_ready`` low, takes header checks and CRC-16 as
       good and holds host and capture updates
   * - ``lb_valid``, ``lb_data[31:0]``
     - ``fr_lbist``, ``fr_host``
     - next generated word, an AND-OR of flops and of the length inputs
   * - ``lb_pop``
     - ``fr_host``, ``fr_lbist``
     - the head takes ``lb_data`` in this cycle
   * - ``out_valid``, ``out_data``, ``out_sop``, ``out_eop``
     - ``fr_host``, ``fr_lbist`` (ports ``ret_valid``, ``ret_data``,
       ``ret_sop``, ``ret_eop``)
     - words leaving on the pads, with header and trailer marks
   * - ``cap_fault``
     - ``fr_cap``, ``fr_lbist``
     - a capture timed out or a domain went dead (one-cycle event)
   * - ``cap_hs_idle``
     - ``fr_cap``, ``fr_host``
     - sequence idle and every domain done with its handshake or dead, the
       condition under which a capture update is applied
   * - ``lbist_busy``, ``lbist_fail``
     - ``fr_lbist``, ``fr_top``
     - BUSY and FAIL for the top segment and status outputs

The PRPG holds the next two payload words, so a word is always ready and the
head never waits on the generator. Each of its new 32 bits is a four-input XOR of
state bits within five places of each other. ``fr_lbist`` decodes a segment
update a cycle after it arrives, from the held update data, so the wide field
compares stay off the load enables. It has no clock gates: a gate delays the
whole clock tree after CTS, and the 112 field flops that load straight from
the update data then miss hold by up to 109 ps, more than the flow can buffer
in a unit of this size.

.. list-table:: Logic BIST figures from ``make synth``
   :header-rows: 1

   * - Unit
     - Before
     - After
   * - ``fr_lbist``
     -
     - 1,482 cells, 753 ps slack
   * - ``fr_host``
     - 6,018 cells, 415 ps slack
     - 6,056 cells, 309 ps slack
   * - ``fr_tap``
     - 5,371 cells, 1,159 ps slack
     - 7,905 cells, 1,156 ps slack

The TAP grows by the 176-bit segment register, its 114 queued write bits, 176
more snapshot bits on each side of the crossing and 52 more update bits on
each side. The host grows by its source mux and the compare flag of the
CONFIG check.

AXI access
----------

In-field software reaches the block through ``fr_axi``, an AXI4 subordinate
on ``clk``. It gives memory-mapped access to every segment, a PKT_IN queue
that stands in for the pads at the head, and a PKT_OUT queue that keeps the
returned words for software. With logic BIST this makes a complete test with
no tester and no TCK. Nothing in the nodes, decompressors, compactors,
capture sequencer or memory units changes, and the per-core slot does not
grow.

::

   AXI4 (clk) --> fr_axi: port, register decode, write image, PKT_IN, PKT_OUT
                    |  update bus (TAP updates merged)          ^ returned words
   tck --> fr_tap == fr_hs ==> fr_axi --> every unit's update decode    |
   pads in --+                                                         |
             +--> fr_host_in (SOURCE mux) --> head --> ring --> tail --+--> pads out
   PKT_IN ---+                        ^ credit while KEEP

We put the source mux in front of the head's input register and framing, so
PKT_IN words are hunted, checked, paced and stopped at packet boundaries for
updates exactly like pad words, and a source change at the quiet point finds
the input buffer empty. ``fr_axi`` owns the update bus because it is the only
place where TAP updates and UPDATE writes meet. Its pulses are registered
and at least UPD_GAP (4) cycles apart. Its data is not copied into a register
of its own. A flop set at each pulse selects either the TAP crossing's data
register or the image, and each of those holds for longer than UPD_GAP cycles
after a pulse that took it. The crossing changes its data only with its next
update, at least 6 TCK cycles (about 64 ``clk`` cycles) later. The image
changes only by a later write beat, which the port passes on at the earliest
on the sixth edge after the pulse, after the UPDATE's B response or, when
the master restarts after an ``axi_rst_n`` alone, after the port has left
its own reset. ``rst_n`` clears both together with every unit. So a unit may
decode an update for up to UPD_GAP cycles after its pulse, and no longer,
because the data can change after that even without a new pulse. We checked
every unit against that: all of them take what they need from the bus by the
cycle after the pulse and show the update in their read view by the third
cycle, and their checkers assert it. Copying the data would cost 114 flops,
and at the layout of ``fr_axi`` alone every bit from the crossing would need
a long hold-buffer chain into them. The UPDATE response waits UPD_GAP cycles after the pulse
(design review A2).

The credit at the head is what keeps PKT_OUT from overflowing, because the
ring cannot stall. The head counts the ring words it has sent and not yet seen
at the tail and adds the words that the tail holds (its output word, skid word
and a part-packed word), the word it may send next and a margin for the
one-cycle view of the free count, and sends only while ``pk_out_free`` covers
them. The bound rests on one inequality, which ``fr_host_chk`` asserts for
every packet: no packet returns more words on the pads than it took on the
ring. Repacking (several ring words pack into one pad word) and the CONFIG
geometry words only add ring words, and the one case in which a ring word
gives two pad words, a trailer behind a part-packed word, follows a ring word
that gave none.

.. list-table:: Interface of ``fr_axi``
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``tap_wr_valid[6:0]``, ``tap_wr_data[113:0]``
     - ``fr_tap``, ``fr_axi``
     - a TAP update, one cycle; the crossing holds the data until its next
       update
   * - ``upd_valid[6:0]``, ``upd_data[113:0]``
     - ``fr_axi``, every unit
     - the merged update bus, one registered one-cycle pulse per update, data
       held for UPD_GAP cycles from the pulse, pulses at least UPD_GAP apart
       (connected to the units' ``tap_wr_*`` ports)
   * - ``seg_*_rd``
     - every unit, ``fr_axi`` and ``fr_tap``
     - segment read views, read by the port on the edge that fetches a beat
   * - ``pk_in_valid``, ``pk_in_data[31:0]``
     - ``fr_axi``, ``fr_host``
     - head of the PKT_IN queue
   * - ``pk_in_ready``
     - ``fr_host``, ``fr_axi``
     - the head's input takes the word (a flop, low unless SOURCE is 1)
   * - ``pk_cut``
     - ``fr_host``, ``fr_axi``
     - one-cycle pulse a cycle after a quiet point that grants a run or moves
       SOURCE from 1 to 0; empties PKT_IN and cuts the burst
   * - ``pk_keep``
     - ``fr_host``, ``fr_axi``
     - SOURCE and KEEP in effect and no run active; every word on ``out_valid``
       goes to PKT_OUT
   * - ``pk_out_free[8:0]``
     - ``fr_axi``, ``fr_host``
     - free PKT_OUT words, from a flop

``axi_rst_n`` and ``axi_en`` are asynchronous at the top and enter ``fr_axi``
through ``fr_sync2`` synchronizers, so the port state is reset just after a
``clk`` edge, while the handshake outputs drop with ``axi_rst_n`` at once. The
port sees ``rst_n`` through an ``fr_rst_sync`` and an ``fr_sync2`` and reads
only that copy, to refuse new addresses and to finish a burst with SLVERR. A
reset of either side alone therefore never leaves the master without a
response (design review A4).

A master that the interconnect resets can change its outputs between edges,
so nothing behind the port sees a master input before a port flop has taken
it (design review D18). A W beat goes into a one-beat register whose valid
flop alone decides the handshake. Its data flops load on ``clk`` with an
enable made of port flops, so they never disagree with that flop. They take
no clock gate, because a gated clock arrives later than the master's data can
change, and every bit would need a long hold-buffer chain at layout.
The write decode, the PKT_IN push, the image strobes and the UPDATE request
all work from the register. The other handshakes reach one flop each as
well. The AW take opens the data phase, the AR take starts the fetches, the
B take clears BVALID, and the R take sets one flop that the read pointer
adds in. The address fields load at every edge at which AWREADY or ARREADY
is high, taken or not, so a take that the reset cuts short leaves no flop
with another burst (design review D27).

On the read side every beat is fetched into a four-entry buffer on an edge
that port flops decide, and PKT_OUT pops only there. A beat waits two edges
before it is offered, because only then does the port's two-flop view of
``rst_n`` cover the edge of the fetch. A beat whose fetch met the reset is
failed and zeroed, and one fetched earlier is offered whole (design review
D19). Four entries are what one beat per cycle needs when the fetch cannot
see RREADY, because three beats are in flight while the oldest is being
taken. The beat on the edge at which ``rst_n`` falls relies on path length.
The reset reaches the synchronizer's first flop directly, and the beat's
data flops only through a register and the read mux, so a beat that the
reset touched is always seen as failed.

To keep the PKT_IN stream within a point of the pads, an empty W register
takes a beat whenever the port could take an address too, so the first beat
can come before or with its address, and the next read address is taken on
the edge that fetches the last beat of a burst. Neither the register nor the
buffer then adds a gap between bursts (design review D25), and WREADY is
still made of flops only (design review D30).

.. list-table:: AXI access figures from ``make synth``
   :header-rows: 1

   * - Unit
     - Before
     - After
   * - ``fr_axi``
     -
     - 3,959 cells, 508 ps slack
   * - ``fr_host``
     - 6,056 cells, 309 ps slack
     - 6,387 cells, 520 ps slack
   * - ``fr_top``
     - 81,264 cells, 307 ps slack
     - 85,295 cells, 417 ps slack

The 32 PKT_OUT words alone are 1,024 flops behind 32 clock gates, and the
image, the PKT_IN words and the read view mux hold most of the rest. With the
W register and the read buffer the port went from 3,822 to 3,959 cells, after
savings in its read path and the update bus's data register. The host grows
by its source mux, the shadow fields and the credit counters, and by about
100 cells where its next pad framing is worked out for each outcome of the
head's decision, which keeps the framing off the worst path of the whole
design. The gates raise the clock latency of the whole unit, so at the
layout of ``fr_axi`` alone every flop that takes a port almost straight
needs a long hold-buffer chain. That is why the W register takes no gate and
the update bus copies no data.

Memory test and repair
----------------------

The four groups run in parallel, one memory per group per step. The sequencer
broadcasts the command and, one and two cycles later, the read's row, column
and expected data, so the collars keep no address pipeline. Each step's row
and column ranges are the maxima over its memories, taken separately, and each
collar clips.

Each collar steers its columns through one decode that both data paths share.
Physical column k takes logical bit k, k - 1 or k - 2 under three one-hot
selects (keep, step1, step2), and logical bit i reads through the selects of
column i + 1, so every column of the write path and every bit of the read path
is one AND-OR gate. The selects come from flip-flops loaded from the repair
register: per group of eight columns, whether the group is kept at its first
column, double-stepped at its last, or either as a whole, and per position in
a group, whether it is kept or double-stepped in the group of c0 or c1. Each
select is one gate of those flip-flops. The flip-flops follow the repair
register one cycle late, which no access sees.

The whole-group flag of step1 repeats the other two, and we register it anyway.
Synthesis flattens the collar, and when step1 is decoded from keep and step2,
or the selects take any logic between the flip-flops and their own gate, the
mapper folds the decode into the column muxes. In our trials that cost 100 to
190 cells. With every select a gate of its own flip-flops, the selects and both
data paths map to the same 436 cells under every rewrite we tried.

The row CAM, with the test and functional address mux in front of it, is the
deepest logic of the collar, so the mapper sizes it for delay. Its count moved
between 68 and 93 cells with the form and order of the code around it, and it
is what moves the collar's total under harmless rewrites (638 to 645 cells for
the design below). The cells of ``fr_coll`` for a 1,024 x 64 memory split as
below. Each cell is counted once, by the outputs and flip-flops it feeds, and
the selects are the cells that feed both data paths.

.. list-table:: ``fr_coll`` cells, 1,024 x 64, 2R2C
   :header-rows: 1

   * - Function
     - Cells
   * - Repair register (34 flip-flops) and its clock gate
     - 36
   * - Column decode flip-flops (40) and their next-state logic
     - 88
   * - Column selects
     - 175
   * - Write path: test or functional data and column mux
     - 131
   * - Read path: column mux and compare
     - 130
   * - Row CAM, address and enable muxes, spare-row hit (2 flip-flops)
     - 74
   * - Compare valid
     - 4
   * - ``make synth`` total
     - 638

The BIRA engine registers each fail record at its input, together with a
summary of its columns: the lowest, the highest and the count, saturated at
three. In the next cycle the record merges into the failing-row table while
the round for it decides on the table as the previous record left it, and the
decision is applied at the same clock edge. The must-repair rules therefore
act one record late, which is why the table has one overflow entry beyond its
four and why there is no queue of fails to merge again.

Each table entry keeps its row, its column bitmap and the same summary as a
record. The column votes and the search for the lowest voted column read the
bitmaps, which costs a few gates per column. The row rule, the merge and the
removal of a column that took a spare column work on the summaries, which
costs a few comparators per entry, so no logic ever reduces a whole bitmap
of one entry. The summary is exact up to two columns. An entry with three or
more always takes a spare row in the next round (or the memory is lost), so
its count may stay at three after a spare column took one of its columns. A
bitmap may keep columns that new spare columns cover, and every read masks
them. The input stage masks a record with the new skips of its own cycle, and
the round takes the one skip given in between out of the record's summary.

Every column search works on groups of eight columns. A binary tree over the
groups passes up the first nonempty group and its number, and the bit is then
found inside that group, so for 144 columns the search is five multiplexer
levels deep. A record's count comes from the number of nonempty groups and
from the two end groups. Each new skip is kept decoded as its group and its
bit within the group, so the mask in front of the searches is one gate deep.
The input stage applies the mask only while the step runs. A step start always
finds the engine idle, so the start itself stays out of that path.

Without a free good spare row the column rule takes the lowest column of the
whole table. It can only fire when no entry has more columns than there are
free spare columns, so every entry is then exact and we take the least of
their lowest columns from ten comparators on the summaries instead of a third
vote over the bitmaps.

Each engine is sized by the widest and tallest memories of its own group.
After the last round every entry has at most two columns, so the final
allocation runs on the summaries, one letter per cycle, and borrows the
table's comparators to mark the entries that a spare column covers. Its
start is registered, a cycle after the round that decides nothing, so that
the round's decision and the allocator's first letter fall in separate
cycles.

The cells of ``fr_bira`` for group 1 (144 columns, 1,024 rows) split as
below. Each cell is counted once, in the first function in the table whose
registers it feeds, so shared control such as the row match is counted with
the bitmaps.

.. list-table:: ``fr_bira`` cells, group 1
   :header-rows: 1

   * - Function
     - Cells
   * - Column votes, skip masks with the new skips kept decoded, the two
       column searches and the least table column
     - 2,332
   * - Entry bitmaps and their update (720 flip-flops)
     - 1,669
   * - Input stage: record mask, column summary and register (175 flip-flops)
     - 764
   * - Entry rows and summaries, merge, row rule and decision
     - 1,262
   * - New spare rows and columns
     - 200
   * - Final allocation
     - 214
   * - Control, old repair and result
     - 693
   * - ``make synth`` total
     - 7,134

The fuse controller owns the repair image and is the only driver of the repair
chain. The image and the fuse records keep each memory's whole repair, the bad
bit of each spare row included, so that a later pass never gives a failed spare
row to another row. The chain carries only the fields the collar uses, and the
bad bits stay behind in the image. Records are compressed with skip counts.
Each carries a CRC-16 that also covers the memory index it resolves to, so a
lost position can only make records bad, never apply a repair to the wrong
memory, and reload re-finds the position by trying the CRC at each candidate
index.

A reload and an MBIST run never share the chain. We drop repair-done as soon
as a RELOAD write is accepted, also when it waits behind a PROGRAM pass, so no
run can start until the reload has shifted the chain. A PROGRAM alone leaves
repair-done high, and a run that starts during the pass shifts the chain only
between its steps, while the pass waits for the chain to be free.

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
     - one column decode, registered per group of columns and shared by both
       data paths, no parallel repair load, no address pipeline, fail reduce
       at the group (638 cells)
   * - Bus efficiency
     - at least 97 percent, 16 cores, widths 1 to 16, 256 shifts
     - head forwards the next header and warm-up during drain and capture,
       and the capture handshake finishes behind the release
   * - Wrapper cell
     - 5 cells or fewer, 64 inputs and 64 outputs
     - one flop and three gates per wrapper cell, selects decoded once per
       wrapper (4.1 cells)
   * - Encoding
     - at least 99 percent of cubes with 2 percent care bits
     - 8 injectors, warm-up of 6 slots
   * - BIRA
     - never optimistic, 99 percent agreement on 2,000 maps
     - exact six-order search, an overflow rule, table overflow the only loss
   * - AXI access, ``fr_axi``
     - 4,000 cells or fewer at 188 ps (architecture budget)
     - PKT_OUT words behind clock gates instead of enable muxes, an AND-OR
       read mux, the update data loaded from one-hot selects (3,964 cells,
       510 ps)
   * - BIRA area, group 1
     - 6,000 cells or fewer
     - not met (7,134 cells); record and entry summaries replace the reductions
       over each bitmap, and the bitmaps with their votes and searches still
       hold about 4,000 cells

Physical design
---------------

``make pnr`` places and routes the design with the stock OpenROAD flow scripts
on ASAP7. The whole ``fr_top`` is about 85,000 cells, too large for one layout
run in reasonable time and memory on our machines, so we lay it out unit by
unit. Every unit goes through one flow configuration
(``pnr/config.mk``) and one constraint file (``pnr/fr_unit.sdc``), and starts
from the netlist that ``make synth`` writes for it, in the same configuration:
the collar for a 1,024 x 64 memory, ``fr_grp`` and ``fr_bira`` for group 1, and
``fr_mbist`` and ``fr_fuse`` with the default memory list. ``fr_node`` carries
its decompressor and compactor. Before the flow starts, a tie cell is placed
behind every constant and a buffer between any two ports wired straight
together, as the flow's own synthesis would do. A collar's RAM array stays
outside the layout as it does in ``make synth``, so its pins are ports of the
unit. The core of a unit is sized at 40 percent utilization, except the collar
(8 percent) and the group mux (6 percent), whose port counts (about 650 and
1,400) set the die perimeter.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - ``clk``
     - 1,876 ps
   * - ``tck`` (``fr_tap``)
     - 20 ns, asynchronous to ``clk``; paths into the synchronizer flops are
       false paths, the handshake data into ``dst_data_q`` has a maximum delay
       of one ``clk`` period and no cross-clock hold, and any other crossing
       is timed and fails
   * - Input delay, maximum and minimum
     - 25 and 5 percent of the period of the port's clock
   * - Output delay, maximum and minimum
     - 25 and -5 percent of the period
   * - Input drive and output load
     - ``BUFx2_ASAP7_75t_R`` and 2 fF

Every port has both delays except the clocks (``clk``, ``tck`` and the clock
pin of a collar's RAM array, which ``clk`` drives straight through). The TAP
pins are timed against ``tck`` and every other port against ``clk``. The
resets are timed like any other input, because ``rst_n`` reaches the units
from the reset synchronizer in ``fr_top``, so recovery and removal are checked
as well. The negative minimum output delay makes an output hold for 5 percent
of the period after the edge, which is what the 5 percent minimum at the
neighbouring unit's input assumes.

The flow repairs setup and hold at the slow corner (SS, 0.63 V, 100 C) and the
fast corner (FF, 0.77 V, 25 C). After routing, ``pnr/check.tcl`` reads the
final database with the parasitics that the flow extracted and the constraints
of ``pnr/fr_unit.sdc`` itself and fails the unit
on any unrouted signal net, any violation in the router's DRC report, or
negative setup or hold slack at either corner. ``make -C pnr summary`` prints
a table from those checks. The README gives the result of every unit, with
the revision that each was laid out from. Layout cells include the port, hold
and clock tree buffers and the tie cells.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``dv/tests/test_gate_level.py`` synthesizes ``fr_top`` with two nodes and the
small memory list of the memory tests by the ``make synth`` recipe, and runs
the netlist in Icarus with the ASAP7 cell models, inside the testbench of the
top-level tests. Each RAM array is replaced by the testbench RAM model at its
RTL path, so the tests reach its fault table by the same name. Every flop
starts at X. The first test holds both resets and checks, at every ``clk``
cycle from the first one in reset until 200 cycles after ``sts_repair_done``
rises, that every control output is known (``in_ready``, ``out_valid``,
``scan_en``, ``core_shift``, ``core_se``, ``core_mode``, ``cap_req``,
``cap_pulses``, the OTP controls, ``tdo_en``, the AXI handshake outputs and
the status pins), and that the outputs the specification fixes during reset
have those values. ``otp_addr`` and ``otp_bit`` are checked from the third
cycle in reset, because a reset clears them only at its third ``clk`` edge. The second runs the top-level TAP test
(IDCODE, BYPASS and SNAPSHOT) on the netlist unchanged. Both run in
``make pnr`` and ``make regression``, not in CI, because each takes five to
fifteen minutes. The routed netlists are not simulated.
