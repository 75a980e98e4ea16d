Froe-DFT interface specification
================================

Froe-DFT has two halves that share a clock and a TAP. The scan half takes
compressed patterns from a pad deserializer as packets, carries them round a
ring of per-core nodes that decompress them into the core chains, compacts the
responses back into the same packets and returns them to the pad serializer.
The memory half runs a microcoded March test on the SoC memories through
collars, analyzes the fails for two spare rows and two spare columns per
memory, and keeps the repairs in an OTP fuse array that is reloaded at reset.
This page gives everything seen at the ports and registers. Field positions
are also in the localparam include files under ``rtl/include``, and the two
must agree.

Clocks and resets
-----------------

``clk`` (533 MHz) runs all logic except the TAP. ``tck`` (50 MHz) runs the TAP
and the shift stages of the segment network and is asynchronous to ``clk``.
``rst_n`` and ``trst_n`` are active-low asynchronous resets. ``rst_n`` is
released to the ``clk`` logic through a reset synchronizer, so the logic leaves
reset on the second ``clk`` edge after ``rst_n`` rises.

Each reset may be applied alone.

.. list-table::
   :header-rows: 1

   * - Reset
     - What it does
   * - ``rst_n`` alone
     - All ``clk`` logic returns to its reset state: the host is unconfigured,
       nodes hold no pending responses and clear their sticky status, the ring
       is empty, ``fr_cap`` is idle with its segment fields at reset values,
       MBIST is idle, the fuse controller starts a reload, a logic BIST run
       ends with its segment cleared, and every ``clk``
       side register of the segment network takes its reset value. While
       ``rst_n`` is low ``in_ready``, ``out_valid``, ``core_shift``,
       ``core_se``, ``cap_req``, ``otp_prog`` and ``otp_sense`` are low,
       ``scan_en`` is high and every ``core_mode`` is FUNCTIONAL. ``otp_addr``
       and ``otp_bit`` are cleared a few cycles later, as described under OTP
       interface. The top segment's ``CLK_RESET_SEEN`` bit is set. A segment update
       in flight is delivered whole or lost, never half applied, and the update
       counter in the top segment tells which. An update that the TCK side
       takes on the first or second TCK edge after ``rst_n`` falls is in
       flight too. Later updates wait on the TCK side and cross once ``rst_n``
       is high. Status read from TCK shows
       the reset state, as described under TAP and segment network.
   * - ``trst_n`` alone
     - The TAP goes to Test-Logic-Reset, the instruction becomes IDCODE and
       every segment insertion bit closes. ``tdo_en`` is low and no update
       leaves the TCK side while ``trst_n`` is low. ``clk`` side registers keep
       their values. An update in flight is delivered whole or lost, and
       updates still queued on the TCK side are dropped.
   * - ``axi_rst_n`` alone
     - The AXI port ends its bursts with no response and leaves the rest of
       the block alone, as described under AXI access.

No port accepts a transfer while the logic behind it is in reset. The AXI port
handles write handshakes on the two ``clk`` edges it takes to see ``rst_n`` as
if they came just before the reset, and fails every read beat it fetches after
the reset (AXI access, Resets). The first
``clk`` cycle in which ``in_ready`` can be high is the first cycle after the
synchronized reset is released.

``rst_n`` asserts between ``clk`` edges, and the outputs it clears (``in_ready``,
``out_valid``, ``core_shift``, ``core_se``, ``core_mode``, ``cap_req``,
``cap_pulses``, ``otp_prog`` and ``otp_sense``) change with it, not at an edge.
Logic that samples them must be reset by ``rst_n`` as well or tolerate one
cycle of mixed values. This holds for the pad deserializer and serializer and
for a core that is tested, which the SoC resets after a test in any case. A
core held SAFE by a disabled node, whose clock runs on ``clk`` through the
reset, sees its mode return to FUNCTIONAL between edges. A clock controller
that has already taken a request can see ``cap_pulses`` change as the reset
clears it, and then gives 1 to 4 pulses on the capture that the reset ends.

Segment updates cross from ``tck`` to ``clk``, and the status snapshot from
``clk`` to ``tck``, through a four-phase handshake. Its source takes an update
from the TCK update queue (or the ``clk`` status) and holds it, and its
destination delivers it as one register write (or one snapshot copy). Each
half of the handshake is reset by its own domain alone. The TCK half is reset
by ``trst_n`` through a reset synchronizer, so it leaves reset on the second
TCK edge after ``trst_n`` rises. A half sees the other domain's reset only
through a synchronizer on its own clock, so a reset of one domain changes the
other domain's registers and outputs only at that domain's clock edges. The
crossing needs ``clk`` at least three times as fast as ``tck``. Every crossing
keeps these rules:

* A half takes no update and delivers none while its own reset is asserted,
  and the source takes none while it sees the destination in reset.
* Every update taken is delivered at most once, whole, with exactly the bits
  taken. Nothing is delivered that was not taken.
* An update in flight when either reset asserts is delivered whole or lost.
  One delivered after a source reset asserts is delivered by the second
  destination edge after it.
* An update with no reset of either domain between its take and its delivery
  is delivered exactly once and in order, by the third destination edge after
  the take, unless it was taken in a loss window of the table below.
* A source that offers updates all the time gets one delivered within the
  bound in the table, counted from the later reset release or from the last
  delivery.

The table counts rising edges of the clock named in each entry. In silicon a
synchronizer can add one edge when its input changes just before an edge.

.. list-table:: Crossing timing
   :header-rows: 1

   * - Event
     - Segment updates (TCK to ``clk``)
     - Status snapshot (``clk`` to TCK)
   * - The source sees the destination reset and takes nothing more
     - third TCK edge after ``rst_n`` falls
     - third ``clk`` edge after ``trst_n`` falls
   * - The destination sees the source reset
     - second ``clk`` edge after ``trst_n`` falls
     - second TCK edge after ``rst_n`` falls
   * - The destination sees the source leave reset
     - fourth ``clk`` edge after the TCK half leaves reset
     - fourth TCK edge after ``rst_n`` rises
   * - First take after a reset, at the earliest
     - fifth TCK edge after ``trst_n`` rises, and fifth TCK edge after
       ``rst_n`` rises
     - third ``clk`` edge after the TCK half drops its acknowledge, which it
       does on the fifth TCK edge after ``rst_n`` or ``trst_n`` rises
   * - Source ready again after a take or a reset release, at the latest
     - fifth TCK edge
     - seventh TCK edge
   * - Delivery of an update offered all the time, at the latest
     - seventh TCK edge
     - ninth TCK edge
   * - Takes that can be lost although they come after the reset
     - those on the first and second TCK edges after ``rst_n`` falls
     - those before the fifth TCK edge after ``rst_n`` rises, and those on
       the first and second ``clk`` edges after the TCK half leaves reset

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Main clock and its reset.
   * - ``in_valid``, ``in_ready``, ``in_data``
     - in, out, in
     - 1, 1, 32
     - Pad deserializer. A word moves in a cycle with both valid and ready high.
   * - ``out_valid``, ``out_data``
     - out
     - 1, 32
     - Pad serializer. It takes every word with ``out_valid`` high and has no
       backpressure.
   * - ``scan_en``
     - out
     - 1
     - Global scan enable, low only during the capture sequence.
   * - ``core_shift``
     - out
     - NUM_NODES
     - Shift enable per core, a one-cycle pulse per shift.
   * - ``core_si``, ``core_so``
     - out, in
     - 64 x NUM_NODES
     - Scan input and output of chain ``c`` of core ``n`` at bit ``64n + c``.
   * - ``core_se``
     - out
     - NUM_NODES
     - Scan enable of core ``n`` at bit ``n``: ``scan_en`` while node ``n`` is
       enabled in its active configuration, else low (see Core wrapper).
   * - ``core_mode``
     - out
     - 2 x NUM_NODES
     - Wrapper mode of core ``n`` at ``[2n+1:2n]`` (see Core wrapper).
   * - ``cap_req``, ``cap_pulses``, ``cap_ack``
     - out, out, in
     - ND, 2 x ND, ND
     - Capture handshake per clock domain. ``cap_pulses[2d+1:2d]`` is the pulse
       count minus one and is stable while ``cap_req[d]`` is high.
       ``cap_ack`` is asynchronous.
   * - ``mem_en``, ``mem_we``, ``mem_addr``, ``mem_wdata``, ``mem_rdata``
     - in, in, in, in, out
     - per memory
     - Functional port of memory ``m``: enable, write, word address
       ``mem_addr[13m +: 13]``, data ``[144m +: width]``. Unused data bits of
       ``mem_rdata`` read zero.
   * - ``otp_addr``, ``otp_bit``, ``otp_prog``, ``otp_sense``, ``otp_rdata``
     - out, out, out, out, in
     - 7, 5, 1, 1, 32
     - OTP macro program and sense interface.
   * - ``tck``, ``trst_n``, ``tms``, ``tdi``, ``tdo``, ``tdo_en``
     - in, in, in, in, out, out
     - 1
     - IEEE 1149.1 test access port.
   * - ``sts_repair_done``, ``sts_mbist_busy``, ``sts_mbist_fail``,
       ``sts_scan_fail``, ``sts_cap_fault``, ``sts_lbist_busy``,
       ``sts_lbist_fail``
     - out
     - 1
     - Status outputs, the same bits as in the top segment.
   * - ``axi_rst_n``, ``axi_en``
     - in
     - 1
     - Reset of the AXI port's handshake state, and the port enable from the
       SoC's security logic (see AXI access). Both are asynchronous.
   * - ``axi_aw*``, ``axi_w*``, ``axi_b*``, ``axi_ar*``, ``axi_r*``
     - in, out
     - AXI4
     - AXI4 subordinate on ``clk``: ``awid``, ``awaddr`` (12), ``awlen``,
       ``awsize``, ``awburst``, ``awlock``, ``awcache``, ``awprot``,
       ``awqos``, ``awvalid``, ``awready``; ``wdata`` (32), ``wstrb``,
       ``wlast``, ``wvalid``, ``wready``; ``bid``, ``bresp``, ``bvalid``,
       ``bready``; the read channels likewise. IDs are AXI_ID_W bits.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_NODES``
     - 16
     - Cores on the ring, 1 to 32.
   * - ``NUM_DOMAINS``
     - 4
     - Capture clock domains, 1 to 4.
   * - ``NUM_MEMS``
     - 8
     - Memories in ``MEM_LIST``, 1 to 16.
   * - ``MEM_LIST``
     - see below
     - One 32-bit entry per memory.
   * - ``IDCODE``
     - ``32'h1F0DF001``
     - Value of the IDCODE register and of the AXI ID register.
   * - ``AXI_ID_W``
     - 4
     - Width of the AXI IDs.
   * - ``RET_DEPTH``
     - 32
     - Words of the PKT_OUT queue, 2 to 256.

Three build options remove logic. ``FR_NO_COMPARE`` removes on-chip compare,
and a CONFIG word with compare mode set is then rejected. ``FR_RELOAD_ONLY``
removes fuse programming, and a program request is refused.
``FR_NO_ROW_REPAIR`` removes the row CAM, the spare-row fields of the repair
chain and all row allocation, so only spare columns repair.

Scan delivery
-------------

Packets
~~~~~~~

A packet is a header word, ``length`` payload words and a trailer word, sent
on ``in_data`` in that order with no gaps required.

.. list-table:: Header word
   :header-rows: 1

   * - Bits
     - Field
   * - 31:28
     - opcode
   * - 27:24
     - flags
   * - 23:8
     - payload length in words
   * - 7:0
     - header CRC-8 over bits 31:8

.. list-table:: Trailer word
   :header-rows: 1

   * - Bits
     - Field
   * - 31:16
     - status, zero on the way in, filled by the host on the way out
   * - 15:0
     - CRC-16 over the header and payload words

The header CRC-8 has polynomial ``0x07`` and initial value ``0xFF``, with no
reflection and no final XOR, and takes header bits 31 down to 8 in that order.
The packet CRC-16 is CRC-16/CCITT with polynomial ``0x1021`` and initial value
``0xFFFF``, no reflection and no final XOR. It takes the header word and then
each payload word, each word from bit 31 down to bit 0. For example a CLEAR
packet is the header ``0x600000EE`` and the trailer ``0x0000C1F2``.

.. list-table:: Opcodes
   :header-rows: 1

   * - Code
     - Opcode
     - Payload length
     - Handling at the head
   * - 1
     - CONFIG
     - NUM_NODES
     - stored whole, checked, then forwarded
   * - 2
     - MASK
     - 2 x enabled nodes
     - cut-through
   * - 3
     - PATTERN
     - ceil(N x F / 32)
     - cut-through, shift words held during capture
   * - 4
     - FLUSH
     - ceil(D x F / 32)
     - cut-through
   * - 5
     - STATUS
     - NUM_NODES
     - cut-through
   * - 6
     - CLEAR
     - 0
     - cut-through

Flags must be zero except on PATTERN, whose flag bits are capture (bit 0),
unload-only (bit 1) and discard-unload (bit 2); bit 3 must be zero. Any other
opcode or flag value is a format error.

The returned packet has the same header and length as the one sent. Its
payload carries the nodes' responses, its trailer CRC-16 is recomputed over the
returned header and payload, and its status field holds these bits.

.. list-table:: Trailer status bits (bit 16 + n of the trailer)
   :header-rows: 1

   * - n
     - Name
     - Set when
   * - 0
     - COMMIT
     - the packet's CRC-16 matched and the nodes applied it
   * - 1
     - CRC_ERR
     - the packet's CRC-16 did not match
   * - 2
     - DROPPED
     - a drop counter advanced since the previous returned trailer (a
       saturated counter does not advance)
   * - 3
     - RESYNC
     - the head is in the resync state after this packet
   * - 4
     - UNCONFIGURED
     - the head is unconfigured after this packet
   * - 5
     - CAP_FAULT
     - a capture timed out or a domain went dead since the previous returned
       trailer

CONFIG
~~~~~~

The CONFIG payload holds one word per node position, node 0 (nearest the head)
first.

.. list-table:: CONFIG word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - EN
     - node enabled; a disabled node is bypassed
   * - 2:1
     - MODE
     - wrapper mode of the core, any value (see Core wrapper)
   * - 3
     - reserved
     - must be zero
   * - 8:4
     - W
     - slot width in bits, 1 to 16 when enabled
   * - 10:9
     - O
     - compactor outputs, code 0 to 3 for 1, 2, 4, 8
   * - 11
     - CMP
     - compare mode
   * - 15:12
     - P
     - warm-up slots per pattern, 0 to 15
   * - 31:16
     - C
     - shifts per pattern, 1 to 65,535

The host rejects a CONFIG when any of these holds: the reserved bit is set; a
disabled node's word has a bit set outside MODE; an enabled node has W of 0 or above 16
or C of 0; in normal mode O is above W; in compare mode W is not I + 2 x O for
some stimulus width I of at least 1, or the build has no compare; no node is
enabled; or the PATTERN length ceil(N x F / 32) is above 65,535.

The head computes every geometry figure once, while it checks a stored
CONFIG, and sends it on the ring with the CONFIG, so that no node adds or
compares across other nodes' words. The figures are F, the sum of W over the
enabled nodes (the frame width); N, the largest P + C (frames per pattern);
the ring stride S (below); and for each enabled node its prefix offset, the sum
of W over the enabled nodes ahead of it, and its rank, the number of enabled
nodes ahead of it. On the ring the CONFIG header is the pad header unchanged
and the payload has 1 + 2 x NUM_NODES words: the common word, then for each
node position ``n`` its pad CONFIG word (payload word ``1 + 2n``) and its
geometry word (payload word ``2 + 2n``). The tail drops the common and
geometry words, so the returned CONFIG has the pad layout and length.

.. list-table:: Ring-side CONFIG common word
   :header-rows: 1

   * - Bits
     - Field
   * - 16:0
     - N, frames per pattern
   * - 21:17
     - stride words, ``S >> 5``
   * - 26:22
     - stride bits, ``S & 31``
   * - 31:27
     - zero

.. list-table:: Ring-side CONFIG geometry word (all zero for a disabled node)
   :header-rows: 1

   * - Bits
     - Field
   * - 16:0
     - span, P + C
   * - 21:17
     - prefix words, ``x >> 5``
   * - 26:22
     - prefix bits, ``x & 31``
   * - 31:27
     - rank

From its header until its trailer a node is bypassed and holds no
configuration, and only a trailer with COMMIT makes the new configuration
active. The node's mode and scan-enable gate keep their old values until that
trailer, as described under Core wrapper. The CONFIG also discards pending
responses, sets every chain mask to 1 and clears the pattern count, but leaves
the sticky fail alone. The host keeps the same figures.

Frames and slots
~~~~~~~~~~~~~~~~

A PATTERN payload is a bit stream, bit ``b`` being bit ``b mod 32`` of payload
word ``floor(b / 32)``. It holds N frames of F bits, frame ``k`` at stream bits
``kF`` to ``kF + F - 1``, and the bits after ``N x F`` in the last word are
padding. Slot ``k`` of an enabled node with prefix ``x`` and width ``W`` is
stream bits ``kF + x`` to ``kF + x + W - 1``, and its slot bit ``t`` is stream
bit ``kF + x + t``. For example, with two enabled nodes of widths 5 and 3, F is
8 and the 32-bit first word holds four frames.

In normal mode all W slot bits are stimulus (I = W). In compare mode the slot
is I stimulus bits, then O expected bits, then O mask bits.

Slots ``0`` to ``P - 1`` of a pattern are warm-up: the decompressor steps and
the chains do not shift. Slots ``P`` to ``P + C - 1`` are shift slots: the
decompressor steps and the chains shift once. Slots ``P + C`` to ``N - 1`` are
unused and their stimulus is ignored.

The chains of a core can shift at most once every 4 ``clk`` cycles (133 MHz).
When F is 128 or more, ring words are the packet words, the ring stride S is
F, and a node's slots complete at least 4 words apart. When F is below 128 the
head repacks each frame to start on a fresh ring word, so a frame takes
ceil(F / 32) ring words and S is 32 x ceil(F / 32). It sends each word of a
frame at least 4 cycles after the same word of the previous frame, with idle
cycles between, and the pacing carries over from one PATTERN or FLUSH to the
next. The tail packs the frames back, so the packet on the pads has the same
length and layout in both directions. The largest share of bus bits that can
carry payload is then F / 128, set by the shift rate of the cores.

Decompressor
~~~~~~~~~~~~

Each node has a 48-bit ring register ``s``. The first step of every PATTERN
starts from zero, and every step of the slots before it, the second step of a
two-step slot in the last payload word included, completes first, however
closely the next header follows the trailer. One step takes up to 8 input bits
``u[0..7]``:

* ``n[0] = s[47]`` and ``n[i] = s[i-1] ^ (FB[i] & s[47])`` for ``i`` from 1 to
  47, with ``FB = FR_DCMP_FEEDBACK``.
* Then ``n[site(j)] ^= u[j]`` for each injector ``j``, with ``site(j) =
  FR_DCMP_INJ_SITES[6j +: 6]``.
* ``s`` becomes ``n``.

Chain ``c`` takes the XOR of the three ring bits named in
``FR_DCMP_PS_TAPS[18c +: 18]`` (three 6-bit fields) of the new state. The
constants are in ``rtl/include/fr_dcmp_table.vh``, generated by
``tools/gen_dcmp_table.py``.

A slot with I up to 8 makes one step with ``u[j]`` = slot bit ``j`` for ``j <
I`` and 0 above. A slot with I from 9 to 16 makes two steps, the first with
slot bits 0 to 7, the second with slot bits 8 to I - 1 and zeros above. In a
shift slot the chains shift after the step or steps of the slot, each chain
taking its phase-shifter output of the new state as scan input.

An unload-only PATTERN keeps the ring at zero, so the chains shift in zeros and
the stimulus bits are ignored.

Chains, compactor and responses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A shift is a one-cycle ``core_shift`` pulse with ``core_si`` valid in the same
cycle. It comes one cycle after the ring word that completes the slot passes
the node, or two cycles when I is above 8, so a node's last shift of a pattern
can come in the cycle its trailer leaves the node, and the capture sequence
starts later than that. The core shifts on that clock edge, and the value on ``core_so`` in
that cycle is the bit the shift unloads. Two shifts of one core are at least 4
cycles apart, and ``core_so`` is stable for at least 3 cycles before a shift.

The compactor masks each chain with its chain mask bit (1 observes the chain)
and reduces in two stages:

* ``x[j]`` is the XOR of ``so[c] & mask[c]`` over the chains with ``c mod 8 =
  j``, for ``j`` from 0 to 7.
* Output ``o`` of O is the XOR of ``x[j]`` over the ``j`` with ``j mod O = o``.

The response of a shift is these O bits. It is written, with a lag of D = 2
slots of the same node, into the node's slot ``k + D`` when the shift was in
slot ``k``: response bit ``o`` goes to slot bit ``o`` and the other slot bits
become zero. Slots are counted continuously over consecutive PATTERN and FLUSH
packets, so the responses of a pattern's last shifts land in the first slots
of a later PATTERN or of a FLUSH. With N = 1 that is the PATTERN after next. A slot with no pending response is
returned as all zeros; every slot of every enabled node is overwritten on the
way back. Padding bits return as zero.

Pending responses are discarded by a CONFIG, by a MASK, PATTERN or FLUSH
trailer without COMMIT, and by a PATTERN with the discard-unload flag, which
also writes zeros into all its slots, runs no compare and discards the pending
entries it creates. A STATUS or CLEAR without COMMIT leaves them in place,
because it carries no slots and no compare depends on it.

A FLUSH payload is D frames of F bits, ceil(D x F / 32) words. Its slots carry
only response, expected and mask fields: the nodes write their pending
responses and run their pending compares, but neither step nor shift.

Compare mode
~~~~~~~~~~~~

In compare mode the expected and mask bits for the shift in slot ``k`` travel
in slot ``k + D``. A compare fails when ``(R ^ E) & M`` is not zero, with R
the response, E the expected bits and M the mask bits. A packet's compares take
effect only at its trailer with COMMIT. At such a trailer, if the node has no
sticky fail and one of the packet's compares failed, the node sets its sticky
fail and records the first failing compare of the packet: its pattern number,
the count of committed PATTERN packets since the last CONFIG or CLEAR before
the one that made the shift (the first is 0, saturating at 4095), and its shift
number ``k - P``.

.. list-table:: Node STATUS word
   :header-rows: 1

   * - Bits
     - Field
   * - 31
     - sticky fail
   * - 30:28
     - zero
   * - 27:16
     - pattern number of the first failing compare
   * - 15:0
     - shift number of the first failing compare

Pattern and shift number read zero while the fail bit is clear.

Other packets
~~~~~~~~~~~~~

MASK carries two words per enabled node in rank order: the first holds the
mask bits of chains 0 to 31, the second of chains 32 to 63. The node loads
each of its words in the cycle after the word passes it. A MASK without COMMIT leaves the chain mask all-masked
(zero) until a good MASK arrives. Reset and CONFIG set every mask bit to 1. A
mask applies to every shift that comes after the MASK packet. A MASK returns
with its payload unchanged.

STATUS carries one word per node position. Node ``n`` overwrites word ``n``
with its STATUS word, whether enabled or not. CLEAR, at its COMMIT, clears
every node's sticky fail, first-fail fields and pattern count, and the host's
drop counters.

Errors, commit and recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The head checks each header for a good CRC-8, a known opcode, legal flags and
the length that the opcode and the configured geometry give. It has three
states besides normal operation, and these rules drive them.

* A header with a bad CRC-8 is dropped and counted, and the head hunts word by
  word for the next word that is a good header. Because the lost packet could
  have been a CONFIG, the head becomes unconfigured and enters resync.
* A header with a good CRC-8 but a format error or a wrong length is dropped
  and counted, and the head hunts from the next word. If it was a CONFIG the
  head becomes unconfigured, and if it was a MASK, PATTERN or FLUSH the head
  enters resync.
* A CONFIG whose CRC-16 fails, or that breaks a rule above, is dropped whole
  and counted, and the head becomes unconfigured. A good CONFIG is forwarded
  with COMMIT, and the head becomes configured and leaves resync.
* A MASK, PATTERN, FLUSH, STATUS or CLEAR is forwarded as it arrives, and the
  head sets COMMIT on its trailer only if the CRC-16 matches. A CRC-16 failure
  is counted and, for MASK, PATTERN and FLUSH, enters resync.
* A hunt that passes over a word with a bad CRC-8 counts it as a header CRC
  drop, and the head becomes unconfigured and enters resync, because that word
  can be the header of a CONFIG or PATTERN with a bit error. A hunt counts at
  most one header CRC drop, so a hunt that a bad CRC-8 started counts only that
  word, but every such word leaves the head unconfigured and in resync, counted
  or not. A hunt ends when the head takes a header by its length.
* While unconfigured, every MASK, PATTERN and FLUSH with a good header is
  skipped by the length in its header and counted. The head has no figures
  then (after a dropped CONFIG the old ones may be stale), so it checks no
  length of these three opcodes. One that a hunt finds is counted the same way
  but dropped as one word, and the hunt goes on from the next word, because
  the word can be payload whose unchecked length would carry the skip over the
  tester's recovery CONFIG. While in resync, every MASK and FLUSH and every
  PATTERN without the discard-unload flag whose length checks is skipped by
  that length and counted, whether a hunt found it or not. A
  PATTERN with the discard-unload flag is forwarded and ends resync, which
  returns if its own CRC-16 fails. STATUS and CLEAR pass in every state.

The head is unconfigured after reset and after a FORCE_UNCONFIGURED write.
It also leaves reset hunting, with the hunt's header CRC drop taken as already
counted, because the pads can be in the middle of a packet when ``rst_n``
rises. A payload word that reads as a MASK, PATTERN or FLUSH header is then
dropped as one word instead of being skipped by its length.
A few orderings are fixed as follows. The length is checked before the
resync state is applied, so a wrong length is a length drop and a hunt in
resync as well. CONFIG, STATUS and CLEAR lengths are checked in every state. A packet skipped while both unconfigured and in
resync counts as unconfigured. A CONFIG with both a CRC-16 failure and a rule
violation counts as a payload CRC drop. A hunt counts its bad CRC-8 once, and
a word with a good CRC-8 found by the hunt is taken as a header with all the
checks above. N can reach 65,550, so the length check uses a 17-bit N.

A MASK, PATTERN or FLUSH trailer without COMMIT makes every node discard what
the packet would have changed: compare results and pending responses are
dropped, a MASK leaves the mask all-masked, and a PATTERN is not captured. A
STATUS or CLEAR without COMMIT changes nothing in the nodes. Shifts that already happened
cannot be undone, so the chains hold uncaptured stimulus. The tester recovers
from a lost pattern ``n + 1`` by sending ``n - 1`` with the discard-unload
flag, then MASK as needed and ``n`` and ``n + 1`` again. When the head is
unconfigured (UNCONFIGURED on a returned trailer, or a header CRC drop, which
nearly every hunt over payload counts) it first sends CONFIG. The recovery rebuilds the chain contents only
when every compare node shifts at least its chain length per pattern (C of 16
or more with the 16-bit chains of the tests), because cells beyond the first C
keep what the lost sequence left in them.

Six saturating 8-bit drop counters, cleared by the host segment and by a CLEAR
when its committed trailer leaves the head,
count by cause: header CRC, length or format, payload CRC-16 (any opcode,
CONFIG included), CONFIG rejected by a rule, skipped while unconfigured, and
skipped in resync.

DROPPED follows the packet order on the pads, not the time at which trailers
return. A returned trailer carries DROPPED when a counter advanced after the
head forwarded the previous trailer and up to its own trailer, its own CRC-16
failure included. A drop at the head while an earlier packet's trailer is
still on the ring is therefore reported on the next packet forwarded, never on
the earlier one. For example, in a stream of a PATTERN, a word with a bad
CRC-8 and a STATUS, the PATTERN returns without DROPPED and the STATUS with it.

Capture
~~~~~~~

A capture starts when the trailer of a PATTERN with the capture flag and
COMMIT reaches the tail. ``fr_cap`` then:

1. lowers ``scan_en`` and waits SETTLE cycles;
2. raises ``cap_req`` with ``cap_pulses`` for every enabled domain that is not
   dead, never while that domain's synchronized acknowledge is high;
3. waits until every requested domain has acknowledged or is dead;
4. waits WINDOW cycles from the start of the window, raises ``scan_en``,
   waits SETTLE cycles and releases the host.

Each domain lowers its request in the cycle after its synchronized acknowledge
and then waits for the acknowledge to fall. A controller issues all its pulses
before it acknowledges, so this second half of the handshake runs on its own,
during the window, the settle and the shifts of the next pattern, and only the
next request to that domain waits for it.

A SETTLE or WINDOW of 0 acts as 1. With cycle 0 the cycle in which the trailer
reaches the tail (``cap_start``), S and W the SETTLE and WINDOW values and A
the cycles from a request rising to its acknowledge rising at the pin, the
sequence runs as follows when no acknowledge is left high from an earlier
request.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - ``scan_en`` low
     - 1
   * - ``cap_req`` high
     - 1 + S
   * - ``cap_ack`` high
     - 1 + S + A
   * - synchronized acknowledge seen
     - 3 + S + A
   * - ``cap_req`` low
     - 4 + S + A
   * - ``scan_en`` high
     - 3 + S + A + W
   * - release (the head can take the held word)
     - 3 + 2S + A + W

The testbench clock controller acknowledges A = 2p + 2 cycles after the
request for p pulses, so the round trip from the tail to the release is 2S + W
+ 2p + 5 cycles, 10 with S, W and p of 1. The trailer reaches the tail
NUM_NODES cycles after it leaves the head, so with 16 nodes at these settings
the head can take the held word 26 cycles after it sent the trailer. It
forwards the next header and warm-up words meanwhile, and the hold costs only
the cycles by which the release comes after the held word is reached.

The window starts in the cycle in which the last requested domain either shows
its synchronized acknowledge or first has its DEAD bit set, whichever is later.
A domain that never acknowledges is dead from cycle 3 + S + TIMEOUT + RELEASE,
so it follows the table with A = TIMEOUT + RELEASE. For example, with S, W and
p of 1 and TIMEOUT and RELEASE of 100, domain 0 acknowledges at cycle 6 and
domain 1 never does. Domain 1 is dead from cycle 204, ``scan_en`` rises at
cycle 205 and the release comes at cycle 206.
When no domain is requested (DOMAIN_EN zero, or every enabled domain dead) the
window starts in cycle 1 + S, where the requests would have risen, so
``scan_en`` rises at 1 + S + W and the release comes at 1 + 2S + W.

If a domain's acknowledge is still high when its request is due, ``fr_cap``
waits for it to fall. The request then rises 3 cycles after the acknowledge
falls at the pin. The bound is RELEASE cycles from the fall of the
previous request while that handshake is still completing, and otherwise from
the cycle the request is due. Past the bound the domain is dead. A ``cap_start`` in the cycle of
the release starts the next sequence at once, and after a ``clk`` reset no
request is raised until the acknowledge synchronizers show the real
acknowledges (two cycles).

A clock controller issues its pulses after it sees the request and then raises
its acknowledge. When an acknowledge has not risen TIMEOUT cycles after its
request, ``fr_cap`` sets the TIMEOUT status bit and keeps the request high,
since the controller may have accepted it and may still pulse. The host stays
held. If the acknowledge then rises, the handshake completes normally. If the
acknowledge does not rise within RELEASE cycles of the timeout, the domain is
marked dead and the sequence goes on without it. If it does not fall within
RELEASE cycles of the request falling, which is usually after the release, the
domain is marked dead then. A dead domain whose request is still high keeps it
high until its acknowledge rises, and only then lowers it. A dead domain gets
no further requests until a capture-segment CLEAR, which takes effect once its
request and acknowledge are both low. A timeout or a new dead domain sets
CAP_FAULT in the next returned trailer after the release, or after the event
when it comes after the release. A TCK update of the capture segment also
waits until every domain has finished its handshake or is dead, and a
host-segment update does not wait for the handshakes.

Each domain's ``cap_pulses`` is loaded from its PULSES field in the cycle its
request rises and changes at no other time. A capture-segment update can be
applied while a dead domain still holds its request high, and the new PULSES
value then reaches that domain's ``cap_pulses`` with its next request, after a
CLEAR.

While the capture runs the head keeps forwarding: the rest of the packet
stream, MASK, STATUS and CLEAR packets, and the start of the next PATTERN. It
holds only the first ring word of frame ``min(P)`` of the next PATTERN, the
first word that can complete a shift slot, until the release. A trailer
without COMMIT starts no capture and arms no hold.

TCK updates of the host and capture segments
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An update of the host or capture segment is applied only while the scan path
is quiet. The unit holds the update and shows PENDING, and the head stops
taking packets at the next packet boundary on the pads. It takes the rest of
the packet whose header the pads have already given, lowers ``in_ready`` after
that packet's trailer and takes no word of the next packet until the update is
applied. It then waits until the ring is empty and no capture runs, applies the
update and resumes. A capture-segment update also waits for every domain to
finish its handshake or go dead, as described under Capture. For example, with
a 5-word PATTERN streaming and an update arriving while its second word is on
the pads, the pads take words 3 to 5 and then hold the next header.

Boundaries on the pads are found from the header lengths, with the
exceptions that follow. A word that fails the header CRC-8 or the opcode and
flags check counts as a packet of one word, as it does in the head's hunt. So
does a CONFIG, STATUS or CLEAR header whose length differs from the fixed
length of its opcode (the node count for CONFIG and STATUS, zero for CLEAR),
because the head checks these lengths in every state and hunts on from the next
word. A MASK, PATTERN or FLUSH header with a good CRC-8 counts by its length
even when the head drops it for a wrong length, unless a hunt found it. A
header that starts a packet on the pads, that a hunt finds and that the head
drops counts as one word, because the head hunts on from the next word and the
word can be payload. A word inside a packet that the pads still count stays
part of it. The pads learn
this only when the head decides the word, so they can take up to three further
words behind it first, each counted as above. A header taken in the cycle an
update arrives starts a packet in flight, which is taken whole and without a
pause before the update is applied. An update arrives at the host in the cycle
after its pulse on the update bus, UPD_GAP - 1 cycles before an UPDATE's write
response.

A MASK, PATTERN or FLUSH header that the head drops for a wrong length at a
boundary still counts by its length on the pads. When the hunt after it makes
the head unconfigured, the head takes no header by its length until the
tester's recovery CONFIG (or a STATUS or CLEAR, which it takes by length in
every state), so a waiting update is applied once the pads have taken the
claimed length or the head has taken such a header, whichever comes first.

After a length error the head hunts, so its own boundaries can part from those
on the pads. They meet again when the head takes a header that it accepts or
skips by its length. The pad count is then set to that packet, and the words
already buffered behind the header are counted again from its end, so when the
packet ends among them (a CLEAR, for example) the boundary after it is found
there and the words after it are framed as above. The update is applied only
when both are at a boundary: the pads have taken the last word of the packet
they count, and the head is between packets or hunting. A head left inside a
packet of its own when the pads stop, with no word buffered, takes further
words one at a time, each counted on the pads as above, until it reaches a
boundary of its own. It takes no word beyond that boundary before the update
is applied. For example, when a PATTERN header
claims two payload words more than the packet has, the pads stop after the
header and first payload word of the next PATTERN. The head's hunt after the
length error passes over payload words with a bad CRC-8, so the head is
unconfigured when it finds that PATTERN's header. It drops the header as one
word and hunts on, so the update is applied as soon as the pads stop. The
length drop, the header CRC drop and the unconfigured drop are counted before
the update.

The deferral starts when the update reaches the ``clk`` side. The crossing
moves on TCK edges (see Clocks and resets), so an update made with TCK stopped
after Update-DR waits on the TCK side until TCK runs again, for example in
Run-Test/Idle.

A second update to the same segment before it is applied replaces the first.
The capture segment works as a shadow register: its fields read back the
values last written, whether these are still pending or already in effect, and
PENDING shows that an update is waiting to be applied. An update that sets no
action bit and writes exactly the values that the fields read back is ignored,
so a read-back scan never disturbs a pending change. Any other update replaces
the pending one, and this includes an update that writes back the values in
effect, which withdraws the pending change. For example, with SETTLE at 1 an
update that sets it to 3 waits behind a packet, and SETTLE then reads 3 with
PENDING set. A second update that writes 1 replaces it, SETTLE reads 1 once
that update has crossed, and no capture runs with a SETTLE of 3. The second update is still applied at
the next quiet point like any other, so PENDING stays set until then. A
capture-segment CLEAR is never ignored and also applies the field values sent
with it. The host segment's SOURCE and KEEP are shadow fields in the same
way: a host update without an action bit whose SOURCE and KEEP equal the
values that they read back (the last written) is ignored, and any other host
update replaces the pending one and is applied at the next quiet point. The
action bits and the values of SOURCE and KEEP that it carries are applied
together.

Bus efficiency
~~~~~~~~~~~~~~

Bus efficiency is measured at the head over the PATTERN packets of a set, as
payload bits divided by 32 times the ``clk`` cycles from the first PATTERN
header to the last PATTERN trailer. Payload is every bit a node consumes:
stimulus including warm-up, expected and mask bits.

Core wrapper
------------

A core can be wrapped so that it is tested in isolation from its neighbours
(inward test) or so that the wires between cores are tested with the cores
left out (outward test). The wrapper, ``fr_wrap``, sits outside ``fr_top``
around the core's functional ports, one per core, where the integrator places
it. Its cells form 64 wrapper segments, and segment ``c`` is placed in front
of core chain ``c``: ``core_si[64n + c]`` drives the wrapper's ``si[c]``, the
wrapper's ``so[c]`` drives the scan input of chain ``c``, and the chain's scan
output returns on ``core_so[64n + c]`` as before. A wrapped chain is simply
longer, and the CONFIG shift count C of a wrapped core covers the segment and
its chain.

Wrapper cells are scan cells of the core. They take exactly the clock, shift
strobe (``core_shift[n]``) and capture enable that the core's own chains take,
so a segment and its chain always move together and no clock crossing is added.
The wrapper holds no control state and has no reset. Its mode comes from
``core_mode`` of its node.

.. list-table:: ``fr_wrap`` parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_IN``
     - 64
     - functional inputs of the core, 1 to 512
   * - ``NUM_OUT``
     - 64
     - functional outputs of the core, 1 to 512
   * - ``SAFE_IN``
     - all zero
     - ``NUM_IN`` bits, the value each core input takes in OUTWARD and SAFE
   * - ``SAFE_OUT``
     - all zero
     - ``NUM_OUT`` bits, the value each fabric output takes in INWARD and SAFE

.. list-table:: ``fr_wrap`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - the core's scan clock, the clock of its own chains
   * - ``shift``
     - in
     - 1
     - the core's shift strobe (``core_shift[n]`` in the tests)
   * - ``capture``
     - in
     - 1
     - the core's capture enable, as its own chains take it
   * - ``mode``
     - in
     - 2
     - ``core_mode[2n+1:2n]`` of the core's node
   * - ``si``
     - in
     - 64
     - segment scan inputs, from ``core_si[64n +: 64]``
   * - ``so``
     - out
     - 64
     - segment scan outputs, to the scan inputs of the core's chains
   * - ``fabric_in``, ``core_in``
     - in, out
     - ``NUM_IN``
     - a core input as driven by the fabric, and as the core sees it
   * - ``core_out``, ``fabric_out``
     - in, out
     - ``NUM_OUT``
     - a core output as the core drives it, and as the fabric sees it

Modes
~~~~~

The mode is the 2-bit MODE field of the node's CONFIG word.

.. list-table::
   :header-rows: 1

   * - MODE
     - Name
     - ``core_in``
     - ``fabric_out``
     - Input cells capture
     - Output cells capture
   * - 0
     - FUNCTIONAL (reset)
     - ``fabric_in``
     - ``core_out``
     - no
     - no
   * - 1
     - INWARD
     - input cell
     - ``SAFE_OUT``
     - no
     - ``core_out``
   * - 2
     - OUTWARD
     - ``SAFE_IN``
     - output cell
     - ``fabric_in``
     - no
   * - 3
     - SAFE
     - ``SAFE_IN``
     - ``SAFE_OUT``
     - no
     - no

The functional paths are combinational from ``mode``, ``fabric_in``,
``core_out`` and the cells, with one multiplexer on each input and output.
There is no update stage, so in OUTWARD the fabric outputs follow the output
cells while they shift. That does no harm, because the cells that receive them
capture only on a capture enable, after the last shift.

Cells and segments
~~~~~~~~~~~~~~~~~~

Wrapper cell ``k``, for ``k`` from 0 to ``NUM_IN + NUM_OUT - 1``, is the input
cell of input ``k`` when ``k < NUM_IN`` and otherwise the output cell of output
``k - NUM_IN``. Cell ``k`` sits in segment ``k mod 64`` at depth ``k div 64``,
so the segments differ in length by at most one cell. The cell at depth 0 of
segment ``c`` takes ``si[c]``, the cell at depth ``d`` takes the cell at depth
``d - 1`` of the same segment, and the deepest cell drives ``so[c]``. A segment
with no cell passes ``si[c]`` to ``so[c]`` as a wire.

Every cell acts on the rising edge of ``clk``:

* with ``shift`` high it loads from the cell before it (or ``si[c]``);
* otherwise, with ``capture`` high, it loads its functional value when the
  mode makes it capture (``fabric_in`` for an input cell in OUTWARD,
  ``core_out`` for an output cell in INWARD);
* otherwise it holds.

For example, a wrapper with ``NUM_IN`` of 66 and ``NUM_OUT`` of 3 has 69
cells. Segments 0 and 1 hold input 0 then input 64, and input 1 then input 65;
segments 2 to 4 hold input ``c`` then output ``c - 2``; segments 5 to 63 hold
input ``c`` alone. Chains 0 to 4 of the core are then two cells longer than
with no wrapper and the others one cell longer, and after a shift the output
cell of output 1 holds what input 3's cell held before it.

Mode and scan enable at the node
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each node holds its core's mode and the enable of its core's scan enable,
``core_se[n] = scan_en & enabled``, where ``enabled`` is EN of the node's
active configuration. A core left out of a test therefore keeps its scan
enable low, and its own flops keep their functional state. Such a core must
also sit in a clock domain that the capture sequence does not pulse, because
``core_se`` does not stop its clock. A disabled node still drives its mode,
so an idle core can be held SAFE while its neighbours are tested.

The mode and the enable change only at two events:

* At the committed trailer of a CONFIG, node ``n`` takes MODE and EN from its
  CONFIG word. With the trailer at the ring input of node ``n`` in cycle
  ``t``, both have their new values from cycle ``t + 1``, which at the ports is ``NUM_NODES - n`` cycles before the cycle in
  which ``out_data`` carries the returned CONFIG trailer. From the CONFIG
  header to that trailer the node keeps its old mode and enable.
* While ``rst_n`` is low every ``core_mode`` is FUNCTIONAL (0) and every
  ``core_se`` is low, and they stay so after the reset until the first
  committed CONFIG.

Nothing else changes them. A CONFIG that the head drops, for a CRC-16 failure
or a broken rule, never reaches the nodes, so every mode stays as it was,
and the head's unconfigured state (after such a drop, a hunt or a
FORCE_UNCONFIGURED write) leaves the modes alone as well. A change of
``core_se`` other than by reset always happens with ``scan_en`` high, because
of the CONFIG rule that follows.

CONFIG and capture
~~~~~~~~~~~~~~~~~~

The head forwards an accepted CONFIG only while ``fr_cap`` is idle: no capture
sequence is running and none is armed. A capture is armed from the cycle after
the head forwards a committed PATTERN trailer with the capture flag until the
release of its sequence, and the sequence runs from ``cap_start`` until the
release. A mode therefore never changes inside a capture, and a pattern whose
capture is pending unloads under the mode it was captured in.

The wait sits between the checks and the forwarding. The head stores and checks
the CONFIG as before, and a CONFIG with a CRC-16 failure or a broken rule is
dropped and counted at once, without waiting. An accepted CONFIG waits with its
trailer still in the head. In the first cycle in which no capture is armed or
running, at the earliest the cycle after the release, the head becomes
configured with the new geometry and starts to send the CONFIG on the ring.
While it waits the head takes no further pad word, so ``in_ready`` falls once
the input queue is full, as it does while a CONFIG is sent. Pad framing, the
drop counters and the trailer status bits are not changed by the wait, and a
host or capture update that arrives meanwhile is applied, as under TCK updates
of the host and capture segments, once the CONFIG has been sent and the ring
is empty.

Reset and leaving a test mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rst_n`` returns every mode to FUNCTIONAL, as a wrapper reset does in IEEE
1500 practice, and the wrapper cells keep their values because they have no
reset. Leaving a test mode, by CONFIG or by reset, hands the core's outputs to
the fabric with whatever the test left in the core. The SoC must therefore
reset a tested core before its outputs are used. For example, ``rst_n`` in the
middle of an inward pattern of core A makes A's outputs drive the fabric at
once with A's half-shifted state, and they are only meaningful after A itself
has been reset.

Logic BIST
----------

In logic BIST the scan network tests the cores with pseudo-random patterns
that it makes itself and checks one signature on chip, so the pads carry only
a CONFIG and a MASK before a run. ``fr_lbist`` sits in front of the head's
pad input as a second source. During a run it builds complete PATTERN and
FLUSH packets whose payload words come from a PRPG, and the head checks
their lengths, repacks, paces, holds during capture and commits them as it
does pad packets. Each node's decompressor spreads the stimulus bits of its
slots over the core's chains as usual, and the compacted responses return in
their slots. A MISR at the tail takes every returned payload word of the run.
When the last trailer of the run has returned, the MISR is compared with
EXPECTED and the head takes the pads again. The returned packets also go out
on ``out_data``, so a tester can watch a run.

A run is controlled through the LBIST segment (segment 6, see TAP and segment
network).

Pattern generator
~~~~~~~~~~~~~~~~~

The PRPG is a 64-bit LFSR with the characteristic polynomial ``x^64 + x^4 +
x^3 + x + 1``. It gives the bit sequence ``b`` with ``b[i]`` equal to SEED bit
``i`` for ``i`` from 0 to 63 and

``b[n + 64] = b[n] ^ b[n + 1] ^ b[n + 3] ^ b[n + 4]``.

The generated payload words of a run are numbered ``j`` from 0, over every
payload word of every generated packet in the order sent, PATTERN and FLUSH
alike. Word ``j`` holds ``b[32j + t]`` in bit ``t``, so word 0 is SEED bits
31:0 and word 1 is SEED bits 63:32. The PRPG is loaded from SEED at the grant
of every run and advances by one word per generated payload word, never on a
header or trailer. For example, with SEED ``0x0000_0000_0000_0001``, words 0
and 1 are ``0x0000_0001`` and ``0x0000_0000``, and word 2 is ``0x0000_0001``
(``b[64] = b[0]``).

A run of K patterns (K is PATTERNS, 1 to 65,535) is K + 2 packets, sent back to
back:

.. list-table::
   :header-rows: 1

   * - Packet
     - Opcode, flags
     - Length
   * - PATTERN 1
     - PATTERN, capture and discard-unload (``0x5``)
     - ceil(N x F / 32)
   * - PATTERN 2 to K
     - PATTERN, capture (``0x1``)
     - ceil(N x F / 32)
   * - PATTERN K + 1
     - PATTERN, unload-only (``0x2``)
     - ceil(N x F / 32)
   * - FLUSH
     - FLUSH, none
     - ceil(D x F / 32)

PATTERN 1 throws away the chains' old contents and any response still pending
in the nodes. PATTERN ``k`` for ``k`` from 2 to K loads pattern ``k`` and
unloads the response captured by pattern ``k - 1``, PATTERN K + 1 unloads the
response of pattern K, and the FLUSH returns the last D responses. N and F
are those of the configuration in effect at the grant, and the lengths are
taken then. A generated header carries zero in its CRC-8 field and a generated
trailer is zero. The head takes the header check and the CRC-16 of every
generated packet as good, so every returned trailer of a run has COMMIT, and
the tail rebuilds its CRC-16 as for any packet. The returned headers carry the
zero CRC-8 field unchanged. The head's length check still applies to
generated packets. Capture runs after every capture PATTERN with the capture
segment's settings, exactly as for pad packets.

The head takes a generated word in every cycle in which it would take a pad
word from a deserializer that is always valid, so a run takes as many
``clk`` cycles, from its first header to its last trailer at the head, as the
same K + 2 packets streamed from the pads with no gaps. On ``out_data`` the
returned packets of a run therefore take as long as those of the same packets
sent from the pads.

Signature
~~~~~~~~~

The MISR is 32 bits with the polynomial ``x^32 + x^22 + x^2 + x + 1``. It is
zero after an accepted START. For every payload word ``w`` of a returned
packet of the run, in the order and in the cycle in which it leaves on
``out_data``, it becomes

``m' = ((m << 1) & 0xFFFF_FFFF) ^ (m[31] ? 0x0040_0007 : 0) ^ w``.

Returned headers and trailers do not enter the MISR. The returned packets of
a run are the K + 2 packets it generated (fewer after ABORT), and no other
packet returns during a run because the ring is empty at the grant. Every bit
of a returned payload word is a response bit or zero, so the signature covers
every observed chain of every enabled core. For example, one returned payload
word ``0x8000_0001`` after a MISR of ``0x8000_0000`` gives ``0x8040_0006``.

When the trailer of the last generated packet leaves on ``out_data``, the run
ends in the next cycle: BUSY falls, DONE rises, and PASS rises if the MISR
equals EXPECTED, FAIL otherwise, all in the same cycle. SIGNATURE reads the
MISR at every moment and keeps the final value until the next accepted
START. COMPLETED counts the capture PATTERNs of the run (PATTERN 1 to K) whose
trailer has left on ``out_data``, so it reads K at DONE.

Starting a run
~~~~~~~~~~~~~~

A run starts with an update of the LBIST segment that sets START. When it
reaches the ``clk`` side it is refused at once, with REFUSED set and nothing
stored, if PATTERNS or SEED in that update is zero or a start is already
pending or running. Otherwise it stores the write fields, clears DONE, PASS,
FAIL, REFUSED, ABORTED, CAP_FAULT, COMPLETED and SIGNATURE, and sets PENDING.

Queued segment updates cross lowest index first, so when one scan writes the
host or capture segment together with the LBIST segment, those updates reach
the ``clk`` side before the START. A pending start waits for the same quiet
point as a host update (see TCK
updates of the host and capture segments): the head stops taking pad words at
the next packet boundary on the pads, and the start is decided in the first
cycle in which the pads and the head are at a boundary with ``in_ready``
low, the ring is empty, no capture is armed or running, every domain has
finished its handshake or is dead, and no host or capture update is pending.
A host or capture update that is pending when the start arrives, or that
arrives before the decision, is applied first at that quiet point, as it
would be without the start, so the decision always sees the configuration
after it. A CONFIG whose header the pads had already given is taken whole and
decided (forwarded or dropped) before the start is decided.

The start is refused at the decision, with PENDING cleared, REFUSED set and no
packet sent, when the head is unconfigured or when any enabled node of the
configuration in effect has compare mode (its expected and mask fields would
be random). The pads are then taken again as after an update. Otherwise the
run is granted: PENDING falls and BUSY rises in the same cycle, the PRPG is
loaded from SEED, and the head takes the generated packets. From the decision
to the end of the run ``in_ready`` is low in every cycle and words offered on
the pads wait there. After the run the pads are taken again, or a host or
capture update that arrived during the run is applied first at the next quiet
point.

A host or capture update that reaches the ``clk`` side in the cycle of the
grant or later waits until the run has ended, with its PENDING bit set, so the
settings never change inside a run. No drop counter advances during a run and
no pad word enters the head. A capture that times out or meets a dead domain
during a run does not stop it. It sets CAP_FAULT in the LBIST segment (and
CAP_FAULT in the returned trailer and the capture segment as usual), so that
a failing signature can be traced to it.

ABORT and other updates
~~~~~~~~~~~~~~~~~~~~~~~

An update with ABORT set that reaches the ``clk`` side while a start is
pending withdraws it: PENDING falls, ABORTED rises and the pads are taken
again at the quiet point as after an update. During a run, ABORT stops the
generator from starting another packet. A packet whose header the head has
already taken is completed, and the run ends, with BUSY falling and ABORTED
rising in the same cycle, in the cycle after the trailer of the last packet
sent has left on ``out_data``, or at once when no packet was sent. PASS,
FAIL and DONE stay low, and SIGNATURE and COMPLETED keep what the returned
words gave. The nodes may then hold pending responses, which the tester's next
pattern set discards with a discard-unload PATTERN, as after any lost
pattern. An update with ABORT stores none of its fields and never starts a
run, also when START is set in it, so START and ABORT together act as ABORT
alone. Every ABORT clears REFUSED, and with no start pending or running it
changes nothing else. An ABORT that reaches the ``clk`` side in the cycle in
which a pending start would be decided withdraws it, and one that comes after
the last packet was sent still ends the run with ABORTED instead of DONE.

While a start is pending or a run is going, an update without an action bit
that writes exactly the values that PATTERNS, SEED and EXPECTED read back is
ignored, so polling the status sets no REFUSED. Every other update without
ABORT is refused whole, with REFUSED set. With no start pending or running,
an update without START or ABORT that changes a field stores the fields and
clears REFUSED, and one that changes none is ignored.

Conditions for a defined signature
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The signature depends only on SEED, PATTERNS, the configuration, the chain
masks and the cores when these rules hold, and it is not defined otherwise.

* Every observed chain is free of unknown values: the chain masks, loaded by
  a MASK packet, must block every chain that can capture an X.
* Every core under test has defined functional inputs. A core behind a
  wrapper in INWARD mode meets this, and its fabric outputs stay at their
  safe values during the run.
* Every enabled node's shift count C covers its longest chain, wrapper
  segment included. With a shorter C the cells beyond it keep what earlier
  patterns or functional operation left, and the signature depends on that
  history.
* ``rst_n`` leaves the head unconfigured and every chain mask open, and a
  CONFIG opens every mask as well. A CONFIG and then a MASK that blocks the X
  chains must therefore be sent on the pads after every ``rst_n`` and before
  a run. A START with the head unconfigured is refused at the decision.

Resets
~~~~~~

``rst_n`` ends a run at once. ``fr_lbist`` returns to idle with every field
and status bit of the LBIST segment at zero, and the head is unconfigured as
after any ``rst_n``. ``trst_n`` alone leaves a run going and changes no
``clk`` side state. A START still crossing when ``trst_n`` falls is lost like
any crossing update, and the top segment's UPD_COUNT tells whether it crossed.

Memory test and repair
----------------------

Memory list
~~~~~~~~~~~

.. list-table:: ``MEM_LIST`` entry (entry ``m`` at bits ``32m +: 32``)
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - rows, 16 to 2048
   * - 14:12
     - column address bits, 1 to 4 (2 to 16 words per row)
   * - 23:16
     - data width, 1 to 144
   * - 24
     - read latency 2 (else 1)
   * - 26:25
     - group 0 to 3

Words are rows times columns, 64 to 8,192. A memory's step is its position
among the memories of its group in list order. The default list is:

.. list-table::
   :header-rows: 1

   * - Memory
     - Words x bits
     - Rows x columns
     - Latency
     - Group
     - Step
   * - 0
     - 1,024 x 64
     - 256 x 4
     - 1
     - 0
     - 0
   * - 1
     - 64 x 32
     - 16 x 4
     - 2
     - 0
     - 1
   * - 2
     - 8,192 x 32
     - 1,024 x 8
     - 2
     - 1
     - 0
   * - 3
     - 512 x 144
     - 128 x 4
     - 1
     - 1
     - 1
   * - 4
     - 2,048 x 32
     - 512 x 4
     - 1
     - 2
     - 0
   * - 5
     - 256 x 72
     - 64 x 4
     - 2
     - 2
     - 1
   * - 6
     - 4,096 x 16
     - 256 x 16
     - 2
     - 3
     - 0
   * - 7
     - 128 x 8
     - 32 x 4
     - 1
     - 3
     - 1

A word address is ``{row, column}``. Each physical memory has two more rows
(spare rows 0 and 1 at rows ``ROWS`` and ``ROWS + 1``) and two more IO bits
(``W + 2`` physical columns). Functional access is allowed only while
``sts_repair_done`` is high, MBIST is idle and the repair chain is not
shifting. Functional read data comes with the memory's read latency, and an
address beyond the memory's words is ignored.

March instructions
~~~~~~~~~~~~~~~~~~

.. list-table:: Instruction word (16 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 1:0
     - operations minus one (1 to 4 operations)
   * - 2 + 2i
     - operation ``i``: 1 read, 0 write
   * - 3 + 2i
     - operation ``i``: 1 inverted background
   * - 10
     - descending address order
   * - 11
     - column-fast (else row-fast)
   * - 13:12
     - background: 0 solid, 1 checkerboard, 2 row stripe, 3 column stripe
   * - 14
     - last element of the program
   * - 15
     - zero

The program runs from instruction 0 to the first with bit 14 set, or through
instruction 15. March C- is six instructions: ``up(w0)``, ``up(r0, w1)``,
``up(r1, w0)``, ``down(r0, w1)``, ``down(r1, w0)``, ``up(r0)``, the last with
bit 14. A checkerboard test is four: write checkerboard, read it, write its
inverse, read it.

The data of every operation at row ``r`` and column ``c`` is ``bg ^ {W{f}} ^
{W{inv}}``, where ``bg`` is the low W bits of the 144-bit background register
and ``f`` is 0 for solid, ``(r ^ c) & 1`` for checkerboard, ``r & 1`` for row
stripe and ``c & 1`` for column stripe. A read expects that data.

Sequencing
~~~~~~~~~~

A START runs every step in turn. Step ``s`` tests memory ``s`` of every group
at once. Its row range is the largest row count among the step's memories and
its column range the largest column count, each taken separately, so that
every cell of every memory is visited; a collar ignores an operation whose row
or column is outside its own memory. Within an element the addresses run, for
row-fast order, over every column in the outer loop and every row in the inner
loop, and the other way round for column-fast; descending order is the exact
reverse. Every operation of the element is applied at one address before the
next address. The sequencer issues one operation per cycle with no bubble
between elements or addresses.

At step start each BIRA engine loads the current repair of its memory. After
the last operation and the last compare, the step ends, each BIRA engine
finishes its analysis, the fuse controller writes the results into the repair
image and shifts the whole repair chain from it, and then the next step
starts, so a retest runs with the repairs applied. The step ends 4 cycles
after its last command, one cycle after the last possible fail record. After
the last step MBIST shows DONE and FAIL. While MBIST runs the functional ports
are blocked. A START is refused while MBIST runs or before
``sts_repair_done``.

Collar
~~~~~~

The collar steers rows and columns in both test and functional mode. The row
CAM has two entries, each a valid bit and a row. A logical row that matches
entry 1 goes to spare row 1, else one that matches entry 0 goes to spare row 0,
else to itself. The column shift takes the two skipped physical columns ``c0 <
c1`` (each with a valid bit, and with one repair only ``c0`` is valid; other
register contents are not allowed and steer undefined data). Logical
bit ``i`` is stored in physical column ``k``, where ``j = i + (c0v & (i >=
c0))`` and ``k = j + (c1v & (j >= c1))``, in both the write and the read path.
The column steering follows the repair register one cycle after the chain's
last shift, so repair-done rises, and MBIST resumes, at least one cycle after
that shift.

A read of the memory under test is compared with the expected data at the
memory's read latency. The collar's fail capture is the logical failing-bit
vector ``rdata ^ expected``, a compare-valid and the spare-row hit (1 for
spare row 0, 2 for spare row 1, 0 for none). The group registers the capture of
its memory under test with the read's row, gives the BIRA engine a fail record
when any bit fails, and keeps a sticky fail bit per memory, cleared at START.

Repair register and repair chain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every collar's repair register is a segment of one serial repair chain, and it
is loaded only by shifting that chain. With ``CW = clog2(W + 2)`` and ``RW =
clog2(ROWS)`` its bits, from bit 0, are (the register has no reset, and the
reload after reset loads it before any access): ``c0`` valid, ``c0`` (CW bits), ``c1``
valid, ``c1`` (CW bits), row entry 0 valid, its row (RW bits), row entry 1
valid, its row (RW bits). Without row repair the row fields are absent. The
chain runs from the fuse controller into memory 0, through every memory in
index order and back. Each shift moves every register one bit towards bit 0,
bit 0 leaving to the next memory, so the fuse controller sends the last
memory's bit 0 first.

The repair image holds for every memory its repair in the 44-bit layout below,
a changed bit (the repair is not yet in the fuses), a flag bit (a fuse record
for it could not be read) and its last BIRA status. The two bad bits record a
spare row that has failed, so that later passes never give it a row again.
They live in the image and the fuse records only and are not part of the
collar's repair register.

.. list-table:: Repair layout (44 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 0, 8:1
     - ``c0`` valid, ``c0``
   * - 9, 17:10
     - ``c1`` valid, ``c1``
   * - 18, 29:19
     - row entry 0 valid, row
   * - 30, 41:31
     - row entry 1 valid, row
   * - 42
     - spare row 0 bad
   * - 43
     - spare row 1 bad

Unused high bits of a field are zero. Without row repair the bad bits are
zero.

BIRA
~~~~

Each group has one BIRA engine, which analyzes the memory under test of its
group in each step. It takes one fail record per cycle and never stalls. The
reference is the algorithm below, applied one fail record at a time, and the
engine's status and repair equal the reference's for every sequence of fail
records, whatever the idle cycles between them. The algorithm's must-repair
rules act one record late. This lets the engine decide on a registered copy of
its counts while the next record merges.

Fail records count from the cycle of ``mb_step_start`` through the cycle of
``mb_step_end``. A group with no memory in the step takes no records and
returns UNTESTED with its old repair. A record carries a row ``r``, the logical
failing bits (bits at or above the memory's width are never set) and the spare
hit. Columns are physical: logical bit ``i`` is in the physical column given by
the current repair's column shift (see Collar). Because that mapping is
increasing, "lowest column" means the same in logical and physical order.

State at step start: spare row ``s`` is in use for its row if its entry is
valid in the current repair, else free, and it is bad if its bad bit is set in
the current repair. The old column skips
are those of the current repair, and there are no new skips or new spare rows.
The failing-row table is empty. A table entry is a row and its set of failing
columns, and the entries are kept in table order, the order in which they were
added. Free spare columns are 2 minus the old and new skips. Free good spare
rows are those that are free, not bad and not yet given a new row. Without row
repair there are no free good spare rows, the row entries of the current repair
are ignored, and spare hits are ignored.

A decision round looks at the table and spares as they stand and decides one
of the following, checked in this order:

1. Row rule. Every entry with more columns than there are free spare columns
   takes a spare row. If there are more such entries than free good spare
   rows, the memory is unrepairable. Otherwise they take the free good spare
   rows in table order, each the lowest one left.
2. Column rule. The lowest column that fails in more entries than there are
   free good spare rows takes a free spare column. If no spare column is free,
   the memory is unrepairable.
3. Overflow rule. If the table holds four or more entries and a spare column
   is free, the lowest column that fails in two or more entries takes a spare
   column.
4. If the table holds five entries, the memory is unrepairable.
5. Otherwise the round decides nothing.

Applying a decision removes from the table every entry whose row took a spare
row, clears a column that took a spare column from every entry, and removes the
entries that are left empty. The round itself changes nothing until it is
applied.

For each fail record, in order:

1. Run a decision round (on the table and spares left by the previous record).
2. If the hit names spare row ``s`` (1 for spare 0, 2 for spare 1), mark spare
   ``s`` bad. Row ``r`` stays mapped to it but now needs new coverage.
3. Map the failing bits to physical columns and drop the new skips, counting
   only skips that were given before step 1. Skip to step 5 if row ``r`` was
   given a new spare row before step 1, or if no column is left.
4. If the table has an entry for row ``r``, add the columns to it. Otherwise,
   if the table holds fewer than five entries, add an entry for row ``r`` at the
   end of table order. Otherwise (five entries) the record is dropped if the
   decision of step 1 gives a spare column to a column that is the record's
   only column, and the memory is unrepairable if not.
5. Apply the decision of step 1.

Once the memory is unrepairable, later records change nothing. After the
record of ``mb_step_end``, decision rounds with no record follow, each applied
before the next, until a round decides nothing. The table then holds at most
four entries, each with at most two columns.

The final allocation covers those entries. It tries the orders RRCC, RCRC,
RCCR, CRRC, CRCR and CCRR in turn. Each letter is dropped where no free good
spare of its kind is left, counting the letters already taken in the order.
An order is applied greedily: each letter covers the first entry in table order
that still has an uncovered column, either with its row (R) or with its lowest
uncovered column (C). The first order that covers every entry gives the
allocation, and an R letter takes the lowest free good spare row. If no order
covers every entry, the memory is unrepairable. Without row repair only the
columns are tried.

The new repair keeps the old skips and adds the new ones, sorted so that ``c0
< c1``. A spare row given a new row gets an entry for it. A bad spare row whose
row has been given the other spare row loses its entry (its valid bit and row
both zero), and otherwise it keeps it. The bad bit of every spare row that is bad, from the current repair or
marked in this step, is set. The status is UNREPAIRABLE (the engine returns the old repair and the
image keeps it), REPAIRED when the new repair differs from the old one, and
CLEAN otherwise. A memory with no fail records is CLEAN and returns its old
repair unchanged.

The engine raises ``br_done`` for one cycle with the status, repair and changed
bit at most 64 cycles after ``mb_step_end``, and before the next
``mb_step_start``. A record is registered before its round, so the round of
the record of ``mb_step_end`` runs in the cycle after it, and the rounds with
no record follow one per cycle until one decides nothing. That round comes at
most 5 cycles after ``mb_step_end``, or 6 when the rounds before it gave out
all four spares. The final allocation starts in the cycle after that round and
takes one cycle per letter plus one per order (at most 30 cycles), and
``br_done`` comes 3 cycles after the last order, so at most 40 cycles after
``mb_step_end``.

As an example, take a fresh memory whose map has column 5 failing in rows 10
and 11, column 9 failing in rows 20 and 21, and one cell in row 30, column 2,
with the records in that order and two free spare rows. After rows 10, 11 and
20 the table holds three entries and no rule applies. The round of the record
for row 21 sees three entries and decides nothing, so row 21 is added as the
fourth entry. The round of the record for row 30 sees four entries, and the
overflow rule gives column 5 a spare column. Row 30 is added as the fifth entry,
and applying the decision removes rows 10 and 11. The rounds after step end
see three entries and decide nothing. The final allocation tries RRCC first,
which covers rows 20 and 21 with the spare rows and column 2 with the second
spare column. The new repair skips columns 2 and 5 and gives spare rows 0 and
1 to rows 20 and 21.

Fuse record
~~~~~~~~~~~

The fuse array has 4,096 bits; array bit ``a`` is bit ``a mod 32`` of OTP word
``floor(a / 32)``. Records are 70 bits, record slot ``i`` at array bits ``70i``
to ``70i + 69``, 58 slots in all.

.. list-table:: Record (bit offsets within the slot)
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - start, always 1
   * - 1
     - pass start, 1 on the first record of a programming pass
   * - 5:2
     - skip: memories with no record in this pass since the previous record
       (for a pass's first record, since memory 0)
   * - 9:6
     - header check, CRC-4 (polynomial ``x^4 + x + 1``, initial 0) over bits 0
       to 5 taken from bit 0
   * - 53:10
     - the memory's repair, in the 44-bit layout
   * - 69:54
     - CRC-16/CCITT (``0x1021``, initial ``0xFFFF``) over record bits 0 to 53
       then the 4 bits of the memory index, each from bit 0

A check value is stored with its bit ``k`` at record bit ``6 + k`` (CRC-4) or
``54 + k`` (CRC-16). Both checks are computed without reflection and with no
final XOR. A record's memory index is the previous record's index
plus 1 plus its skip, or its skip on a pass's first record. A blank slot reads all zeros. The image
ends after the last non-blank slot; a non-blank slot whose start bit reads 0
is a record with a failed header.

Reload
~~~~~~

After reset, and on a RELOAD write, the fuse controller senses the whole
array, clears the image (no repair, no changed bit, no flag, status untested),
applies the records in slot order and then shifts the repair chain and raises
``sts_repair_done``. An accepted write with RELOAD, alone or with PROGRAM,
drops ``sts_repair_done`` in the next cycle, and it stays low until the reload
has shifted the chain. Each record is applied as follows:

* A record with a good header and a known position resolves to its index, and
  a good CRC-16 there sets that memory's repair and clears its flag. A bad
  CRC-16 sets its flag and leaves its repair as it was. An index beyond the
  memory list counts as a failed header.
* A record with a failed header loses the position. Each later record with a
  good header is tried against every index from the least it can have up to
  the last memory, the least being one more than the last resolved index plus
  the number of records since then plus its skip. The first index whose CRC-16
  matches resolves it, and every memory between the last resolved index and
  that one is flagged. A record that matches no index is itself lost.
* A failed header may have hidden a pass start, so a later record with a good
  header is also tried from the index it would have if that failed header had
  started a pass: the number of records since the failed header, plus its
  skip. If it resolves at or below the last resolved index, memories 0 up to
  that index are flagged as well.
* A blank slot inside the image counts as a failed header. A pass-start
  header whose index is beyond the memory list first ends the lost pass and
  then loses the position.
* A pass-start bit in a good header restarts the index count and ends a lost
  position. When a pass or the image ends with the position lost, every memory
  without a good record since the loss is flagged.

A later record for a memory supersedes an earlier one. Because the CRC covers
the resolved index, a wrong position gives a bad record, never a wrong repair.

Programming
~~~~~~~~~~~

A PROGRAM write appends one record for every memory whose changed bit is set
in the cycle the write is accepted, in index order, after the last non-blank
slot, as one pass. If they do not all fit it programs nothing and sets FULL.
The fit check counts exactly these memories, and a memory whose changed bit
is set later in the pass waits for the next PROGRAM. For each bit to be set it senses the
word and pulses only bits that read 0, so a burned bit is never pulsed again.
Then it reads the new records back and checks their start bits, header checks
and CRCs against the expected indexes; a mismatch sets PROG_ERR. A memory's
changed bit is cleared when its record is built, so a REPAIRED result that
arrives during the pass sets it again. When the result and the building of
that memory's record fall in one cycle, the record holds the repair from
before the result and the changed bit stays set. PROGRAM is refused while the fuse
controller or MBIST is busy, and in the reload-only build. A PROGRAM alone
keeps REPAIR_DONE high, so MBIST can start while the pass is programmed, and
the step ends of that run still shift the chain. PROGRAM and RELOAD in one
write program the pass and then reload, and REPAIR_DONE is low from the cycle
after the write until the reload ends, so a START is refused for the whole
sequence. The repair chain therefore has one owner at a time and never shifts
inside an MBIST step: the reload shifts it only while no run can start, and a
run shifts it only between its steps. A SENSE below 2 acts as 2, and a PULSE
of 0 burns nothing, so its read-back sets PROG_ERR.

OTP interface
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Operation
     - Rule
   * - Sense
     - ``otp_addr`` is stable from one cycle before ``otp_sense`` rises until
       one cycle after it falls. ``otp_sense`` is high for SENSE cycles (the fuse segment field,
       at least 2). ``otp_rdata`` is valid from the cycle after ``otp_sense``
       falls until the next sense.
   * - Program
     - ``otp_addr`` and ``otp_bit`` are stable from one cycle before
       ``otp_prog`` rises until one cycle after it falls, also when ``rst_n``
       cuts the strobe short. ``otp_prog`` is high for PULSE cycles (the fuse
       segment field). The macro burns the bit for
       a pulse of 10 to 40 cycles at 533 MHz.
   * - Both
     - ``otp_prog`` and ``otp_sense`` are never high together, and there is at
       least one idle cycle between operations.
   * - Idle
     - A reset clears ``otp_addr`` and ``otp_bit`` at the third ``clk`` edge
       after ``rst_n`` falls (the fourth when ``rst_n`` falls within a flop's
       setup time of an edge), and they stay 0 until the first operation.
       From power-up they are unknown until that first clear. They change
       only in the cycle before a strobe rises, so between operations they
       keep the values of the last one.

The strobes fall as soon as ``rst_n`` asserts, and the address and bit follow
two edges later at the earliest, so the macro never sees them move under a
strobe. From the first clear on, the inputs of the macro are known and quiet
whenever it is idle. A PULSE of 0 is a program operation with no strobe, and it must
leave ``otp_addr`` and ``otp_bit`` unchanged as well.

TAP and segment network
-----------------------

The TAP follows IEEE 1149.1 with a 4-bit instruction register that captures
``0001``. TDO changes on the falling edge of TCK and ``tdo_en`` is high in
Shift-IR and Shift-DR.

.. list-table:: Instructions
   :header-rows: 1

   * - Code
     - Instruction
     - Data register
   * - ``0001``
     - IDCODE (after reset)
     - 32-bit IDCODE
   * - ``1000``
     - SEGNET
     - segment network
   * - ``1001``
     - SNAPSHOT
     - 32-bit copy of the top segment, read only
   * - ``1111`` and all others
     - BYPASS
     - 1 bit, captures 0

The segment network is a chain of seven blocks from TDI to TDO, segment 6
nearest TDI and segment 0 nearest TDO. Block ``i`` is segment ``i``'s register,
present only while the segment is open, followed on the TDO side by
segment-insertion bit ``i``. After reset every insertion bit is 0 (closed), so
the chain is 7 bits long. Bits shift towards TDO, and bit 0 of each register
leaves first.

In Capture-DR every insertion bit captures its own state and every open
segment captures its read view. In Update-DR the insertion bits take their new
values, and every segment that was open during the shift sends its write
fields, the low bits of the segment, to the ``clk`` side. The read view is the
latest status snapshot, which the ``clk`` side refreshes continuously, so
status can be a few TCK cycles old: a ``clk`` side change is seen by a
Capture-DR at most 9 TCK cycles later. Write fields read back their current
values (the capture segment's the values last written, see TCK updates of the
host and capture segments) and an action bit reads 0. Bits that the segment
tables do not list read 0, and writing them has no effect, so an update that
changes only such bits changes no field. The same holds for the bits of a
memory past the memory list (MEM_FAIL, STATUS and FLAGS), and for REPAIR,
CHANGED and FLAG while MEM_SEL is past the list. MEM_SEL itself reads back the
value written.

The TCK side keeps at most one queued update per segment, and the queued
updates cross one at a time, lowest index first, whichever Update-DR wrote
them. A segment written again while its update is still queued keeps only the
newer value, which crosses in that segment's turn, and the older value is
never applied. The update in flight is not affected. For example, when one
Update-DR writes the MBIST and fuse segments and a second one writes the
capture and fuse segments while the MBIST update crosses, the capture update
crosses next and then the fuse update with the second value. A tester that
needs two updates applied in the order it wrote them waits for the first, for
example by reading UPD_COUNT, before writing the second.

With ``clk`` at 533 MHz and TCK at 50 MHz or slower, the crossing takes a
queued update every 6 TCK cycles. Counting from the TCK rising edge on which
the TAP enters Update-DR, when nothing was queued or in flight before it, the
``i``-th update of that scan (``i`` from 1) is taken on edge ``6i - 4`` and
delivered before edge ``6i - 3``. So the ``k`` updates of one scan are all
delivered within ``6k - 3`` TCK cycles, 39 for all seven segments. While TCK is
stopped or ``rst_n`` is low, queued updates wait.

Test-Logic-Reset reached through TMS closes every insertion bit and selects
IDCODE, but it leaves the queued updates and the one in flight alone, and they
cross as TCK runs on. Only ``trst_n`` drops them. A tester can therefore end a
session with five TMS ones straight after its last Update-DR and still have
every write applied, provided TCK runs for the time given above.

A ``clk`` reset also clears the TCK side's copy of the status once the TCK
side sees the reset. From the third TCK rising edge after ``rst_n`` falls
until the first snapshot taken after the reset reaches the TCK side, every
Capture-DR reads the reset state of the ``clk`` side: write fields at their
reset values, CLK_RESET_SEEN and the UNCONFIGURED bits of the top and host
segments at 1, and every other read bit at 0. A Capture-DR on the first or
second edge after the fall reads either that state or the status from before
the reset, each whole. The first snapshot after the reset is seen by a
Capture-DR at most 10 TCK cycles after ``rst_n`` rises. The counts are in TCK
cycles, so with TCK stopped they start when TCK restarts. For example,
SNAPSHOT polled through a long ``rst_n`` in the middle of an MBIST run reads
MBIST_BUSY 0, REPAIR_DONE 0 and CLK_RESET_SEEN 1 from the third TCK edge after
``rst_n`` falls, and a read in the first TCK cycles after the reset shows
either that state or live status.

When ``trst_n`` falls, the update in flight is delivered whole or lost and the
updates still queued behind it are dropped with the rest of the TCK side, so
nothing from a scan made before ``trst_n`` reaches the ``clk`` side later than
the second ``clk`` edge after it falls. A scan that wrote several segments can therefore take effect in part:
the segments that crossed before ``trst_n``, which are the lowest indexes, each
whole, and the others not at all, and UPD_COUNT tells how many crossed. For
example, when one Update-DR writes the capture, MBIST and fuse segments and
``trst_n`` falls while the capture update crosses, either nothing or only the
capture update is applied, and the scan must be repeated. The first snapshot
after ``trst_n`` rises is seen by a Capture-DR at most 9 TCK cycles later, and
a Capture-DR before it reads the reset state. Any
SNAPSHOT or SEGNET read after ``trst_n`` starts with an IR scan, which is longer
than that, so every read after ``trst_n`` shows the changes made while it was
low.

An update that sets no action bit and changes no field is ignored. An update of
the MBIST segment while MBIST runs or with START before REPAIR_DONE, or of the
fuse segment while the fuse controller or MBIST is busy, is refused whole and
sets the segment's REFUSED bit. An accepted update clears it. Host and capture
updates are deferred as described above.

.. list-table:: Segments
   :header-rows: 1

   * - Index
     - Segment
     - Bits
     - Write bits
   * - 0
     - top control and status
     - 32
     - 1
   * - 1
     - host
     - 64
     - 4
   * - 2
     - capture
     - 64
     - 53
   * - 3
     - MBIST control, instruction store and background
     - 96
     - 62
   * - 4
     - BIRA results
     - 96
     - 4
   * - 5
     - fuse control and status
     - 64
     - 14
   * - 6
     - logic BIST
     - 176
     - 114

.. list-table:: Top segment
   :header-rows: 1

   * - Bits
     - Name
     - Access
     - Meaning
   * - 0
     - CLEAR
     - action
     - clears CLK_RESET_SEEN
   * - 7:4
     - UPD_COUNT
     - read
     - segment updates delivered to the ``clk`` side, modulo 16, including
       those that their unit then ignores or refuses
   * - 8
     - CLK_RESET_SEEN
     - read
     - ``rst_n`` was asserted since the last CLEAR (1 after reset)
   * - 9
     - REPAIR_DONE
     - read
     - fuse reload finished
   * - 10, 11, 12
     - MBIST_BUSY, MBIST_DONE, MBIST_FAIL
     - read
     - MBIST state and any memory failing in the last run
   * - 13
     - UNREPAIRABLE
     - read
     - some memory's last status is unrepairable
   * - 14, 15, 16
     - FUSE_FULL, FUSE_PROG_ERR, FUSE_FLAG
     - read
     - fuse status, FLAG when any memory is flagged
   * - 17
     - SCAN_FAIL
     - read
     - some node has its sticky fail set
   * - 18
     - CAP_FAULT
     - read
     - capture TIMEOUT or a dead domain
   * - 19, 20
     - HOST_UNCONFIGURED, HOST_RESYNC
     - read
     - head state
   * - 21
     - REFUSED
     - read
     - MBIST or fuse REFUSED
   * - 22
     - PENDING
     - read
     - host or capture update waiting
   * - 23, 24
     - LBIST_BUSY, LBIST_FAIL
     - read
     - BUSY and FAIL of the LBIST segment

.. list-table:: Host segment
   :header-rows: 1

   * - Bits
     - Name
     - Access
     - Meaning
   * - 0
     - CLEAR_COUNTERS
     - action
     - clears the drop counters
   * - 1
     - FORCE_UNCONFIGURED
     - action
     - makes the head unconfigured
   * - 2
     - SOURCE
     - write
     - head input: 0 the pads, 1 the AXI PKT_IN queue (0 after reset)
   * - 3
     - KEEP
     - write
     - keep returned words in the AXI PKT_OUT queue while SOURCE is 1 (0
       after reset)
   * - 15:8 to 55:48
     - DROP
     - read
     - drop counters in the order of the cause list above, 8 bits each
   * - 56, 57, 58, 59
     - PENDING, UNCONFIGURED, RESYNC, HOLD
     - read
     - update waiting, head states, capture hold armed
   * - 60, 61
     - SOURCE_ACTIVE, KEEP_ACTIVE
     - read
     - SOURCE and KEEP in effect
   * - 62
     - CREDIT_WAIT
     - read
     - the PKT_OUT credit holds back a ring word (see AXI access)

.. list-table:: Capture segment
   :header-rows: 1

   * - Bits
     - Name
     - Reset
     - Meaning
   * - 7:0
     - SETTLE
     - 1
     - scan-enable settle cycles
   * - 15:8
     - WINDOW
     - 1
     - capture window cycles
   * - 27:16
     - TIMEOUT
     - 100
     - acknowledge timeout in cycles
   * - 39:28
     - RELEASE
     - 100
     - bound in cycles on a late acknowledge and on an acknowledge falling
   * - 43:40
     - DOMAIN_EN
     - all
     - domains taking part
   * - 51:44
     - PULSES
     - 0
     - pulse count minus one, 2 bits per domain
   * - 52
     - CLEAR
     - action
     - clears TIMEOUT and re-enables dead domains
   * - 59:56
     - DEAD
     - read
     - dead domains
   * - 60, 61, 62
     - TIMEOUT, PENDING, BUSY
     - read
     - sticky timeout, an update is waiting to be applied, sequence running
       (until the release)

.. list-table:: MBIST segment
   :header-rows: 1

   * - Bits
     - Name
     - Access
     - Meaning
   * - 0
     - START
     - action
     - runs the program over every step
   * - 5
     - INS_WRITE
     - action
     - writes INS_DATA to instruction INS_ADDR
   * - 9:6
     - INS_ADDR
     - write
     - instruction address
   * - 25:10
     - INS_DATA
     - write
     - instruction; reads the instruction at INS_ADDR
   * - 26
     - BG_WRITE
     - action
     - writes BG_DATA to background word BG_INDEX
   * - 29:27
     - BG_INDEX
     - write
     - background word 0 to 4 (bits ``32i`` up; word 4 holds bits 143:128)
   * - 61:30
     - BG_DATA
     - write
     - background word; reads background word BG_INDEX
   * - 62, 63, 64
     - BUSY, DONE, FAIL
     - read
     - run state and result
   * - 65
     - REFUSED
     - read
     - the last update was refused
   * - 69:66
     - STEP
     - read
     - current step
   * - 85:70
     - MEM_FAIL
     - read
     - sticky fail per memory in the last run

The instruction store and background reset to zero. INS_DATA and BG_DATA have
no register of their own: they read the addressed word, and a changed value is
stored only with INS_WRITE or BG_WRITE. A value other than the addressed word
still counts as a changed field, so such an update without INS_WRITE or
BG_WRITE is not ignored. It stores nothing, and it is refused or accepted like
any other update and sets or clears REFUSED. BG_INDEX 5 to 7 writes nothing and
reads zero, and word 4 holds bits 15:0 only. When START comes in the same
update as a write, the write happens first and the run uses the new contents.
A refused update is refused whole. DONE and FAIL hold until the next START,
STEP keeps the last step after a run, and MEM_FAIL is cleared at START.

.. list-table:: BIRA segment
   :header-rows: 1

   * - Bits
     - Name
     - Access
     - Meaning
   * - 3:0
     - MEM_SEL
     - write
     - memory shown below
   * - 35:4
     - STATUS
     - read
     - last status per memory, 2 bits each: 0 untested, 1 clean, 2 repaired,
       3 unrepairable
   * - 79:36
     - REPAIR
     - read
     - repair image of MEM_SEL
   * - 80, 81
     - CHANGED, FLAG
     - read
     - changed and flag bits of MEM_SEL

.. list-table:: Fuse segment
   :header-rows: 1

   * - Bits
     - Name
     - Reset
     - Meaning
   * - 0
     - PROGRAM
     - action
     - programs the changed repairs as one pass
   * - 1
     - RELOAD
     - action
     - senses the array and rebuilds the image and the chain
   * - 9:2
     - PULSE
     - 20
     - program pulse width in cycles
   * - 13:10
     - SENSE
     - 2
     - sense width in cycles
   * - 14, 15, 16, 17, 18
     - BUSY, FULL, PROG_ERR, REFUSED, REPAIR_DONE
     - read
     - state; FULL and PROG_ERR hold until the next PROGRAM
   * - 24:19
     - RECORDS
     - read
     - slots up to and including the last non-blank one
   * - 40:25
     - FLAGS
     - read
     - flag bit per memory

BUSY is high while a reload or a programming pass runs, from the cycle after
the accepted write, and during the reload after reset. The repair-chain shifts
at MBIST step ends belong to the run. They show as MBIST_BUSY and never set
the fuse BUSY, and a fuse update during one is refused because MBIST is busy.

Every reload senses all 127 words of the array, whatever the image. It keeps
REPAIR_DONE low for at most ``127 x (S + 36) + E + L + 10`` clk cycles,
counted from the release of ``rst_n`` or from the cycle in which the RELOAD
update reaches the ``clk`` side. S is SENSE (2 when it is below 2) and L is
the length of the repair chain in bits, the sum of the memories' repair
register lengths. E depends on the image: one cycle per slot, one more per
non-blank record with a good header and a known position, and up to NUM_MEMS +
1 more per record that is searched for after a lost position. E is therefore
at most ``58 x (NUM_MEMS + 2)``. With the default memory list (L of 244),
SENSE of 2 and a blank array the bound is 5,138 cycles, about 9.6 us.

.. list-table:: LBIST segment
   :header-rows: 1

   * - Bits
     - Name
     - Access
     - Meaning
   * - 0
     - START
     - action
     - starts a run at the next quiet point
   * - 1
     - ABORT
     - action
     - withdraws a pending start or ends a run after the packet being sent
   * - 17:2
     - PATTERNS
     - write
     - patterns per run, K, 1 to 65,535
   * - 81:18
     - SEED
     - write
     - PRPG seed, never zero
   * - 113:82
     - EXPECTED
     - write
     - expected signature
   * - 114, 115
     - BUSY, PENDING
     - read
     - run granted and not ended, start waiting for the quiet point
   * - 116, 117, 118
     - DONE, PASS, FAIL
     - read
     - run completed, signature equal to EXPECTED or not
   * - 119
     - REFUSED
     - read
     - the last update that was not ignored was refused, or the last start
       was refused at the decision
   * - 120
     - ABORTED
     - read
     - the last start was withdrawn or its run ended by ABORT
   * - 121
     - CAP_FAULT
     - read
     - a capture timed out or met a dead domain during the run
   * - 137:122
     - COMPLETED
     - read
     - capture PATTERNs of the run whose trailer has returned
   * - 169:138
     - SIGNATURE
     - read
     - current MISR

The write fields reset to zero. The rules for START, ABORT and the other
updates are given under Logic BIST.

AXI access
----------

In-field software reaches the block through an AXI4 subordinate port on
``clk``, with no tester and no TCK. It reads and writes every segment through
memory-mapped registers, sends packets into the head through the PKT_IN window
and reads the returned packets from the PKT_OUT window. With logic BIST this
is a complete in-field test: software sends a CONFIG and a MASK, starts a run
and reads PASS or FAIL. MBIST, BIRA and fuse runs need only the segment
registers. The port and its queues are in ``fr_axi``.

Port
~~~~

The port has 32-bit data, a 12-bit byte address (one 4 KB region) and IDs of
AXI_ID_W bits. It takes one write burst at a time, to completion (its B
beat). The next read address can be taken on the edge that fetches the last
beat of the previous read burst, so beats of several read bursts can wait in
the port. Each beat keeps its burst's RID, and beats are returned in order.
Reads and writes are independent of each other. Inside a burst it moves one beat per cycle while the master is
ready. BID and RID return the burst's AWID and ARID, RLAST marks the last read
beat and is low while RVALID is low, and BRESP and RRESP are OKAY or SLVERR
(EXOKAY is never given).

The port registers every AXI input before the logic behind it acts on it. A W
handshake puts the beat into a one-beat W register, and the port passes it on
to the image, the UPDATE logic or the PKT_IN queue from there, on the next
``clk`` edge unless the queue is full or an UPDATE is waiting. WREADY is high
while the W register is empty and either a write burst has had its address
handshake but not its WLAST handshake or the port can take a write address
(AWREADY high). It is also high while the register passes its beat on at the
next edge, up to the WLAST handshake, so the master can move one beat per
cycle. The first beat of a burst can therefore come before its address, with
it or after it. A beat that comes before its address waits in the W register,
and WREADY stays low until the address handshake. Every port output is made
of port flops and ``axi_rst_n``, with no path from any other AXI input. BVALID rises on the edge that passes the
last beat of the burst on, which is the edge after its W handshake when
nothing waits, unless the burst holds an UPDATE beat, whose response waits as
described under Segment updates.

A read beat is fetched on a ``clk`` edge, where the port reads its register
or takes its PKT_OUT word, and it is offered from the second edge after that
(RVALID high). The port fetches the first beat on the edge after the AR
handshake, so RVALID is first high from the third edge after the AR
handshake. It then fetches one beat on every edge before which fewer than
four fetched beats wait for their R handshake (a handshake on that same edge
does not count), so a burst moves one beat per cycle
while RREADY stays high, and at most four fetched beats wait for their R
handshake.

* INCR bursts of 1 to 256 beats and FIXED bursts of 1 to 16 beats are
  supported, as AXI4 allows. A WRAP burst, a burst of the reserved burst type,
  or a burst whose AxSIZE is not 4 bytes completes with SLVERR on every beat
  and has no effect.
* An exclusive access (AxLOCK set) is done as a normal one and answered OKAY,
  which tells the master that exclusive access is not supported.
* AxCACHE, AxPROT and AxQOS are ignored, and address bits 1:0 are ignored, so
  every beat is a whole word. Reads always return whole words.
* A burst is decided by the address of its first beat. A burst that starts in
  PKT_IN or PKT_OUT is a queue burst, and every one of its beats moves one
  queue word whatever its address. Any other burst is a register burst, and
  each of its beats goes to its own address (the same address in a FIXED
  burst, the next word in an INCR burst).
* ``axi_en`` passes a two-flop synchronizer and is sampled at each address
  handshake. A burst accepted while it reads low completes with SLVERR on
  every beat, has no effect and reads zero. A burst accepted while it reads
  high completes normally even if ``axi_en`` falls during it.

.. list-table:: Registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Meaning
   * - ``0x000``
     - ID
     - read
     - the IDCODE value
   * - ``0x004``
     - STATUS
     - read
     - see below
   * - ``0x008``
     - IN_TAKEN
     - read
     - PKT_IN words that the head has taken, modulo 65,536, in bits 15:0
   * - ``0x010`` to ``0x01C``
     - IMAGE 0 to 3
     - read, write
     - 128-bit write image, word ``i`` at ``0x010 + 4i`` holding image bits
       ``32i + 31`` to ``32i``, written with byte strobes
   * - ``0x020``
     - UPDATE
     - write
     - a segment number 0 to 6 in bits 2:0 (bits 31:3 are ignored), sends the
       image's low bits to that segment as one update
   * - ``0x100 + 0x20 s + 4i``
     - segment ``s`` view, word ``i``
     - read
     - bits ``32i + 31`` to ``32i`` of segment ``s``'s read view, for ``s`` from 0
       to 6 and ``i`` from 0 to 7, zero past the segment's length
   * - ``0x800`` to ``0xBFC``
     - PKT_IN
     - write
     - every beat is one packet word for the head
   * - ``0xC00`` to ``0xFFC``
     - PKT_OUT
     - read
     - every beat takes one returned word

.. list-table:: STATUS
   :header-rows: 1

   * - Bits
     - Name
     - Meaning
   * - 7:0
     - IN_FREE
     - free words in the PKT_IN queue (4 when empty)
   * - 16:8
     - OUT_HELD
     - words held in the PKT_OUT queue
   * - 24, 25
     - SOURCE, KEEP
     - SOURCE_ACTIVE and KEEP_ACTIVE of the host segment
   * - 26
     - PENDING
     - the host segment's PENDING
   * - 27
     - LBIST_BUSY
     - the LBIST segment's BUSY
   * - 28
     - CREDIT_WAIT
     - the host segment's CREDIT_WAIT

A segment view reads the same bits that a Capture-DR of that segment loads,
but taken on the edge that fetches the read beat instead of from the TCK
side's snapshot. A
field that spans two words can change between two reads, and software reads
it again when that matters.

The following complete with SLVERR and have no effect: a write to ID, STATUS,
IN_TAKEN, a segment view or PKT_OUT; a read of UPDATE or PKT_IN; any access
to an offset that the register table does not list (``0x00C``, ``0x024`` to
``0x0FC``, ``0x1E0`` to ``0x7FC``); a write to UPDATE with WSTRB other than
``0xF`` or a segment number above 6. A read that fails returns zero. In a
register burst each beat fails or succeeds alone, every failing beat has no
effect, and the burst's B response is SLVERR if any of its beats failed. A
beat of a register burst that lands in PKT_IN or PKT_OUT fails. A write burst
that starts in PKT_OUT fails whole. The queue bursts have the further rules
given under Packet path.

Segment updates
~~~~~~~~~~~~~~~

Every unit takes its segment updates from one update bus on ``clk``, which
``fr_axi`` drives. It carries the updates that cross from the TAP and those
that UPDATE writes make, one registered pulse per update, and never sends two
pulses less than UPD_GAP (4) cycles apart. The data of an update stays on the
bus for UPD_GAP cycles from its pulse and can change after that without a new
pulse. A TAP update that arrives inside
the gap waits in a one-entry register and is sent first when the gap ends. A
TAP update and an UPDATE write that are ready in the same cycle go TAP first.
An UPDATE write is ready on the edge at which the W register passes its beat
on, normally the edge after its W handshake. So updates reach the units in the order in which they reach ``fr_axi``. The
TAP crossing delivers at most one update every 6 TCK cycles, so the
one-entry register never overflows.

An UPDATE write sends IMAGE bits ``WR - 1`` to 0 as the update of segment
``s``, where WR is that segment's write width, exactly as a TAP update of
segment ``s`` with the same write fields. Its write response comes UPD_GAP
cycles after its pulse, and every unit shows an update's effect in its read
view within UPD_GAP cycles of the pulse (PENDING or BUSY set, DONE cleared,
REFUSED set or cleared, the new field values). So a read whose address
handshake comes in the cycle of the UPDATE's B handshake or later sees the
update. For example, an UPDATE that sets MBIST START is answered only once
MBIST_BUSY reads 1 (or REFUSED, when it was refused). An action that can end
within UPD_GAP cycles can already read as ended: a fuse PROGRAM with no changed
repair may show BUSY at 0 again, with FULL and PROG_ERR cleared.

A unit treats an update from AXI exactly as one from the TAP: the same
deferral, refusals, PENDING and REFUSED bits, and the same rule that an
update without an action bit that writes back the values read is ignored.
UPD_COUNT in the top segment counts TAP updates only. The TAP and the port
are not locked against each other, so only one of them should drive a test at
a time. Every update writes every write field of its segment, so software
reads the segment view, changes its fields in the image and writes the image
back. The image is not changed by an UPDATE, so it can be sent again.

Packet path
~~~~~~~~~~~

The host segment's SOURCE field selects the head's input: the pads (0, after
reset) or the PKT_IN queue (1). KEEP (1) asks that returned packets also be
kept for software in the PKT_OUT queue. Both are shadow fields like the
capture segment's: they read back the last value written, whether pending or
in effect, and a host update without an action bit whose SOURCE and KEEP equal
the values read back is ignored, so a read-back scan never undoes a pending
change. Any other host update is deferred and applied at the quiet point as
described under TCK updates of the host and capture segments, so the source
changes only at a packet boundary with the ring empty and no capture armed or
running. SOURCE_ACTIVE and KEEP_ACTIVE in the host segment and SOURCE and KEEP
in STATUS show the values in effect. Software waits for STATUS to show SOURCE
1 before it sends its first packet.

While SOURCE is 1, ``in_ready`` stays low and the head takes its words from
the PKT_IN queue (4 words), which takes one word per PKT_IN beat. While it is
full, the next beat waits in the W register and WREADY is low. The head handles these words exactly as pad
words: hunt, checks, CRC-16, repack, pacing, capture hold, drops and
counters, and the update stop at a packet boundary. A host or capture update,
or a logic BIST start, stops the queue at the next packet boundary as it
stops the pads, and words of an accepted burst past that boundary wait in the
queue (WREADY low once it is full). IN_TAKEN counts every word that the head
takes from the queue.

A PKT_IN write burst is checked once, at its address handshake. It is refused
whole, with every beat taken and dropped and one SLVERR response, when
``axi_en`` reads low, SOURCE in effect is 0, a logic BIST run is in progress
(BUSY), it is a WRAP burst or AWSIZE is not 4 bytes, or it is an INCR burst
that runs past ``0xBFC``. An accepted burst can still be cut, which empties
the PKT_IN queue, takes and drops the rest of the burst, and answers it with
SLVERR. There are three cuts:

* The quiet point grants a logic BIST run.
* The quiet point applies a host update that changes SOURCE from 1 to 0.
* A PKT_IN beat with WSTRB other than ``0xF`` reaches the queue, which is
  when the W register passes it on. That beat is dropped with the rest.

The first two also empty the queue when no burst is in progress (the burst
that filled it has already had its OKAY). A host or capture update that
leaves SOURCE at 1 is no cut, and the queued words go on after it. After a
cut, software reads IN_TAKEN and sends again from the first word that the
head did not take, so no word is lost or taken twice. For example, software
sends a 200-word PATTERN and then a CONFIG in one 256-beat burst, and a
SOURCE change to 0 written through the TAP reaches the ``clk`` side during
the burst (an UPDATE cannot, because the port takes one write burst at a
time). The head finishes the PATTERN, the queue stops at its trailer, the
next words wait in the queue, and the quiet point changes SOURCE and cuts the
burst. IN_TAKEN has grown by 202 (header,
payload and trailer), and the CONFIG is sent again, from the pads or from
PKT_IN once SOURCE is 1 again.

Returned words always leave on ``out_valid`` and ``out_data``. While SOURCE
and KEEP are both in effect and no logic BIST run is in progress, every word
that leaves there is also written to the PKT_OUT queue (RET_DEPTH words, 32 by
default), and each PKT_OUT read beat takes the oldest word. A read beat on an
empty queue returns zero with SLVERR and takes nothing. A returned packet lies
in PKT_OUT as its words, header to trailer, so software finds packets by the
lengths it sent. Logic BIST packets are never kept.

The ring cannot stall, so while words are kept the head sends a ring word
only while PKT_OUT has room for that word, for every ring word in flight and
for every word that the tail holds. PKT_OUT therefore never overflows and no
returned word is lost, which holds because a packet never returns more words
on ``out_data`` than it took on the ring. When this credit holds the head back
with a word to send, CREDIT_WAIT is 1. With KEEP at 0 there is no credit and
no queue write, so software that checks results on chip (compare mode or
logic BIST) streams at the full bus rate. With KEEP at 1 the full rate needs
PKT_OUT to hold about NUM_NODES + 8 words plus the words of the master's read
latency. The default RET_DEPTH of 32 gives it at 16 nodes, and at 32 nodes the
credit throttles the stream.

With KEEP at 1, software must read PKT_OUT while it writes PKT_IN, and must
read it until every packet it sent has returned before it waits on any
PENDING, DONE or STATUS change. The credit can hold the head in the middle of
a packet, and every quiet point needs a packet boundary with the ring empty.
For example, software that sends a CONFIG, a MASK and a START with KEEP at 1
and then polls LBIST PENDING without reading PKT_OUT waits for ever once
PKT_OUT is full. When the words still to send do not fit the PKT_IN queue, the
PKT_IN burst itself then holds WREADY low, and the START write is never
accepted. CREDIT_WAIT reads 1 while it waits, and the run is granted
once PKT_OUT has been read. STATUS gives IN_FREE and OUT_HELD for writing and
reading in chunks that fit.

Resets
~~~~~~

The port's handshake and response state is reset by ``axi_rst_n``, the
interconnect's reset, and the queues, the image, IN_TAKEN and the update bus
by ``rst_n``. The port takes both resets through synchronizers on ``clk``, so
what it sends to the queues changes only at clock edges. Its state is reset on
the second ``clk`` edge after ``axi_rst_n`` falls, and it sees ``rst_n`` low
from the second edge after ``rst_n`` falls. Only while both resets are low is
the port state reset at once. ``axi_rst_n`` must stay low for at least two
``clk`` cycles, because a shorter pulse can pass the synchronizer unseen.

The AXI inputs are synchronous to ``clk``, but a master that the interconnect
resets with ``axi_rst_n`` drops its VALIDs, and can change any other output,
as ``axi_rst_n`` falls, between edges. The port takes a handshake only on an
edge at which ``axi_rst_n`` is high, and each handshake is decided by one flop
of the port. Every strobe and word that reaches the queues, the image and the
update bus comes from the port's flops, so they change only at ``clk`` edges,
whatever the master does, and every count agrees with its pointers.

.. list-table::
   :header-rows: 1

   * - Reset
     - What it does at the port
   * - ``rst_n`` alone
     - The PKT_IN and PKT_OUT queues are emptied, IN_TAKEN and the image are
       cleared, SOURCE and KEEP return to 0 (pads, not kept), and the TAP
       update waiting in the one-entry register is dropped, all at once.
       The port sees the reset on the first or second ``clk`` edge after
       ``rst_n`` falls. Until then, W beats that it passes on, addresses that
       it takes and responses that it gives are handled as if they came just
       before the reset: the reset clears what a write beat wrote, and an
       UPDATE whose pulse was sent whole and whose response comes then is
       answered OKAY. A PKT_IN address is checked against SOURCE as the port
       reads it at the address handshake. On the first edge after the fall it
       can still read AXI, and the burst is then answered OKAY while the
       reset clears its words; from the edge at which SOURCE reads 0 the
       burst is refused with SLVERR. Every read beat fetched on or
       after the first ``clk`` edge after ``rst_n`` falls completes with
       SLVERR and reads zero, and a beat fetched before that edge keeps its
       whole word and its response, also when it is offered after the reset.
       When ``rst_n`` falls just before an edge, the beat fetched on that edge
       can fall on either side, and is whole either way. From the second edge
       on AWREADY and ARREADY stay low,
       and a burst still in progress completes with SLVERR on every remaining
       beat (write beats taken and dropped, read beats zero), also an UPDATE
       write waiting for its pulse or its response. An UPDATE whose pulse
       ``rst_n`` cut short or suppressed is always answered SLVERR. A read
       beat or write response already offered keeps its payload, as AXI
       requires. The port takes its first address on the seventh ``clk`` edge
       after ``rst_n`` rises, the fifth after the synchronized reset is
       released.
   * - ``axi_rst_n`` alone
     - Every VALID and READY of the port, and RLAST, is low from the moment
       ``axi_rst_n`` falls until the port leaves reset, and the port takes no
       handshake while ``axi_rst_n`` is low. A W beat whose handshake meets
       the fall is taken whole or not at all, with the WDATA and WSTRB that
       the master drives at that edge, which can be any value if the master
       changes them as it is reset. An address whose handshake meets the fall
       is likewise taken whole or not at all, with the address, length and
       burst fields driven at that edge. The port state goes on to the second
       ``clk`` edge after the fall, where it is reset. A beat in the W
       register reaches PKT_IN or the image if it is passed on by that edge,
       that edge included, and is dropped otherwise. The port can also fetch
       read beats on those edges. From then on the port has no response
       pending, as the interconnect is reset with it. Beats passed on by that
       edge act as any beat does, so a partial strobe among them cuts the
       burst and empties PKT_IN, and software resends from IN_TAKEN. Nothing
       else in the queues, the image, IN_TAKEN or the packet path changes,
       and queued PKT_IN words go on to the head. An UPDATE write
       whose pulse has not been sent by that edge is dropped, and one whose
       pulse has been sent stands. The PKT_OUT words of fetched beats that no
       R handshake delivered before ``axi_rst_n`` fell are lost, and no other
       word. These are the four beats that can wait for their handshake and
       one more fetched on the edges after the fall, when the port counted a
       handshake on the edge of the fall that the master, being reset, did
       not take. Software cannot tell how many words were lost, so it treats
       the packets still being returned as lost when it resets the
       interconnect in the middle of a PKT_OUT read. The port takes its first address once ``axi_en``
       has passed its synchronizer again, on the fifth ``clk`` edge after
       ``axi_rst_n`` rises.
   * - ``trst_n`` alone
     - The port and the queues are not affected. A TAP update still in the
       crossing is lost as before, and one already in the one-entry register
       is delivered.

Every AXI error is reported by SLVERR on the access that caused it and changes
nothing. Packet errors are the head's, counted and reported as for pad packets.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two host or two capture updates before the first is applied
     - The later replaces the earlier, also when it writes back the capture
       fields in effect. A capture update with no action bit that writes the
       values the fields read back (the last written) is ignored.
   * - Host or capture update while a packet or capture is in flight
     - Deferred. The packet in flight at the pads is taken whole, the next one
       waits, and the update is applied once the ring is empty and no capture
       runs. A capture update also waits until every domain has finished its
       handshake or is dead, and a host update does not. With both pending,
       the pads are taken again once both are applied.
   * - Host or capture update while the head hunts after a length error
     - Applied only where the pads and the head are both at a packet
       boundary, as described under TCK updates of the host and capture
       segments.
   * - Host or capture update arriving in the cycle the pads give a header
     - That packet is in flight and is taken whole, without a pause, before
       the update.
   * - CONFIG right behind a capture PATTERN
     - The CONFIG is checked at once and forwarded only after the release, so
       the modes change after the capture, and the next PATTERN unloads the
       captured response.
   * - A drop at the head while an earlier packet's trailer is on the ring
     - DROPPED is set on the trailer of the next packet the head forwards,
       never on the earlier packet's trailer.
   * - MBIST or fuse update while that unit or MBIST runs
     - Refused, REFUSED set.
   * - START before ``sts_repair_done``
     - Refused whole, REFUSED set. An instruction or background write in the
       same update is not made.
   * - Fuse update during the repair-chain shift at an MBIST step end
     - Refused, REFUSED set, because MBIST is busy. Fuse BUSY stays low.
   * - Update-DR that writes a segment whose earlier update is still queued
     - Only the newer value crosses, in that segment's turn. Queued updates
       cross lowest index first, whichever Update-DR wrote them.
   * - Test-Logic-Reset through TMS while updates are queued or in flight
     - They all cross while TCK runs. Only ``trst_n`` drops queued updates.
   * - CLEAR packet and a failing compare in the same packet
     - The packet has no compare (CLEAR has no payload).
   * - CLEAR packet and host-segment CLEAR_COUNTERS
     - Both clear; the order is free.
   * - Capture-segment CLEAR while a domain's request or acknowledge is high
     - That domain stays dead until both are low.
   * - Functional access while MBIST runs or the chain shifts
     - Not allowed; the collar serves MBIST and functional data is undefined.
   * - Fail records of two memories of one group
     - Cannot meet: a group tests one memory per step.
   * - START while a CONFIG streams on the pads
     - The CONFIG is taken whole and decided first. If it fails its CRC-16 or
       a rule, the head is unconfigured and the start is refused at the
       decision. If it is accepted with a node in compare mode, the start is
       refused. If it is accepted otherwise, the run uses it.
   * - START and a FORCE_UNCONFIGURED host update in one scan
     - The host update is applied first at the quiet point, so the start is
       refused at the decision.
   * - START while a capture update is pending
     - The capture update is applied first, once every handshake has
       finished, and the run uses the new settings.
   * - ABORT and the decision of a pending start in the same cycle
     - The order is free. Either the start is withdrawn, or the run is
       granted and ends after at most its first packet. ABORTED is set and
       PASS, FAIL and DONE stay low either way.
   * - Host or capture update during a run
     - Waits with PENDING set and is applied at the first quiet point after
       the run.
   * - START and ABORT in one LBIST update
     - Acts as ABORT alone: nothing is stored, no run starts, a pending start
       is withdrawn or a run ends, and with neither REFUSED is cleared.
   * - START, or any update other than ABORT that changes a field, while a
       start is pending or a run is going
     - Refused whole, REFUSED set. An update without an action bit that
       writes back the values read is ignored.
   * - Capture timeout or dead domain during a run
     - The run goes on, and CAP_FAULT is set in the LBIST segment.
   * - Pad words offered during a run
     - They wait with ``in_ready`` low and are taken after the run.
   * - A TAP update and an AXI UPDATE write ready in the same cycle
     - The TAP update is sent first and the UPDATE UPD_GAP cycles later, so
       for one segment the UPDATE's values are the ones that stay.
   * - A TAP update that arrives within UPD_GAP cycles of the last pulse
     - It waits in the one-entry register and is sent when the gap ends,
       ahead of any UPDATE write that waits.
   * - Two UPDATE writes to one segment back to back
     - Each is one update, at least UPD_GAP cycles apart, decided by the unit
       in order as two TAP updates would be. The second write is accepted
       only after the first one's response.
   * - A read right after an UPDATE write response
     - It sees the update's effect (PENDING or BUSY set, DONE cleared,
       REFUSED set or cleared, the new field values).
   * - A read-back scan or read-modify-write of the host segment while a
       SOURCE or KEEP change is pending
     - Ignored, because it writes back the values read, so the change stays
       pending and is applied at the quiet point.
   * - A SOURCE change while pad words stream
     - The packet whose header the pads have given is taken whole, the pads
       stop, and the source changes at the quiet point. Words offered on the
       pads after that wait with ``in_ready`` low.
   * - A SOURCE change from 1 to 0 while a PKT_IN burst is in the middle of a
       packet
     - The head takes the rest of that packet from the queue, the queue stops
       at the packet's trailer, and the quiet point changes the source and
       cuts the burst (SLVERR, queue emptied, IN_TAKEN tells where to resume).
   * - A logic BIST START or a host or capture update while a PKT_IN burst is
       in the middle of a packet
     - The queue stops at the packet's trailer as the pads would. A grant
       cuts the burst; an update that leaves SOURCE at 1 does not, and the
       queued words go on after it.
   * - A PKT_IN burst whose address handshake comes while a START is pending
     - Accepted, since no run is in progress yet. Its words wait in the
       queue, and the grant cuts it.
   * - PKT_IN and PKT_OUT bursts at the same time
     - Independent. With KEEP at 1 the PKT_IN words stop while PKT_OUT is
       full, and go on as it is read.
   * - ``rst_n`` in the middle of an AXI burst
     - Write beats passed on and a write response given before the port
       sees the reset, on the first or second ``clk`` edge after ``rst_n``
       falls, behave as if they came just before it,
       and read beats fetched from the first edge after the fall on fail with
       zero data. The burst then
       completes with SLVERR and no effect on its remaining beats, so the
       master's next access on the same ID is answered normally once the port
       has seen ``rst_n`` released.
