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
     - ``test_scan_errors``: compare recovery with no false fail, and with a planted defect;
       ``test_scan_compare_stress``: at least 30 corrupted compare PATTERNs per seed and the
       set's own packets lost ahead of each recovery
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
   * - D3
     - The AXI write image bytes sit behind clock gates with an asynchronous
       reset. With ``rst_n`` low from time zero and no gate open, the
       simulated image kept its random start value after reset, against the
       specification's rule that ``rst_n`` clears it.
     - medium
     - Each image byte's gate opens while ``rst_n`` is low.
     - ``test_axi_access``: ``test_image_reset``; ``test_axi_unit``:
       ``test_reset_held_low``; ``fr_axi_chk``
   * - D4
     - After ``axi_rst_n`` alone, the ``axi_en`` synchronizer restarted from
       zero, so an address taken in the first cycles after the release was
       refused with SLVERR although ``axi_en`` was high.
     - medium
     - The port takes no address until ``axi_en`` has passed its
       synchronizer again; the specification gives the first cycle.
     - ``test_axi_access``: ``test_first_access_after_axi_rst``;
       ``test_axi_unit``: ``test_port_reset``; ``fr_axi_chk``
   * - D5
     - The AXI master of one test held RREADY low for good after its random
       stalls were switched off, and every later read hung; the testbench
       tops also left ``fr_top``'s AXI inputs at random values in tests that
       never use the port, which tripped the port checker.
     - low
     - The bench releases its stalls; the testbench tops hold the AXI inputs
       idle until a test attaches its master.
     - every AXI test, and ``fr_axi_chk`` in every other top-level test
   * - D6
     - ``make pnr`` of ``fr_axi``: the latency of its 53 clock gates leaves
       the flops that take a port straight short of hold by more than the
       flow buffers.
     - medium
     - The W register loads on ``clk`` with an enable instead of behind a
       gate, and the update bus takes its data straight from the crossing or
       the image instead of copying it (D31, D32), so far fewer flops take a
       port almost straight. The README gives the layout result.
     - ``make pnr`` (``fr_axi``)
   * - D7
     - The plan allows FIXED bursts of up to 256 beats, which AXI4 limits to
       16, and says nothing of the reserved burst type or of a beat size other
       than a word.
     - low
     - The specification allows FIXED bursts of up to 16 beats and refuses the
       reserved type and narrow sizes whole with SLVERR, as WRAP.
     - ``test_axi_access``: ``test_slverr_cases``; ``test_axi_unit``:
       ``test_register_errors`` (narrow sizes and WRAP; the reserved type
       is not tested)
   * - D8
     - The plan's case for the PKT_IN cut has software write SOURCE by UPDATE
       during a PKT_IN burst, which the port's one write burst at a time
       rules out. With KEEP on and more words to send than PKT_IN holds, the
       burst itself also holds WREADY low, so the START of the KEEP sequence
       is never accepted.
     - low
     - The specification's example takes the SOURCE change from the TAP, and
       its KEEP rule names the write channel.
     - ``test_axi_packets``: ``test_source_to_pads_tap``, ``test_keep_start``
   * - D9
     - With KEEP on and 32 nodes, the ring holds more words in flight than the
       default PKT_OUT of 32 words, so no credit can keep the full rate there.
     - low
     - None in the design; the specification states the depth that the full
       rate needs, and the efficiency budget is at 16 nodes.
     - ``test_axi_packets``: ``test_random_sets`` on 32 nodes
   * - D10
     - After a run of 3 patterns, an LBIST update without an action bit that
       writes PATTERNS 0 or 2 is stored, as the specification allows, but
       ``fr_lbist_chk`` compared COMPLETED with the live PATTERNS in every
       cycle and stopped the simulation. The same checker cleared its ABORT
       flag on a START that was refused and read the live EXPECTED at DONE.
     - medium
     - The checker compares COMPLETED and PASS with the PATTERNS and EXPECTED
       taken at the grant, and clears the ABORT flag at an accepted start.
     - ``test_lbist_control``: ``test_field_update_after_run`` (a scan of
       zeros and a write of PATTERNS 2 after a run, with the checkers on)
   * - D11
     - ``rst_n`` alone while the master holds ARVALID or AWVALID. The port
       read the asynchronous ``rst_n`` in its readies, beat failure and
       error logic, so the READY could fall between edges and the master see
       an address taken that ``busy_q`` and ``id_q`` did not take, or a
       waiting UPDATE answered OKAY after its pulse was dropped. The update
       grant, which ``rst_n`` clears between edges, also loaded the 3-bit
       gap count.
     - high
     - The port sees ``rst_n`` through ``fr_rst_sync`` and ``fr_sync2`` on
       ``clk`` and the grant through one flop. The specification states the
       two edges in which the port has not yet seen the reset, and D19 fails
       every read beat fetched in them.
     - RTL lint without the SYNCASYNCNET waiver (``make lint``);
       ``test_axi_unit``: ``test_core_reset``; ``test_axi_access``:
       ``test_rst_mid_burst``, ``test_first_access_after_rst``;
       ``test_reset_crossings``; ``fr_axi_chk``
   * - D12
     - ``axi_rst_n`` alone late in a cycle in which a PKT_OUT read beat is
       fetched with KEEP on. ``port_rst_n`` cleared the read state between
       edges, so each bit of the free count and the read pointer saw the pop
       or not: the head's credit could read anywhere from 0 to 63 and
       overwrite returned words or hang the stream. PKT_IN and a waiting
       UPDATE could tear the same way.
     - high
     - The port state is reset by an ``fr_sync2`` of ``axi_rst_n``, so it
       clears just after a ``clk`` edge; only with ``rst_n`` also low does it
       clear at once. The handshake outputs drop with ``axi_rst_n``, which
       also resets the master. The specification asks for a reset of at least
       two cycles, and D18 keeps the master's inputs away from the queues.
     - RTL lint; ``test_reset_crossings``; ``test_axi_unit``:
       ``test_port_reset``; ``fr_axi_chk`` (port reset only at an edge,
       queue counts agree with pointers)
   * - D13
     - ``trst_n`` in the ``clk`` cycle in which a TAP update is delivered.
       Both ``fr_hs`` halves reset from either reset, so ``trst_n`` cleared
       ``dst_valid_q`` and the take logic between ``clk`` edges, while
       ``fr_axi_upd`` and UPD_COUNT, reset by ``rst_n`` only, sampled them; a
       ``clk`` reset did the same to the TCK side's ready and to the snapshot
       copy and its live flag.
     - high
     - Each half is reset by its own domain and sees the other's reset
       through ``fr_rst_sync`` and ``fr_sync2`` on its own clock; the
       snapshot's live flag and read mux follow that view.
     - ``make formal``: ``fr_hs.resets``, ``fr_hs.prove``, ``fr_hs.cover``;
       ``fr_hs_chk``, ``fr_tap_chk``; ``test_reset_crossings``;
       ``test_tap_unit``, ``test_tap_top``, ``test_tap_stress``
   * - D14
     - A TAP update taken on the first or second TCK edge after ``rst_n``
       falls, before the TCK side sees the reset, is lost even when the
       reset has already ended, and the first snapshot taken after a short
       ``clk`` reset can be lost. Found by a review of D13's plan with a timed
       model.
     - medium
     - None in the design: a source learns of the other domain's reset only
       through its synchronizer. The specification states both loss windows
       and UPD_COUNT shows a lost update (README known issues).
     - ``make formal``: ``fr_hs.prove`` and ``fr_hs.cover`` (the windows
       reached and bounded)
   * - D15
     - ``rst_n`` falls inside an OTP program pulse. The strobe, the address
       and the bit were all cleared by the asynchronous reset, so on silicon
       the macro could see the strobe still high on word 0 bit 0 or a mix of
       addresses, and burn a fuse the controller never chose.
     - high
     - The strobes still fall at once, and the address and bit leave the
       asynchronous reset and clear at the third ``clk`` edge of a reset.
       From power-up they are unknown until that clear.
     - ``test_mem_top``: ``test_clk_reset_mid_pulse``; ``fr_fuse_chk``;
       ``test_gate_level``
   * - D16
     - The SYNCASYNCNET lint waiver had no file scope, so it hid the RTL's
       use of the ``clk`` reset as data (D11). ``test_gate_level`` left out
       ``core_se`` and ``core_mode`` from the control outputs it checks.
     - medium
     - The waiver moved to ``rtl/chk/fr_chk.vlt``, read only by the checker
       lint; the gate-level test checks both outputs with their reset values.
     - ``make lint``; ``make regression`` (``test_gate_level``)
   * - D17
     - Outputs that ``rst_n`` clears (``in_ready``, ``out_valid``, the core
       and capture outputs) change between ``clk`` edges. A clock controller
       that has taken a request can see ``cap_pulses`` change, and a SAFE core
       on a running ``clk`` sees its mode change between edges.
     - low
     - The specification (Clocks and resets) states it and what logic that
       samples these outputs must do.
     - None; a specification statement
   * - D18
     - ``axi_rst_n`` asserts late in a cycle while PKT_IN and PKT_OUT stream,
       and the master, reset with it, drops WVALID and RREADY at once. The
       W handshake fed the PKT_IN push and the image strobes, and RREADY the
       PKT_OUT pop, with no flop between, so each bit of the queue counts and
       pointers could take the push or pop or not: PKT_OUT could overflow or
       stop the head for good, and PKT_IN lose, repeat or refuse words.
     - high
     - A one-beat W register and a four-beat read buffer. Every take is
       gated with ``axi_rst_n`` (D27 lets each reach one flop alone), and the
       queues, the image and the update bus see port flops only. The
       specification no longer asks the master to change its inputs at
       ``clk`` edges.
     - ``test_axi_unit``: ``test_inputs_between_edges`` (on the earlier
       design seven of the nine strobes changed between edges);
       ``test_reset_crossings``: ``test_axi_rst_between_edges`` (the
       stream and the resend at the top level; in zero-delay simulation it
       passes on the earlier design too); ``fr_axi_chk``
   * - D19
     - Software reads the top segment view after a failing MBIST run and
       ``rst_n`` falls just before the edge that fetches the beat. The beat
       took the view as ``rst_n`` cleared it, so each bit could come from
       before or after the reset, with OKAY (DONE 1 and FAIL 0 is a pass that
       never happened).
     - high
     - A beat is offered two edges after its fetch and fails when the port's
       view of ``rst_n`` is low at either edge after the fetch, so every
       beat fetched from the first edge after the fall fails with zero data
       and an earlier one keeps its whole word.
     - ``test_axi_unit``: ``test_core_reset_fetch``;
       ``test_reset_crossings``: ``test_rst_at_view_fetch`` (the earlier
       design returned the reset values with OKAY); ``fr_axi_chk``
   * - D20
     - Review of D18's plan: ``rst_n`` alone with PKT_IN full, a beat in the
       W register and the last beat offered. The reset empties the queue
       between edges, so a WREADY made from the queue's room could rise
       between edges, and the master and the W register see the handshake
       differently: no B, or a B before the last beat.
     - high
     - WREADY and every other port output are made of port flops, and the
       queue's room reaches the port through one flop.
     - ``fr_axi_chk`` (a W beat enters the register only by a handshake);
       ``test_axi_unit``: ``test_core_reset``, ``test_port_reset``
   * - D21
     - Review of D18's plan: with WREADY high whenever the W register is
       empty, a W beat offered before its address is taken while the
       previous burst waits for BREADY, with no burst to decode it against.
     - medium
     - WREADY is high inside a write burst, up to its WLAST handshake, and
       otherwise only while the port can take an address, so no beat is
       taken while a burst waits for its B. A beat that comes before its
       address waits in the W register for it.
     - ``fr_axi_chk``: ``a_w_in_burst``, ``a_master_wlast`` and
       ``a_master_early_wlast`` in every AXI test
   * - D22
     - Review of D18's plan: a two-beat FIXED burst to UPDATE, the first beat
       waiting for its pulse, the second in the W register, and a short
       ``rst_n`` pulse. A beat taken before the reset could reach the update
       bus after the units had left it, and the waiting UPDATE itself was
       still sent after the release (found by ``test_core_reset``).
     - medium
     - A burst drops every beat passed on once the port has seen ``rst_n``
       low, and the update bus grants no UPDATE after a reset until it has
       seen the port without a request.
     - ``test_axi_unit``: ``test_core_reset``; ``fr_axi_chk``:
       ``a_no_grant_in_core_reset``
   * - D23
     - Review of D18's plan: a cut lands on the edge at which the W register
       passes a PKT_IN beat on, and a beat with partial strobes waits behind
       a full queue. If the push won over the flush, the word would stay in
       PKT_IN ahead of the resend from IN_TAKEN.
     - medium
     - The flush wins and the beat is dropped with the rest. The
       specification names the edge of the strobe cut (where the beat
       reaches the queue).
     - ``test_axi_unit``: ``test_pkt_in_cut``; ``test_axi_packets``: the
       three cuts with their resends
   * - D24
     - Review of D18's plan: ``axi_rst_n`` falls on an edge with four beats
       waiting in the read buffer. The port can count a handshake that the
       master, being reset, does not take, and fetch once more, so five
       PKT_OUT words are lost, and software cannot tell how many.
     - low
     - None in the design: the words of fetched beats are gone once the
       interconnect is reset. The specification states the bound and that
       software treats the packets still being returned as lost.
     - ``test_axi_unit``: ``test_port_reset``; ``test_reset_crossings``:
       ``test_axi_rst_between_edges`` (lost words within the bound)
   * - D25
     - With the W register and the read buffer, the B response came one edge
       later and the first read beat two, and the port took the next address
       only after the last B or R handshake. The PKT_IN stream with KEEP fell
       to 98.5 percent against 99.8 on the pads, past the one-point budget.
     - medium
     - The first W beat can come on the edge of its address handshake, and
       a read address is taken from the edge that fetches the last beat of
       the previous read burst, each beat carrying its RID.
     - ``test_axi_packets``: ``test_axi_packets_efficiency``;
       ``test_axi_unit``: ``test_read_overlap`` (RIDs and handshake edges
       of overlapping read bursts)
   * - D26
     - Review of D19's plan: a beat fetched on the edge just after ``rst_n``
       falls keeps its word only if the synchronizer's first flop sees the
       reset no later than the reset reaches the beat's data flops through a
       register and the read mux, and a W beat on the edge at which
       ``axi_rst_n`` falls is whole only if the W register sees the reset
       before the master's reset changes WDATA.
     - low
     - None in the design: both hold by path length (one flop against a
       register and a read mux, and the master's own reset-to-output delay).
       The architecture states the assumption and the layout constraints say
       why ``axi_rst_n`` is not timed.
     - None; zero-delay simulation cannot show either race
   * - D27
     - Review of the mended port: ``axi_rst_n`` falls just before the edge
       of a PKT_IN address handshake that comes with its first W beat, right
       after an IMAGE burst. About twenty flops took the AW handshake, so
       with unequal paths from the reset some saw it and some did not, and
       the beat could be passed on with the previous burst's decode: the
       PKT_IN header went into IMAGE word 3. On the read side a STATUS read
       split the same way popped a PKT_OUT word outside any PKT_OUT read.
     - medium
     - Each handshake now reaches one flop alone: the AW take ``data_q``,
       the AR take ``fetch_q``, the W take the W register's valid flop and
       the B take ``bvalid_q``. The burst fields load at every edge at which
       AWREADY or ARREADY is high, taken or not, a beat is passed on only
       inside a data phase, and the R take sets one flop that the read
       pointer adds in until the next edge, so a cut take changes one flop
       or none. The specification states what an
       address taken at the fall does.
     - ``fr_axi_take.prove``, which lets the master's VALIDs and READYs
       differ between two copies and fails on the earlier port. The failing
       case itself was run in a directed bench with the slower flops forced,
       outside the repository, because zero-delay simulation cannot show a
       split
   * - D28
     - Review of the mended port: the specification said that ``axi_rst_n``
       alone changes no queue, while a W beat at the fall may carry any WSTRB,
       and a partial strobe cuts the burst and empties PKT_IN. It also said
       that writes on the first two edges after ``rst_n`` falls act as if
       made before it, while a PKT_IN address there is refused because
       SOURCE already reads 0.
     - low
     - The specification now says that beats passed on after ``axi_rst_n``
       falls act as any beat does, with the resend from IN_TAKEN after a
       cut, and that a PKT_IN address is checked against SOURCE as the port
       reads it at the handshake: on the first edge after ``rst_n`` falls it
       can still be answered OKAY, its words cleared by the reset, and from
       the edge at which SOURCE reads 0 it is refused.
     - ``test_axi_unit``: ``test_reset_statements``
   * - D29
     - Review of the bound checker: a cover point of a read beat failed
       after its fetch could never be hit, and nothing asserted that a
       fetch happens on every edge with room or that the next address is
       ready on the last fetch, so a port that lost the overlap passed.
       The read failure is checked against the port's own view of
       ``rst_n``, so a port that saw the reset early would pass the checker.
     - low
     - The cover point now keeps the fetch-time result per beat, and
       ``a_r_fetch_each_edge`` and ``a_ar_ready_on_last_fetch`` are added.
       The words of beats fetched before the fall are checked by the tests,
       not the checker. Several assertions (``a_bresp``, ``a_rresp``,
       ``a_rlast_idle``, ``a_no_beat_in_core_reset``) restate the expression
       they check and stay as guards against an edit of it.
     - ``fr_axi_chk`` in every AXI test; ``test_axi_unit``:
       ``test_core_reset_fetch``, ``test_read_overlap``;
       ``test_reset_crossings``: ``test_rst_at_view_fetch``
   * - D30
     - Review of the mended port: to let the first W beat come with its
       address, WREADY followed AWVALID through logic, a path from an input
       to an output that AXI does not allow.
     - medium
     - WREADY is made of flops only. While no burst is open and the port
       can take an address, an empty W register takes a beat before or with
       its address, and the beat waits there for it, so the gap between
       PKT_IN bursts stays at two cycles.
     - ``fr_axi_chk``: ``a_w_in_burst``, ``cov_w_before_address``;
       ``test_axi_packets``: ``test_axi_packets_efficiency``
   * - D31
     - Review of the update bus without a data register: the data of an
       update now comes straight from the TAP crossing or the image, so a
       later TAP update, or an image write by the next burst or by a master
       that restarts after an ``axi_rst_n`` alone without waiting for B,
       changes it while a unit may still decode the update. The unit test of
       the port sent TAP updates 2 to 20 cycles apart, and then a second TAP
       update replaced the first one's data inside its window.
     - medium
     - The specification bounds the decode to UPD_GAP cycles from the pulse.
       Every unit takes what it needs by the cycle after the pulse. The
       image can change no sooner than the sixth edge after the pulse, and
       the crossing delivers at most one update every 6 TCK cycles (about
       64 ``clk`` cycles), which the unit test now keeps.
     - ``fr_axi_chk``: ``a_upd_data_held``, ``a_upd_image_held``,
       ``a_tap_pace``, ``a_tap_data_with_valid``, ``a_upd_from_tap``,
       ``a_upd_from_update``; ``test_axi_update_hold``;
       ``test_axi_unit``: ``test_tap_merge``
   * - D32
     - Review of the W register's move off its clock gate: the PKT_OUT words
       keep their 32 gates, and the clock tree brings the ungated flops to
       the gated flops' latency, so the write data and the AW and AR fields
       that load from the ports would still miss hold, and ``make pnr`` of
       ``fr_axi`` would still stop at clock tree synthesis.
     - medium
     - The update bus no longer copies its data (D31), which removes the 114
       flops that took the TAP update data, the largest share of the hold
       repair. The W register still loads on ``clk``, which takes the gate's
       own delay off the write data's flops.
     - ``make pnr`` (``fr_axi``)
   * - D33
     - Review of the same changes: the ``fr_lbist`` interface table still
       said that the crossing holds the LBIST update data until the next
       update, and the area text spoke of a registered update bus, so a unit
       could be changed to decode past the window and still match the
       documents.
     - low
     - Both are corrected, and the figures are those of this revision.
     - ``make synth``

Review of the later architecture changes
----------------------------------------

Three changes went through the same kind of review, by a reviewer who had only
the requirements and the plan: the head computing the ring geometry and the
node's slot engine, the compare origin derived at compare time, and the BIRA
reference that acts one record late. Rows C24 to C28 come from the same kind
of review of the head's hunt rules that fixed C17 and C22 and of the capture
segment's shadow-register rule that fixed C19.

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
     - The repair layout and the fuse record carry a bad bit per spare row
       (44-bit repair, 70-bit record). The BIRA engine reads them at step
       start and never gives a bad spare row a row again, and the new repair
       keeps every bad bit. The collar's repair register does not carry them.
     - ``test_mem_top``: ``test_bad_spare_rows_three_passes`` (the case
       above over three passes with PROGRAM and reload); ``test_bira_unit``:
       the directed cases named "bad spare row"
   * - C3
     - A PATTERN commit is waiting to reach the pattern count when a CONFIG
       comes. If the waiting commit survived, the first fail after the
       CONFIG would report pattern 1 instead of 0.
     - medium
     - The plan states that a committed CONFIG drops the waiting commits,
       which the node does.
     - ``test_scan_basic``: ``test_restart_behind_commit`` (a CONFIG or
       CLEAR directly behind a committed compare PATTERN)
   * - C4
     - I above 8, the last slot ends in the last payload word and the next
       PATTERN header follows the trailer at once. If the ring reset at the
       header met the second step of that slot, either the last shift's
       stimulus or the next pattern's seed would be wrong.
     - medium
     - The specification now says the first step of a pattern starts from
       zero after every step of the slots before it. The node clears the
       ring one cycle after the header, a cycle after the last possible step.
     - ``test_scan_basic``: ``test_two_step_last_slot`` (a 16-bit last slot
       ending in the last payload word with the next header directly behind
       the trailer)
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
   * - C9
     - A source reset cuts a request that the destination has already
       sampled, and the source, whose acknowledge synchronizer now reads low,
       takes the next update at once. The destination then delivers that
       update twice, or copies the hold register while it is being loaded.
       After a destination reset, a request raised in its first two edges is
       acknowledged and never delivered. Found by the ``fr_hs`` reset proof.
     - high
     - Each half of ``fr_hs`` is reset by its own domain and sees the other's
       reset through a synchronizer on its own clock (D13). Request and
       acknowledge reset to 1, so a request from before a destination reset
       is never taken again, and a source in front of a slower destination
       waits for the acknowledge after its own reset. The specification
       states the crossing rules and the loss windows.
     - ``make formal``: ``fr_hs.resets`` and ``fr_hs.cover``; ``fr_hs_chk``
       in every test; ``test_tap_unit``: ``rst_n`` during an update
   * - C10
     - PROGRAM and RELOAD in one write. Repair-done stays high while the pass
       is programmed, so a START is accepted, and the reload that follows the
       pass clears the image and shifts the repair chain in the middle of a
       step. Found by the ``fr_fuse`` chain proof.
     - high
     - An accepted write with RELOAD drops repair-done in the next cycle, also
       behind a PROGRAM, until the reload has shifted the chain, so a START is
       refused for the whole sequence. The specification states it under
       Programming.
     - ``make formal``: ``fr_fuse.chain_program_reload``; ``fr_fuse_chk``
       (``a_run_with_repair``, ``a_reload_drops_done``) in every test
   * - C11
     - PROGRAM alone with memories 1, 2 and 5 changed and 55 of the 58 slots
       used, so the pass fits exactly. A START follows at once, and while
       the record of memory 1 is burned a step end makes memory 6 REPAIRED
       and sets its changed bit. The plan does not say whether the pass takes
       a record for memory 6. If it does, the fit check made at the write is
       stale and the fourth record goes to slot 58, past bit 4,095, where a
       7-bit word address can only wrap into slot 0 of a one-time array.
     - high
     - The plan now says that a pass takes the memories whose changed bit is
       set when PROGRAM is accepted, that the fit check counts exactly those,
       and what a result in the cycle of a record build does. The fuse
       controller already took a snapshot of the changed bits at the write.
     - ``test_mem_top``: ``test_program_fills_during_run`` (PROGRAM alone
       with the array one pass from full, a START during the pass, step ends
       that change memories above and below the pass position)
   * - C12
     - A test polls SNAPSHOT while ``rst_n`` is held low for 200 TCK cycles
       in the middle of an MBIST run. The crossing takes no snapshot while
       either reset is asserted, and the ``clk`` reset also clears the TCK
       half, so every read during the reset, and up to the fifth TCK edge
       after it, shows either the view from before the reset (MBIST_BUSY 1,
       REPAIR_DONE 1, CLK_RESET_SEEN 0) or a cleared copy (CLK_RESET_SEEN 0
       and every capture field 0). The specification says a ``clk`` side
       change is seen within 9 TCK cycles and that write fields read back
       their current values, and does not say which view the snapshot holds.
       With TCK stopped through the reset, the stale view is also the first
       thing read after TCK restarts.
     - medium
     - A ``clk`` reset also clears the TCK side's view: from the first TCK
       edge after ``rst_n`` falls until the first snapshot after the reset
       lands, Capture-DR reads the reset state of the ``clk`` side, and that
       snapshot is seen at most 9 TCK cycles after ``rst_n`` rises (TAP and
       segment network). ``fr_tap`` selects a reset view under a flag that a
       TCK reset synchronizer of ``rst_n`` clears.
     - ``test_review_corners``: ``test_status_read_during_clk_reset`` (TCK
       running and stopped); ``fr_tap_chk`` (``reset_view_until_snapshot``,
       ``live_view_after_snapshot``, ``first_snapshot_in_time``) in every test
   * - C13
     - One Update-DR opens the capture, MBIST and fuse segments. The capture
       update is taken and ``trst_n`` falls before the MBIST and fuse updates
       leave the queue. The ``trst_n`` row covers only the update in flight,
       so whether the two queued updates are dropped with the TCK side or
       cross after ``trst_n`` rises, as queued updates do after a ``clk``
       reset, is not given. The INS_WRITE and the new PULSE may or may not
       take effect, and UPD_COUNT may end anywhere from 0 to 3 higher.
     - low
     - Updates still queued when ``trst_n`` falls are dropped with the TCK
       side, and the update in flight is delivered whole or lost, so a scan
       can take effect in part, lowest segment indexes first, and UPD_COUNT
       tells how many crossed (Clocks and resets, TAP and segment network).
       The RTL already worked this way.
     - ``test_review_corners``: ``test_trst_drops_queued_updates``
       (``trst_n`` swept from 3 to 420 ns after the Update-DR)
   * - C14
     - Domains 0 and 1 take part. Domain 0 acknowledges at cycle 1 + S + A
       and domain 1 never does, so it is marked dead at cycle 202 with S, W
       and p of 1 and TIMEOUT and RELEASE of 100. The window counts from the
       synchronized acknowledge of the last domain, which puts ``scan_en``
       high either in the cycle of the dead marking (domain 0's window ran
       out long before) or W cycles after it. With DOMAIN_EN zero, or every
       domain dead, no acknowledge exists to count from. The earlier wording
       (window once every requested domain has finished) fixed one cycle.
     - low
     - The window starts in the cycle in which the last requested domain
       shows its synchronized acknowledge or first reads dead, so a domain
       that never acknowledges counts as A = TIMEOUT + RELEASE (``scan_en``
       at cycle 205 here). With no domain requested it starts in cycle 1 + S.
       The Capture section gives both. The RTL already worked this way.
     - ``fr_cap_chk`` (``scan_en_at_window_end``) in every test;
       ``test_scan_capture_edges``: ``test_late_ack_after_dead``;
       ``test_review_corners``: ``test_capture_window_without_domains``
       (DOMAIN_EN zero, one domain dead, every enabled domain dead)
   * - C15
     - Domain 1 is dead with its request still high (no acknowledge within
       TIMEOUT and RELEASE). A capture-segment update that sets its PULSES
       from 0 to 3 waits only until every domain has finished or is dead, so
       it applies at the next quiet boundary while ``cap_req[1]`` is high.
       The port rule keeps ``cap_pulses`` stable while the request is high,
       and the plan does not say that ``cap_pulses`` is held from the request
       rather than taken from the field. A controller that accepts the
       request late would then give four pulses instead of one.
     - low
     - ``cap_pulses`` is loaded from PULSES as the request rises and held
       until the next request, as the RTL already did. The Capture section
       says so, and that the update reaches ``cap_pulses`` with the next
       request after a CLEAR.
     - ``fr_cap_chk`` (``pulses_stable``, ``pulses_from_field``,
       ``pulses_only_at_request``) in every test; ``test_review_corners``:
       ``test_pulses_held_for_dead_request``
   * - C16
     - A host-segment CLEAR_COUNTERS arrives after a release while domain 2's
       acknowledge is still falling. The Capture section applies a host
       update once the ring is empty and no capture runs, and makes only a
       capture-segment update wait for the handshakes, while the table of
       requests that meet makes both wait until no handshake runs. The cycle
       in which the pads are taken again differs by up to RELEASE cycles
       between the two.
     - low
     - The table now matches the Capture section and the RTL. A host update
       waits for an empty ring and no capture, and a capture update also
       waits until every domain has finished its handshake or is dead.
     - ``test_review_corners``: ``test_host_update_during_ack_fall`` (a host
       update applied while domain 2's acknowledge is high, and with a
       capture update in the same scan the pads wait for it to fall)
   * - C17
     - A PATTERN header loses one bit of its length field, so the head drops
       it, goes unconfigured and hunts through the payload. Its third payload
       word happens to read as a MASK header of 40 words with a good CRC-8
       (any 32-bit value is a legal payload word). An unconfigured head skips
       that MASK by its header length, which it does not check, so the skip
       runs over the rest of the PATTERN, the CONFIG that the tester sends to
       recover and the packets behind it, and none of them comes back. About
       one random word in 6,500 reads as a MASK, PATTERN or FLUSH header with
       legal flags. With 16 nodes of 8 bits and 262 frames (1,050-word
       PATTERNs) the model loses the recovery CONFIG after 61 of 400 lost
       PATTERN headers, and one skip can take 65,536 words. A ``clk`` reset
       in the middle of a packet, with the pads still sending, starts the same
       hunt, and a host update that waits for the skip to end waits until
       enough words have come.
     - high
     - While unconfigured, a MASK, PATTERN or FLUSH header that a hunt finds
       is counted and dropped as one word, and the hunt goes on, so no
       unchecked length is skipped. The pads count such a header as one word
       too, so it holds no update (Errors, commit and recovery; TCK updates
       of the host and capture segments).
     - ``test_design_review``: ``test_hunt_meets_mask_alias``,
       ``test_update_during_hunt_meets_alias``; ``test_scan_stress``:
       ``test_scan_stress_alias`` and the alias faults of the random seeds
   * - C18
     - A PATTERN header loses one bit and the hunt meets a payload word that
       reads as a STATUS header of 3,000 words with a good CRC-8. The head
       drops it for its length and hunts on, and the CONFIG behind it
       recovers the head. The pads find boundaries from header lengths, so
       they count a packet of 3,002 words from that word. Once the tester has
       sent its packets whole and stopped, a host or capture update waits
       for words that never come and PENDING stays 1. While the stream runs
       the update is applied up to 3,000 words late, inside packets that the
       tester counts as later ones. A CONFIG or CLEAR word, or any wrong
       length found by a hunt after a length error, does the same. The table
       of requests that meet applies the update at once, since no packet is
       in flight. The design, whose pad framing follows the pad headers
       alone, keeps PENDING at 1.
     - medium
     - The pads frame a CONFIG, STATUS or CLEAR header of the wrong length as
       a one-word packet, as the head does, because those lengths are fixed
       (TCK updates of the host and capture segments), and the pad framing is
       set again to each packet the head takes by its length. An aliased
       MASK, PATTERN or FLUSH header met during a hunt counts as one word
       since the fix of C17.
     - ``test_design_review``: ``test_update_after_status_alias``
   * - C19
     - SETTLE is 1 and a capture update that sets it to 3 waits behind a
       packet. A second update writes SETTLE back to 1. The table of requests
       that meet says the later replaces the earlier, so SETTLE stays 1. The
       section on TCK updates ignores an update that leaves every field at
       its current value and keeps the pending one, so SETTLE becomes 3. The
       two rules meet whenever a later update restores the values in effect,
       and the tester then has no way to withdraw a pending change. The
       design applies 3.
     - low
     - The capture segment works as a shadow register. Its fields read back
       the values last written, an update equal to them with no action bit is
       ignored, and any other update replaces the pending one, so writing back
       the values in effect withdraws a pending change while a read-back scan
       stays harmless (TCK updates of the host and capture segments).
     - ``test_design_review``: ``test_second_capture_update_restores_field``;
       ``test_scan_capture_edges``: ``test_update_withdrawn``; ``fr_cap_chk``
       read-back assertions
   * - C20
     - A fresh memory at least 6 bits wide gets records for row 0 (column
       3), row 2 (columns 2 and 4), row 3 (columns 0 and 3) and row 6
       (columns 0 and 5), the last in the ``mb_step_end`` cycle. Its round,
       one cycle after the step end, decides nothing. The rounds with no
       record then give column 0 by the overflow rule (cycle 2), spare row 0
       to row 2 (cycle 3), column 3 (cycle 4) and spare row 1 to row 6 (cycle
       5), and the round that decides nothing comes in cycle 6, while the
       BIRA section puts the last round at most 5 cycles after the step end.
       The bound of 38 cycles on ``br_done`` still holds, because a fifth
       round with no record comes only when all four spares went in the
       rounds before it, and the final allocation then takes one cycle.
       Of 100,000 random record sequences on an 8-row memory, 259 need the
       fifth round. No sequence of 300,000 (default and no-row builds, with
       old skips, spare rows, bad bits and spare hits) gave an optimistic
       result against the exhaustive allocator.
     - low
     - The BIRA section now puts that round at most 6 cycles after the step
       end when the rounds before it gave out all four spares, and bounds
       ``br_done`` at 39 cycles (6 plus 30 plus 3) instead of 38. A
       registered start of the final allocation, added later for timing,
       makes the bound 40 cycles.
     - ``test_bira_unit``: ``test_bira_directed``, case "four spares decided
       after the end cycle" in every group, status and repair equal to the
       model and ``br_done`` within the specified 64 cycles
   * - C21
     - Two STATUS packets with bad CRC-16s are offered back to back after an
       idle gap, and a drop-counter clear crosses to ``clk`` so that it meets
       the first header. The table of requests that meet takes a packet whose
       header the pads give in the cycle an update arrives whole before the
       update, so the clear finds at most one drop after it, or two if the
       header was held. The design takes the first header, holds the pads
       for one cycle, applies the clear inside the packet and then takes the
       rest, and both drops count after the clear. A capture update or
       FORCE_UNCONFIGURED would be applied the same way between a PATTERN
       header and its payload. Delays one to four cycles earlier pause the
       pads after the first trailer for 9 cycles, as specified.
     - medium
     - Quiet needs the pads held as well as both framings at a boundary, so
       a header taken as the update arrives is framed first, and a header
       taken at a boundary is checked straight off the pads so that its
       packet follows without a pause.
     - ``test_design_review``: ``test_update_meets_back_to_back_pair``;
       ``fr_host_chk`` (``a_quiet_pad_boundary``, no word taken while quiet)
   * - C22
     - A stray STATUS with flags set (a format error) starts a hunt, which
       does not enter resync. The next PATTERN's header has a bad CRC-8, so
       the hunt passes over it as one more word and neither counts it nor
       makes the head unconfigured. The PATTERN after it is taken as the
       next one and commits, and in compare mode a good core records a false
       fail. Found by the random scan stress, where the model and the design
       agree with each other.
     - high
     - A hunt that passes over a word with a bad CRC-8 counts one header CRC
       drop and makes the head unconfigured and enter resync, because the
       word can be a lost header, so the tester's recovery starts with CONFIG
       (Errors, commit and recovery).
     - ``test_scan_errors``: ``test_lost_header_behind_each_hunt_start``,
       ``test_one_header_crc_drop_per_hunt``,
       ``test_hunt_finds_header_at_once``; ``test_scan_stress``:
       ``test_scan_stress_hunt``
   * - C23
     - A compare set with C below the chain length loses PATTERN ``n + 1``
       and is recovered as specified. The re-sent ``n - 1`` shifts only C
       cells of each chain, so the others keep what the lost sequence left,
       and the compares of ``n`` and ``n + 1`` report false fails.
     - low
     - The recovery paragraph of Errors, commit and recovery now states that
       it rebuilds the chains only when every compare node shifts at least
       its chain length per pattern.
     - ``test_scan_stress`` keeps C of 16 or more on compare nodes
   * - C24
     - A 62-word PATTERN streams on 16 nodes and ``rst_n`` falls after its
       header and two payload words, while the pads go on sending. The head
       leaves reset unconfigured at a boundary, so the first word after the
       reset is taken as a header. It is payload that reads as a MASK of 200
       words with a good CRC-8, and an unconfigured head skips it by that
       unchecked length, over the rest of the PATTERN and the recovery
       CONFIG. A host or capture update that crosses after the reset waits
       for those words too.
     - medium
     - The head leaves reset hunting, with the hunt's header CRC drop taken as
       counted, so the alias is dropped as one word (Errors, commit and
       recovery).
     - ``test_design_review``: ``test_clk_reset_alias_first_then_update``,
       ``test_clk_reset_mid_packet_alias``; ``test_scan_model``:
       ``test_reset_leaves_head_hunting``
   * - C25
     - PATTERN ``n`` commits with its last D responses pending. A STATUS sent
       before ``n + 1`` has a bit error and returns without COMMIT, and the
       specification made every trailer without COMMIT discard pending
       responses, while a STATUS CRC-16 failure enters no resync. The first D
       slots of ``n + 1`` then return zeros and run no compare, so a defect
       seen only in those shifts passes and nothing tells the tester to
       repeat them.
     - high
     - Only a MASK, PATTERN or FLUSH trailer without COMMIT discards pending
       responses. A STATUS or CLEAR without COMMIT changes nothing in the
       nodes, because it carries no slots.
     - ``test_design_review``: ``test_failed_status_or_clear_keeps_pending``;
       ``test_node_unit``: ``test_node_pending_over_failed_status``;
       ``fr_node_chk`` (``a_status_abort_keeps_pending``,
       ``a_abort_drops_pending``)
   * - C26
     - A PATTERN header with a good CRC-8 claims 1,000 words more than the
       packet has, and a capture update arrives during it. The pads count the
       claimed length. The head drops it, and its hunt through the payload
       makes the head unconfigured, so the later PATTERNs are dropped as one
       word each and the head takes no header by length. The update waits
       until the pads have taken the claimed words, where before the change
       it was applied after the next PATTERN.
     - low
     - Stated in TCK updates of the host and capture segments: the update
       waits for the claimed length or for the tester's recovery CONFIG,
       which an unconfigured head needs in any case.
     - ``test_design_review``: ``test_update_waits_for_claimed_length``
   * - C27
     - In resync a stray FLUSH header of the wrong length is followed by
       PATTERN ``n + 1``, which the hunt finds. The sentence on resync came
       after the new rule for headers that a hunt finds while unconfigured,
       so it read both as "skip by the checked length" and as "drop as one
       word", which differ in counters, in the UNCONFIGURED bit and in the
       recovery.
     - low
     - In resync a MASK, FLUSH or non-discard PATTERN whose length checks is
       skipped by that length whether or not a hunt found it.
     - ``test_design_review``: ``test_resync_skips_found_pattern_by_length``;
       ``test_scan_model``: ``test_resync_skips_hunt_found_header_by_length``
   * - C28
     - SETTLE is 1, an update that sets 3 waits, and a second update writes 1.
       The first text of the shadow-register rule defined PENDING as "the
       fields read back are not yet in effect", which gives 0 once SETTLE
       reads 1 again, while the update still waits to be applied. It also said
       SETTLE reads 1 "at once", although a Capture-DR sees the change only
       after the crossing, and the segment network section still said write
       fields read back their current values.
     - low
     - PENDING means that an update is waiting to be applied, the read-back
       changes once the update has crossed, and the segment network section
       points to the capture segment's rule.
     - ``test_scan_capture_edges``: ``test_update_withdrawn``;
       ``test_tap_stress`` (capture read-back in its register model)

Core wrapper review
-------------------

The core wrapper went through the same kind of review, by a reviewer who read
the requirements and the whole plan and worked cases through its section.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - Wrapper cells on ``clk`` capture on the enable of a clock controller
       in another domain. A 1 GHz single pulse is missed by ``clk`` in about
       half the runs, and an edge near a transition can go metastable, so the
       output cells unload differently from run to run.
     - high
     - Wrapper cells are scan cells of the core. They take exactly the clock,
       shift strobe and capture enable of the core's own chains, so no
       crossing is added.
     - ``test_wrap_top``: ``test_inward_functional_neighbour``, output cells
       compared every pattern; ``fr_wrap_chk`` (``a_cell_update``)
   * - W2
     - Inward test of core A with core B running functionally. The global
       scan enable is high for every shift, so B's flops load scan data and
       B's state is scrambled in the first pattern.
     - medium
     - ``fr_top`` drives ``core_se`` per core, the global scan enable gated by
       the node being enabled. A functionally running core sits in a domain
       that the capture sequence does not pulse.
     - ``test_wrap_top``: ``test_inward_functional_neighbour``, B's state
       checked after the test; ``fr_node_chk`` (``a_se_follows_config``)
   * - W3
     - A CONFIG that changes only the mode, sent right behind a capture
       PATTERN, is forwarded during the capture and switches the mode inside
       it, so the next pattern unloads a response that the model computed
       under the other mode.
     - medium
     - The head forwards an accepted CONFIG only while no capture is armed or
       running. It waits after the checks, so drops, counters and pad framing
       are unchanged.
     - ``test_wrap_top``: ``test_mode_changes``; ``fr_host_chk``
       (``a_config_after_capture``), ``fr_wrap_mode_chk``
       (``a_config_capture_idle``, ``a_mode_stable_in_capture``)
   * - W4
     - ``rst_n`` alone during an inward test of A returns A's mode to
       FUNCTIONAL, so A's outputs drive the fabric with its half-shifted
       state.
     - low
     - No fix. Reset returns every wrapper to FUNCTIONAL as in IEEE 1500
       practice, and leaving a test mode by CONFIG does the same, so the
       specification states that the SoC resets a tested core before its
       outputs are used.
     - ``test_wrap_top``: ``test_reset_mid_pattern``; ``fr_node_chk``
       (``a_mode_reset``)

Logic BIST review
-----------------

Logic BIST was reviewed the same way, by a reviewer who read the
requirements and the whole plan and worked cases through its section.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - START reaches ``clk`` while a CONFIG streams on the pads. Its
       conditions are checked against the old configuration, the CONFIG then
       fails its CRC and leaves the head unconfigured, every generated
       PATTERN and FLUSH is skipped, and the run waits for a FLUSH trailer
       that never comes, with ``in_ready`` low and host updates deferred, so
       only ``rst_n`` recovers. An accepted CONFIG that sets compare mode, or
       lengths taken when START arrives, fail the same way.
     - high
     - The start is decided, and the lengths taken, at the quiet point, on
       the configuration in effect after the packet in flight and every
       pending host or capture update. ABORT ends a run after the packet
       being sent.
     - ``test_lbist_control``: ``test_start_during_config``,
       ``test_start_meets_config_header``,
       ``test_start_with_force_unconfigured``, ``test_abort``;
       ``fr_host_chk`` (pads closed and no drop during a run)
   * - L2
     - A capture PATTERN streams, the tester writes PULSES = 3 and then
       START. The capture update waits for every handshake to finish, but the
       ring is empty and no capture runs one cycle earlier, so the run is
       granted first and all its captures use the old pulse count.
     - high
     - Every pending host and capture update is applied at the quiet point
       before the start is decided, and the quiet point includes the capture
       update's handshake condition (``cap_hs_idle``).
     - ``test_lbist_control``: ``test_capture_update_before_start``, late
       acknowledges and the model's signature under the new settings
   * - L3
     - 16-bit chains with C = 8. The first pattern loads only 8 cells, the
       rest keep what the last tester pattern left, and the signature of one
       seed changes with the earlier traffic.
     - medium
     - The specification requires every enabled node's C to cover its longest
       chain, wrapper segment included, for a defined signature.
     - ``test_lbist_run``: ``test_lbist_history``, two runs of one seed after
       different traffic give one signature
   * - L4
     - After power-up the head is unconfigured and no MASK has blocked the X
       chains, so a START from the TAP is always refused, and a run with no
       tester cannot hold before the functional port exists.
     - medium
     - Scope restated: a run needs a CONFIG and then a MASK after every
       ``rst_n``. The specification states it, and a START with the head
       unconfigured is refused at the decision.
     - ``test_lbist_control``: ``test_start_after_reset``
   * - L5
     - PRPG, seed, MISR, expected signature, counters, the write-back compare
       and CRC-16 and CRC-8 generators come to about 1,270 to 1,530 cells
       against 1,500.
     - low
     - The head takes the header check and the CRC-16 of generated packets as
       good, so ``fr_lbist`` builds no CRC.
     - ``make synth`` of ``fr_lbist``

AXI access review
-----------------

AXI access was reviewed the same way, by a reviewer who read the requirements
and the whole plan and worked cases through its section.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - A 256-beat PKT_IN burst finishes a PATTERN with its first 100 beats and
       a SOURCE change to the pads takes effect at that boundary. Sixteen
       beats wait in the queue, the rest are refused and the burst gets one
       SLVERR. Software cannot tell what was used, so a resend applies a
       committed PATTERN twice behind 16 stale words, and no resend loses 156
       words.
     - high
     - A PKT_IN burst is checked whole at its address handshake. A cut inside
       an accepted burst (a logic BIST grant, SOURCE leaving the queue, a
       beat with partial strobes) empties the queue and drops the rest of the
       burst with SLVERR, and IN_TAKEN counts the words the head took, so
       software resends from exactly there.
     - ``test_axi_packets``: ``test_cut_lbist``, ``test_cut_lbist_tap``,
       ``test_cut_strobe``, ``test_source_to_pads``, with the resend from
       IN_TAKEN and the returns compared with the model; ``test_axi_unit``:
       ``test_pkt_in_cut``
   * - A2
     - Software writes MBIST START by UPDATE and the write response comes a
       cycle after the pulse. The next read lands before the unit has decoded
       the update and shows the old DONE and no FAIL, so a retest that never
       ran reads as passed.
     - high
     - The UPDATE response comes UPD_GAP cycles after the pulse, and every
       unit shows an update's effect within UPD_GAP cycles of its pulse.
     - ``test_axi_updates``: ``test_read_in_response_cycle`` (every segment,
       the read's address handshake in the cycle of the B handshake) and
       ``test_back_to_back_updates``; ``test_upd_units``; the update-timing
       assertions of ``fr_mbist_chk``, ``fr_fuse_chk``, ``fr_cap_chk``,
       ``fr_lbist_chk`` and ``fr_cover_chk``
   * - A3
     - The tester writes SOURCE = 1 and then polls with a read-back scan that
       captured SOURCE = 0. The switch applies during the scan, the
       write-back is now a change, it switches the source back, and
       software's words are discarded.
     - medium
     - SOURCE and KEEP are shadow fields like the capture settings: they read
       the last value written and a write-back of it is ignored. The values
       in effect are in read-only host bits and in STATUS.
     - ``test_axi_updates``: ``test_host_readback_while_source_pending`` (a
       TAP read-back scan and an AXI read-modify-write while the change is
       pending)
   * - A4
     - ``rst_n`` alone while a DMA burst waits on WREADY. The burst never gets
       a response, and the master matches the next response on that ID to the
       old burst, so the bus hangs.
     - medium
     - The port's handshake state is on its own ``axi_rst_n``. From the
       second ``clk`` edge after ``rst_n`` falls (D11) no address is accepted
       and a burst in flight finishes with SLVERR before the readies go low.
     - ``test_axi_access``: ``test_rst_mid_burst`` (read, write and UPDATE
       bursts, then an access on the same ID), ``test_axi_rst``,
       ``test_first_access_after_rst``; ``fr_axi_chk``
   * - A5
     - KEEP on, software writes CONFIG and MASK, then START, and polls before
       it reads PKT_OUT. PKT_OUT fills, the credit stops the head in the
       middle of the MASK, and START (and any host or capture update) stays
       PENDING for ever.
     - medium
     - A software rule in the specification: with KEEP on, read PKT_OUT until
       every packet sent has returned before waiting on any PENDING or DONE.
       CREDIT_WAIT shows that the credit holds the head.
     - ``test_axi_packets``: ``test_keep_start`` (CREDIT_WAIT seen, PENDING
       held, the run granted once PKT_OUT is read and its signature from the
       model)
