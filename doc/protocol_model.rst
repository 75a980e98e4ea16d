Packet protocol model
=====================

The drop, commit and recovery rules of the scan packets decide whether a
compare can ever run against the wrong chain contents, so they were checked
with a Murphi model (``model/fr_packets.m``) while the host and node RTL was
being written. ``make model`` compiles it with Rumur and runs it outside CI; it
explores about 4,000 states in under a second.

What the model contains
-----------------------

The model has a tester, an in-order pad link that can corrupt the header or the
payload of up to two packets, the head with its unconfigured and resync states,
one node and the in-order return path. The tester streams CONFIG, pattern 0
with discard-unload, patterns 1 and 2, an unload-only pattern 3 and a FLUSH
without waiting for returns. It learns of a loss only from later returns: a
missing return, a trailer without COMMIT, or a trailer status showing resync,
unconfigured or a drop. It then sends a STATUS packet as a probe, sends CONFIG
if the head reports itself unconfigured or a CONFIG went missing, and restarts
two patterns before the first one it could not confirm, that pattern sent with
discard-unload. A tester that hears nothing at all times out.

Chain contents are tokens: unknown, the uncaptured stimulus of pattern ``p``,
or the captured response of pattern ``p``. A pattern's unload is compared in
two parts, the first in its own packet and the last D shifts in the next
PATTERN or FLUSH, which is the response lag at packet level. The head starts
configured with an older geometry, and a pattern applied under the wrong
geometry leaves unknown contents. Every core is good, so any failing compare
is false.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - no false fail
     - no committed compare ever fails
   * - every response compared when done
     - when the tester finishes, both parts of the response of every captured
       pattern were compared and committed
   * - no deadlock
     - some rule is enabled in every state other than the finished one
   * - tester assertions
     - every return matches a packet the tester sent, and no queue overflows

All hold with the rules of the interface specification.

What was decided with it
------------------------

Each of these changes to the rules was run as a variant of the model.

.. list-table::
   :header-rows: 1

   * - Variant
     - Result
     - Consequence in the specification
   * - No resync state (PATTERN forwarded after a lost PATTERN)
     - no false fail violated
     - resync after any lost MASK, PATTERN or FLUSH, ended only by a
       discard-unload PATTERN
   * - A header CRC failure leaves the head configured
     - every response compared violated (patterns run under the old geometry)
     - every header CRC failure makes the head unconfigured
   * - Recovery restarts one pattern before the first lost one
     - every response compared violated (the lagged part of a response is
       never compared)
     - recovery restarts two patterns back, with discard-unload
   * - A trailer without COMMIT keeps pending responses
     - all properties hold
     - a MASK, PATTERN or FLUSH trailer without COMMIT still discards them,
       since resync already stops the next compare and the rule keeps a
       node's state simple. A STATUS without COMMIT keeps them, as in the
       model, because it enters no resync and discarding would silently skip
       the next compares (design review C25)

The counterexamples of the first two variants are the top-level tests of the
resync and lost-CONFIG cases listed in the design review.

What the model leaves out
-------------------------

One node, no MASK, STATUS or CLEAR effects beyond the probe, no capture hold,
no pacing and no hunt: a corrupted header is dropped whole and leaves the
head unconfigured, as the hunt over a word with a bad CRC-8 does in the
design. Geometry is one of
two versions. Slots and shifts are not modelled, only the two parts of each
unload. These are covered by the RTL tests.
