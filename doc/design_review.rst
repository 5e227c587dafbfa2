====================
Design Review Record
====================

1 Scope
=======

The architecture plan of the block was reviewed before design work began, by
reviewers who had only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. A second reading of the plan
added six further cases. The plan and the specification were changed for each
finding, and this record keeps the result.

2 Findings
==========

The findings are listed below with their severity, the fix, and the test or run
that covers each. "Not built" means that the unit concerned has no RTL yet, so
the rule stands in the specification and the case in the test plan. Findings
DR-13 to DR-18 come from the second reading, and DR-19 onwards were found in the
built block.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A SCAN checked at ingress against tables that an earlier CH-SELECT will
       change, so a correct SCAN is rejected.
     - high
     - Ingress checks only framing, field ranges and the packet's own length.
       The executor checks FRAMES against the layout in force at execution.
     - cmd unit test (CH-SELECT and SCAN pairs that change the channel
       count, a SCAN that fits only the interleave of a register write
       granted while it waits), top-level interleave_examples and
       interleave_regs (SCAN register set through the pin TAP). A bridge
       write of I and R followed at once by SCANs is not run at the top
       level.
   * - DR-2
     - A CH-SELECT applied while an earlier SCAN waits on its capture, so a
       channel gets the wrong shift count and SCANR the wrong map.
     - high
     - Table, mode and register changes wait until every earlier SCAN has left
       the engine and the collector.
     - scan_dist and scan unit tests (interleave examples back to back with
       C and U), top-level interleave_examples.
   * - DR-3
     - Records written slower than packets arrive, and a rollback that broke the
       record after a failed one.
     - high
     - Records packed at column granularity, a banked buffer with spare write
       bandwidth, failed records reclaimed by verdict.
     - rx_buffer unit test (32 CH-SELECTs, 1,000 SCANs of 1,024 frames with
       the level checked, minimum-size records with the reader stalled),
       top-level back_to_back.
   * - DR-4
     - XOFF headroom without the chain and the lane skew, so the buffer
       overflowed in a three-device ring.
     - high
     - XOFF below 16 KiB plus a loop allowance of 330 words.
     - top-level xoff_level_single and xoff_level_ring in x1, and
       xoff_level_ring in x4 with 64 blocks of skew on every link (no
       overflow, peak 359 words from the XOFF level). Each device is
       targeted in turn with its engine held busy by a long one-channel
       SCAN, and OVERFLOWS is read through the pin TAP.
   * - DR-5
     - Responses of a deselected device delayed behind the next target's
       traffic and read as that target's.
     - high
     - TARGET rule for the ATE. A deselected device with responses pending
       holds XOFF and starts a response only with room in the forward FIFO.
     - tx unit test (deselected device with responses pending), top-level
       target_rule_broken.
   * - DR-6
     - No TX slot for a device's own link words, so the forward backlog grew
       without bound.
     - high
     - Own link words only in the slots of received link words, and an ATE
       IDLE rate that covers three hops.
     - tx unit test (line-rate forwarding soaks), top-level forward_latency
       with about 3,000 words a phase. The million-word soak is not run.
   * - DR-7
     - An own response paused by a received XOFF, so forwarded responses
       overflowed the forward FIFO.
     - high
     - A started response runs to its end. XOFF stops only new ones.
     - tx unit test (XOFF during a 1,024-frame response), top-level
       xoff_mid_packet.
   * - DR-8
     - RAW switched at execution time while the ATE already sent its raw
       pattern.
     - high
     - The ATE sends IDLE until RAWR. COUNT counts from the switch, and a BOND
       set is needed after exit.
     - Built in the default build. raw_loop unit test (COUNT 1, 1,000 and 0
       ended by CLEAR and by a TAP reset, x1 and x4), the cmd unit test and
       the top-level raw_count, raw_clear and raw_trst, alone and in the ring.
   * - DR-9
     - A capture whose functional clock stopped mid-train, leaving the tile
       clock on the functional side.
     - high
     - Timeout abandons the SCAN, enters error hold and returns the clock
       without a functional edge. Late acknowledges are discarded by tag.
     - capture unit test (stopped functional clock before a request and
       mid-train, late acknowledge discarded, functional reset mid-train),
       scan_dist unit test (abandon of one tile's SCAN with no shift, update
       or job), cmd unit test (no SCANR and error hold on an abandon),
       top-level capture_timeout on both builds, capture_stopped_clock,
       capture_func_reset and status_timeout.
   * - DR-10
     - A pin TAP read straight after a write returned the old value.
     - medium
     - A TCK-side mirror of every writable register and a bounded snapshot age.
       Pin writes and copies of the master cross in queues, so neither waits
       for the handshake of an earlier one.
     - tap unit test (every register read straight after its write, core
       writes with TCK stopped, after a core reset or during ``trst_n`` read
       by the earliest DR scan that may see them, four pin writes reaching the
       core with TCK stopped), top-level reg_pin, reg_bridge,
       write_tck_stopped and reg_same_cycle, and the OpenOCD walk at 50 MHz
       TCK.
   * - DR-11
     - Capture and update gaps that exceeded the duty budget.
     - medium
     - The scan enable change starts under the last shift, and update overlaps
       the next capture.
     - scan_dist unit test, which measures 89.04% with a capture controller
       train in every 64-shift SCAN, and top-level scan_duty and
       scan_duty_csu, which report the duty with C, S and U in every SCAN
       (87.13% and 86.49%). The executor releases the records behind a
       capturing SCAN once every tile has acknowledged, and the cmd unit test
       checks that order.
   * - DR-12
     - A TAP reset that returned LINK to x1 and took the link down.
     - high
     - LINK and the link state are reset by the core reset only.
     - tap unit test (RESET TRST returns the test registers but not LINK),
       top-level tap_trst and bridge_reset_tms in x1. The same resets during
       bonded x4 traffic are not run.
   * - DR-13
     - Back-to-back SCANs of six frames each filled two buffer words per
       eleven link columns, so the buffer overflowed although the ATE obeyed
       XOFF.
     - high
     - Records are packed back to back at column granularity, and the reader
       takes each length from the record header.
     - rx_buffer unit test (six-frame SCANs with the level checked against
       the link columns), top-level back_to_back (150 six-frame SCANs
       behind a stalled engine).
   * - DR-14
     - A deselected device held XOFF for a pending response that could start
       only at the end of a forwarded packet, which XOFF stopped.
     - high
     - The XOFF hold is released while a forwarded packet is open and the
       forward FIFO has drained. The response goes first at the packet end.
     - Ring message model with the rule broken (make model), tx unit test
       (hold released with a forwarded packet open), top-level
       target_rule_broken.
   * - DR-15
     - CLEAR ended error hold at ingress while records after the failure were
       still queued, so they executed.
     - high
     - A failed record and CLEAR leave markers in the record queue, and the
       executor holds between them.
     - cmd unit test (a bad SCAN between two good ones with CLEAR arriving
       during the first), top-level crc_last_frame.
   * - DR-16
     - A bit error in an IDLE block on one lane shifted that lane by a block
       for good.
     - high
     - Elastic buffers mark their insertions and deletions, and IDLE is removed
       as whole sets.
     - Built. The deskew unit test damages IDLE blocks on one lane of aligned
       x2 and x4 links and loses no word.
   * - DR-17
     - The data left at XON did not cover the ATE's reaction and the loop, so
       the scan clock stalled at 256 channels.
     - high
     - A prefetch FIFO of 16 KiB for committed records behind the RX buffer.
     - The prefetch FIFO is built in the RX buffer. The top-level
       scan_no_stall test shows no stall at 256 channels on four lanes.
   * - DR-18
     - A release synchronizer on ``trst_n`` made the TAP miss its first TCK
       edges.
     - medium
     - ``trst_n`` resets the TAP controller directly.
     - tap unit test and top-level tap_idcode (IDCODE read after trst_n
       rises with TMS 0, 1, 0, 0 and no TMS = 1 clocks before).
   * - DR-19
     - A RESET of type TRST reached the register file through the TAP reset
       synchronizers, so a SCAN right behind it ran with the old SCAN
       register.
     - high
     - The register file takes the RESET of type TRST in the core and applies
       it at the first grant from then on, and the executor holds every later
       record until that grant.
     - tap unit test (reset at a grant in the cycle of the request, and only
       once), cmd unit test (no record between a RESET of type TRST and its
       grant), top-level trst_packet_bonded.
   * - DR-20
     - In a three-device ring on four lanes every re-send of the flow state
       took an IDLE slot, and a device that ran faster than the one before it
       re-sent on its own beside the re-sends it passed on (47 flow words out
       for 39 in), so the IDLE rate fell at every later hop.
     - medium
     - A re-sent flow word takes the place of an IDLE set and counts as one.
       After passing on a received flow word a device waits 8,192 words before
       a re-send of its own, so only the first device of a chain re-sends.
     - top-level idle_rate seed 1 (x4 ring forwarding at full load, no
       re-send added behind the first device, at most 4,096 blocks between
       IDLE sets or re-sent flow words on every output). The case with 200 ppm
       deleted on every hop is DR-30.
   * - DR-21
     - The record of a TARGET naming another ID counted as pending work of
       the device that it deselected for about 16 cycles, so that device sent
       an XOFF and XON pair of its own.
     - low
     - Only records that owe a response count as pending. The TARGET that
       deselects the device is left out at its verdict, at the RX buffer
       output and in the executor's record queue.
     - top-level deselect_flow in both builds (no XOFF after four TARGETs to
       other IDs with nothing pending, an XOFF when a SCANR is still pending).
   * - DR-22
     - ``ppr_hstap`` carried no assertions, so an unknown or unframed transmit
       block, ``tdo_en`` outside the shift states or a channel clock pulse in
       core reset went unnoticed unless a test watched that port.
     - low
     - Concurrent assertions at the end of ``ppr_hstap`` for the port rules of
       sections 3.1, 7.3, 11.1 and 12.1 of the specification.
     - Every top-level test. A planted fault made each of the header,
       ``tdo_en``, channel clock and tile control checks fire (tap_idcode,
       one_lane_e2e and reset_core).
   * - DR-23
     - The pin TAP's snapshot hold is a TCK register that only a TAP reset
       clears. From a random start state with TCK stopped it stayed set, so
       the core never refreshed the STATUS and COMPARE snapshot and a bridge
       capture read FAIL 0 and FIRST_FAIL all ones after a failing broadcast
       compare.
     - high
     - The core takes the hold only once it has been seen low after the core
       reset. A concurrent assertion in ``ppr_regs`` checks that no hold from
       before the reset delays a refresh.
     - top-level random_traffic seed 4 from random start state 4. The
       assertion fired on the earlier design in the same run.
   * - DR-24
     - ``tdo_en`` is a falling-edge TCK flop that only the TAP reset clears.
       With ``trst_n`` low from power-up and TCK stopped it kept its start
       value, so the pad could drive during the TAP reset.
     - medium
     - ``tdo_en`` is the flop gated with the TAP reset, so it is low for the
       whole reset whatever the flop holds.
     - top-level one_lane_e2e seed 3 from random start state 3, by the
       assertion at the end of ``ppr_hstap`` that ``tdo_en`` is low in TAP
       reset.
   * - DR-25
     - Three reads whose index can pass the end of the array: the CH-SELECT
       entry of the executor (byte 6 + 2k of a 96-byte record with a 6-bit
       k), the head of the three-entry prefetch output FIFO (a 2-bit index)
       and the register select of the register file (five registers and a
       3-bit select). Simulation gives X there and the netlist any value, so
       the two can disagree, although no reachable state takes such an index.
     - low
     - The entries sit in a table of 32, one per group, the output FIFO has
       four slots of which three are used, and a register write or pin send
       happens only under the specification's check that the select names a
       writable register (any other select is BYPASS). The elaboration check
       refuses such reads from now on.
     - ``make elab``, which failed on the earlier RTL of both builds with ten
       such messages and passes now, and the cmd, cmd_lean, rx_buffer, tap,
       tap_bridge and tap_header unit tests.
   * - DR-26
     - The function that forms the sequencer head in the scan distribution
       read the group entries, the GROUP register and the broadcast entry from
       the module. The netlist follows a change of these at once, while a
       simulator evaluates the function only when its argument changes, so
       simulation could show stale tiles.
     - medium
     - Every value that the function reads is passed as an argument. The
       elaboration check refuses such reads from now on.
     - ``make elab`` as for DR-25, and the scan_dist and scan unit tests.
   * - DR-27
     - A deselected device cut a forwarded packet longer than 1,032 columns
       at its 1,033rd column and closed it with E and T, so the next device
       and the ATE lost the rest of it (sections 5.2 and 8.1).
     - high
     - The framer marks the 1,033rd column, fails the packet and counts one
       framing error, but leaves the packet open to its T. The command ingress
       ends the record of an acted-on packet at that mark with a failed
       verdict, so the cut stays for an acted-on packet while a forwarded
       one, and the forwarded copy of a TARGET, pass whole. The lean build
       discards such a packet whole and counts it once.
     - length_limit unit test (framer, ingress and forwarder of both builds,
       packets of 1,033 columns to four times the limit: forwarded whole and
       compared column by column, discarded whole and counted once in the
       lean build, one framing error, the acted-on record failed with one
       ERROR word), framer unit test (one framing error per packet, also when
       an S ends it), cmd and cmd_lean unit tests (forward marks up to the T,
       the ERROR word of an acted-on packet before its T), top-level
       forward_overlength. The unit tests failed on the earlier framer and
       ingress.
   * - DR-28
     - Every asynchronous reset pin was a false path in all steps, since the
       reset nets have no buffer tree before placement. A synchronizer output
       whose tree ends too late or too early for a register's clock edge then
       went untimed, so registers of one domain could leave reset in
       different cycles.
     - medium
     - The layout takes the exception back at the start of the clock tree
       step, so recovery and removal of every synchronizer output are timed
       and repaired with the clock tree in place.
     - ``make pnr``, recovery and removal at WC and BC in the layout report.
       The clock tree step of the default build timed them (worst recovery
       before repair -1,437.5 ps, at the compare fail flags), and no run has
       yet reached the final report.
   * - DR-29
     - The layout estimate of synthesis timed the path from ``trst_n`` to
       ``tdo_en`` against a budget of about 67 ps, although a false path
       covers it, because ``trst_n`` carried an input delay on TCK. The lean
       build missed TCK by 111 ps on it, and the default build reported its
       miss of 102 ps at the 1,667 ps period.
     - low
     - ``trst_n`` has no TCK delay in the constraints. It is asynchronous to
       TCK and reaches only reset pins, reset synchronizers and the gate of
       ``tdo_en``. The false path is kept for the layout.
     - lean synthesis, whose estimate no longer names TCK or this path.
   * - DR-30
     - In a three-device ring on four lanes with every device 200 ppm slower
       than the one before it, the third device sent 5,115 blocks without an
       IDLE set or re-sent flow word. An elastic buffer deletes the first IDLE
       block after its fill rises, so where IDLE sets arrive far apart a
       deletion comes late and the next one follows soon after. The third hop
       deleted two sets 2,048 blocks apart, its four lanes together, and with
       one deletion on each earlier hop four sets of the ATE in a row were
       lost. The ATE rate of one set in 1,024 blocks covered three hops only
       on average.
     - medium
     - The ATE sends one IDLE set in every 512 blocks, with the worst case
       worked through in section 3.3 of the specification, and a device puts
       an IDLE set into its own responses after at most 504 blocks, to keep
       to that rate.
     - top-level idle_rate seed 2 (at most 1,533 blocks on the third
       device's output), which failed at the old rate, and the tx unit test
       (IDLE spacing inside own responses below 512 blocks), which failed on
       the earlier transmitter at 1,018 blocks.
   * - DR-31
     - The error table named a P column inside a packet as a framing error
       but gave its counter only for an E column, so a P column could be read
       as a FORMAT_ERRORS case while the framer counted it in CRC_ERRORS.
     - low
     - The specification (section 8.1 and the STATUS register) counts an E
       or a P column inside a packet in CRC_ERRORS, since both stand in place
       of payload, and every other framing error in FORMAT_ERRORS.
     - top-level framing_errors, which now requires CRC_ERRORS to rise for a
       P column inside a packet.
   * - DR-32
     - Both layouts missed setup on ``core_clk`` by about 250 ps, at every
       register that takes ``chan_scan_out`` (the write data of the sample
       FIFO and the compare data). The collector sampled the chain outputs at
       the core edge one core cycle after the ``chan_clk`` edge that launched
       them, so at D = 2 the clock tree to the ``chan_clk`` ports, the input
       delay of 2,048 ps and the setup had half a scan period.
     - high
     - The sample is taken at the core edge that raises ``chan_clk`` for the
       next shift, D core cycles after the launching edge, and the expected
       data and mask of the compare are held with it (sections 2.3 and 7.3 of
       the specification). The constraints give ``chan_scan_out`` a setup
       multicycle of two core cycles and a hold multicycle of one.
     - scan, scan_collect and scan_dist unit tests and their lean builds
       (chain outputs that change 100 ps after the channel clock edge, every
       shift edge at a sampling edge), the shift_sequencer proof (sampling
       edge at every shift edge of the tracked channel), top-level
       sample_edge, and make pnr of both builds, which meets setup and hold
       with ``chan_scan_out`` at +2,341.1 ps setup and +372.2 ps hold in the
       default build.
   * - DR-33
     - The layout estimate of synthesis missed the 1,667 ps clock by 55 ps on
       the path from the core flop that drives the reset of a RESET of type
       TRST, through the gate of ``tdo_en``, to the port. The estimate timed
       it against TCK although the clocks are asynchronous.
     - low
     - ``tdo_en`` is gated by ``trst_n`` alone. A RESET of type TRST turns it
       off through the reset pin of its falling-edge flop, so no core flop
       reaches the port through logic.
     - default synthesis, whose estimate no longer names this path; tap unit
       test, top-level tap_trst and one_lane_e2e seed 3 from random start
       state 3.
   * - DR-35
     - A lost S column failed nothing, in every build. When a line error
       destroyed the block that carried a packet's S column (a 00 or 11
       header in 64b/66b), the block decoded as E E, the rest of the packet
       arrived outside a packet and was dropped, and its T was counted and
       ignored. No record, FAIL marker or error hold followed, so a later SCAN
       with U fired its Update over chains that the lost SCAN had loaded only
       in part. Packets that arrived in full while lane 0 had lost lock in x1,
       or while a bonded link was not aligned, vanished the same way, because
       a loss of alignment dropped the packet in progress and entered no
       error hold.
     - high
     - A D or T column outside a packet, other than the rest of a packet that
       a break of the word stream has ended or that a rejected S or an
       earlier such error drops, is a framing error outside a packet, and so
       is a rejected S outside a packet. It counts once in FORMAT_ERRORS for
       the run up to its T and puts a selected device into error hold at that
       point of the stream, with a FAIL marker in stream order and the ERROR
       word. A loss of alignment (in x1 a lost block lock on lane 0) puts a
       selected device into error hold with or without a packet in progress,
       and sends its own ERROR word besides, and every break other than a
       CLEAR fails the packet that it cuts. A deselected device counts these
       errors and does not enter error hold, so a raw pattern that passes it
       still causes none (specification sections 3.4, 8.1, 8.2 and 13).
     - framer and framer_lean unit tests (lost S columns in and across
       words, D runs, lone T columns and rejected S columns outside a packet
       ahead of an S and behind a packet of the same word, the rest of a cut
       packet dropped without an error, losses of alignment inside and
       outside a packet), cmd and cmd_lean unit tests (lost_data phase:
       failures outside a record on a selected and a deselected device, their
       FAIL markers in stream order against the records of the same word,
       breaks that cut packets in every column, losses with and without a
       packet in progress), top-level lost_start, lost_lock_x1,
       align_loss_idle and raw_deselected, and the random_traffic fault that
       damages the block carrying S.
   * - DR-36
     - A selected device could hold XOFF for good on legal input. Under a
       received XOFF its own responses could not start, so a forwarded
       packet such as a TARGET started on TX while the RX buffer asked for
       XOFF. The ATE stopped inside it, the received XON then passed, but the
       open packet blocked every response, the response buffer filled, the
       executor stopped and the RX buffer never reached XON. Under the same
       XOFF, a word whose S cut an open forwarded packet was split with P
       columns inside that packet, a rejected S could split a word, and a
       CLEAR set could follow a P word sent inside an open packet.
     - high
     - The received flow state decides the start of own responses where it
       arrives at the forwarder, so a waiting packet never blocks a received
       XON, and a packet waits behind own responses whatever the received
       state. A split word splits only at an accepted S and closes a packet
       that its S cuts with E and T. A CLEAR set passes ahead of the P word
       that spaces the next start (specification sections 5.2 and 9.3). The
       rule keeps one limit, which needs an ATE packet of more than 121 words
       that the device forwards while it holds responses.
     - tx unit test (received state at the forwarder input, the split close
       at every column, rejected S columns in 28 places), forward unit test
       (CLEAR ahead of the spacing P word), top-level xoff_received_hold (x1
       and x4) and xoff_split_close (six variants, two of them draining the
       cut packet on TX first).
   * - DR-37
     - A word of P columns inside an open forwarded packet was dropped. When
       such a packet was cut by an accepted S after a whole word of P, the
       forwarded stream lost that word, and the S that ended the packet left
       a word early, although a forwarded packet must keep its length up to
       the cut. The forwarder left out every word whose forwarded columns
       were all P, as if it were fill between packets.
     - low
     - Every word of an open forwarded packet is pushed with its columns, P
       columns included, and can take the E and T of a later close in its
       tail (specification section 5.2).
     - forward unit test (1 to 14 D columns ahead of a word of P in x1, x2
       and x4, checked column by column), forwarder proof (a word inside an
       open packet is pushed unchanged), top-level forward_fill_cut (x1, x2
       and x4, one and two words of P).
   * - DR-38
     - The corrections since release 1.0 left core_clk before repair at
       -570.6 ps (default build) and -451.2 ps (lean build), against -388.0
       and -259.5 ps for the release RTL under the same constraints. The worst
       paths ran through nets of high fan-out and late selects: the deskew
       set reads into the lane queues, the lane plan of the transmit slot,
       the transmitter's ready into the forwarder, the space checks of the RX
       buffer, the command ingress fields, the scan sequencer and the bit slip
       of the lane receivers.
     - medium
     - Late decisions now pick among outcomes formed ahead, and the flags that
       they read are registers loaded from the next state: lane FIFO valid
       flags, the slot end and lane plan, a copy of the TX CRC for the last
       word, RX buffer fit flags, ingress command flags, sequencer pointer
       flags, and one-hot slip selects per slice of the lane word. Behaviour
       at every unit port is unchanged. The lean build's total negative
       slack stays 3 ns worse than at release 1.0.
     - make synth compares both builds with syn/synth_floor.txt; the unit
       tests and an assertion for each new register; equivalence from reset
       of the changed deskew, RX buffer write and read modules against their
       earlier text.
   * - DR-39
     - make synth failed both builds. Synthesis mapped for its estimate of the
       layout, which counts on the layout's repair, and left paths of small
       cells on nets of high fan-out, so core_clk missed by 360.7 ps (default
       build) and 242.7 ps (lean build) with ideal clocks and wires by
       fan-out, and rx_clk3 of the lean build by 42.4 ps. The estimate of
       the default build timed the falling-edge enable of each tile clock
       switch into the rising-edge request of the other clock as one clock,
       a half-cycle path, and missed the functional clocks by 25 ps. With
       the margin in place, the gap counter of a capture controller missed
       func_clk8 by 11.7 ps on a ripple zero test ahead of its train
       decisions.
     - medium
     - Synthesis aims at 80% of each period, with the constraints unchanged.
       Each side of the clock switch reads a rising-edge busy flop of the
       other side, set with the request and cleared on the rising edge after
       the enable drops, in place of the enable. The capture controller
       loads zero flags with its gap and pulse counters and holds the gap
       reload as the spacing less one. The switch takes up to half a cycle
       of each clock longer, and the capture controller is unchanged at its
       ports.
     - make synth on both builds; the clock switch proof (make formal) and
       the common_sync clock bench; the capture unit test and top-level
       capture tests; equivalence from reset of the capture controller
       against its earlier text.
   * - DR-40
     - The default build's layout missed hold at BC in several runs, by up
       to 6.9 ps, at the clock gating checks of the tile clock switch. Each
       side's enable came from a falling-edge flop of its own clock into a
       gate with that clock, so the check had about the flop's clock to
       output delay against 20 ps of hold uncertainty, and the hold repair
       stopped short of it.
     - medium
     - Each side passes its clock through the PDK clock gate cell, with its
       rising-edge request as the enable, and an OR joins the gated clocks.
       A side that resets off has the reset at the clock pin of its gate,
       which stops it at once and clears the latch with no edge of its own
       clock. At a reset the core side of the tile switch now starts with a
       whole core pulse.
     - make pnr on both builds; the clock switch proof (make formal) and the
       common_sync clock bench, each failing with faults planted in the
       gates; the capture unit test and top-level capture tests; make
       eqcheck and make gls.

3 Changes from the second reading
=================================

The second reading changed the design in six places, each to close one of the
findings DR-13 to DR-18. The specification describes the result, and the list
below gives the reason for each change.

* Records are packed at column granularity instead of starting on a word
  boundary, because short SCANs otherwise gained up to 1.45 buffer words per
  link word and overflowed the RX buffer although the ATE obeyed XOFF (DR-13).
* A prefetch FIFO of 16 KiB sits behind the RX buffer (specification section
  9.2), because the data left at XON did not cover the ATE's reaction and the
  loop at 256 channels (DR-17).
* A failed record and a CLEAR leave markers in the record queue, and the
  executor holds between them, because a CLEAR that ended error hold at
  ingress let queued records after the failure execute (DR-15).
* The elastic buffers mark their IDLE insertions and deletions so that IDLE is
  removed as whole sets (specification section 3.4), because one damaged IDLE
  block otherwise shifted a lane permanently (DR-16).
* ``trst_n`` resets the pin TAP directly, because a release synchronizer made
  the controller miss its first TCK edges (DR-18).
* A deselected device releases its XOFF hold while a forwarded packet is open
  and the forward FIFO is empty (specification section 5.3), because the hold
  could otherwise stop the chain for good (DR-14).
