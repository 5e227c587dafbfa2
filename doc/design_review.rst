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
the rule stands in the specification and the case in the test plan.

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
     - TBD
   * - DR-2
     - A CH-SELECT applied while an earlier SCAN waits on its capture, so a
       channel gets the wrong shift count and SCANR the wrong map.
     - high
     - Table, mode and register changes wait until every earlier SCAN has left
       the engine and the collector.
     - TBD
   * - DR-3
     - Records written slower than packets arrive, and a rollback that broke the
       record after a failed one.
     - high
     - Records packed at column granularity, a banked buffer with spare write
       bandwidth, failed records reclaimed by verdict.
     - TBD
   * - DR-4
     - XOFF headroom without the chain and the lane skew, so the buffer
       overflowed in a three-device ring.
     - high
     - XOFF below 16 KiB plus a loop allowance of 330 words.
     - TBD
   * - DR-5
     - Responses of a deselected device delayed behind the next target's
       traffic and read as that target's.
     - high
     - TARGET rule for the ATE. A deselected device with responses pending
       holds XOFF and starts a response only with room in the forward FIFO.
     - TBD
   * - DR-6
     - No TX slot for a device's own link words, so the forward backlog grew
       without bound.
     - high
     - Own link words only in the slots of received link words, and an ATE
       IDLE rate that covers three hops.
     - TBD
   * - DR-7
     - An own response paused by a received XOFF, so forwarded responses
       overflowed the forward FIFO.
     - high
     - A started response runs to its end. XOFF stops only new ones.
     - TBD
   * - DR-8
     - RAW switched at execution time while the ATE already sent its raw
       pattern.
     - high
     - The ATE sends IDLE until RAWR. COUNT counts from the switch, and a BOND
       set is needed after exit.
     - TBD
   * - DR-9
     - A capture whose functional clock stopped mid-train, leaving the tile
       clock on the functional side.
     - high
     - Timeout abandons the SCAN, enters error hold and returns the clock
       without a functional edge. Late acknowledges are discarded by tag.
     - TBD
   * - DR-10
     - A pin TAP read straight after a write returned the old value.
     - medium
     - A TCK-side mirror of every writable register and a bounded snapshot age.
     - TBD
   * - DR-11
     - Capture and update gaps that exceeded the duty budget.
     - medium
     - The scan enable change starts under the last shift, and update overlaps
       the next capture.
     - TBD
   * - DR-12
     - A TAP reset that returned LINK to x1 and took the link down.
     - high
     - LINK and the link state are reset by the core reset only.
     - TBD
   * - DR-13
     - Back-to-back SCANs of six frames each filled two buffer words per
       eleven link columns, so the buffer overflowed although the ATE obeyed
       XOFF.
     - high
     - Records are packed back to back at column granularity, and the reader
       takes each length from the record header.
     - TBD
   * - DR-14
     - A deselected device held XOFF for a pending response that could start
       only at the end of a forwarded packet, which XOFF stopped.
     - high
     - The XOFF hold is released while a forwarded packet is open and the
       forward FIFO has drained. The response goes first at the packet end.
     - TBD
   * - DR-15
     - CLEAR ended error hold at ingress while records after the failure were
       still queued, so they executed.
     - high
     - A failed record and CLEAR leave markers in the record queue, and the
       executor holds between them.
     - TBD
   * - DR-16
     - A bit error in an IDLE block on one lane shifted that lane by a block
       for good.
     - high
     - Elastic buffers mark their insertions and deletions, and IDLE is removed
       as whole sets.
     - TBD
   * - DR-17
     - The data left at XON did not cover the ATE's reaction and the loop, so
       the scan clock stalled at 256 channels.
     - high
     - A prefetch FIFO of 16 KiB for committed records behind the RX buffer.
     - TBD
   * - DR-18
     - A release synchronizer on ``trst_n`` made the TAP miss its first TCK
       edges.
     - medium
     - ``trst_n`` resets the TAP controller directly.
     - TBD
