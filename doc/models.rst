=====================
Protocol model checks
=====================

Two Murphi models check the link protocol before its RTL is written. The
message model covers selection, forwarding, response merging and flow words in
a ring of the ATE and three devices. The pipeline model covers the forward
decision cycle by cycle against the selection updates that the CRC results
make. Both are built with rumur and run by ``make model``, which is not part of
CI.

1 Message model
===============

1.1 Design
----------

The ring is the ATE followed by devices 1, 2 and 3, each link a FIFO of one
word that holds its sender while it is full. A packet is a HEAD word, which
stands for its S column, and a TAIL word, which stands for its CRC and T
columns. XOFF and XON are words of their own and may appear between any two
words. The ATE sends CONFIG, TARGET and SCAN, where SCAN stands for every
command that a selected device acts on. Every acted-on command gets one
response (CONFIGR, TARGETR or SCANR).

A device takes its forward decision at the HEAD and changes its selection at
the TAIL of a TARGET or of a CONFIG that it acted on, by the rules of the
Pipirima-HSTAP Interface Specification, sections 5.1 to 5.3. An acted-on packet
becomes a record, and a record becomes a response when it executes. A
response starts only at a packet boundary of the output, runs to its end, is
not started under a received XOFF, and waits for forwarded words unless it has
priority. A device sends XOFF while its own buffer, the received flow state or
the hold for the responses of a deselected device says off. The ATE keeps at
most two commands outstanding and stops between any two words while it
receives XOFF.

A word that the receiving state does not expect is an error. This covers a
HEAD inside an open packet, a TAIL outside one, a TAIL of another packet, and a
response that the ATE does not expect next.

1.2 Checks
----------

The checks are listed below.

================================  ==================================================
Property                          How it is checked
================================  ==================================================
Order                             Responses reach the ATE in command order, matched
                                  on a tag carried by each command and its response
Nothing lost or duplicated        The same tag match, with at most two commands
                                  outstanding and tags counted modulo four
Ownership of the link             Every receiver rejects a HEAD inside an open packet
                                  and a TAIL that closes another packet
Deadlock freedom                  No state without a move that changes the state
Progress                          From every state the ATE can still receive every
                                  outstanding response (liveness)
Record overflow                   A record never arrives at a full record buffer
================================  ==================================================

1.3 Variants
------------

The model is run with the ATE keeping the TARGET rule, and again with an ATE
that breaks it. With the rule broken, responses of two devices can reach the
ATE in either order, so the order check is made per device. The variant checks
deadlock freedom but leaves out the progress check, which took nearly five
minutes there.

1.4 Decisions
-------------

The model needed the decisions below.

1. A TARGET is forwarded by every device, and the device it names also
   answers TARGETR.
2. A CONFIG that a device acts on assigns its ID and deselects it at the TAIL.
3. Each CONFIG is treated as a command to another device. The ATE sends it
   only after every outstanding response has arrived, as it does for a TARGET
   naming another device (see 1.5). The TARGET rule of the specification names
   TARGET only. The other choice, matching each CONFIGR by the ID it returns,
   is not modelled.
4. A response counts as pending for the XOFF hold from the TAIL of its command
   until its own TAIL is sent, in the record buffer as well as in the response
   buffer.
5. While a forwarded packet is open on the output and the forward FIFO is
   empty, the hold is released. When that packet ends, the pending response
   starts ahead of forwarded words (see 1.5).
6. Priority does not override a received XOFF, which still stops a response
   from starting.

1.5 Counterexamples
-------------------

The first run found that CONFIGR responses can reach the ATE out of command
order. Device 1 was configured and deselected, the ATE sent the next CONFIG at
once, and device 2 sent its CONFIGR before the CONFIGR of device 1 had passed
through it. The ATE therefore waits for every outstanding response before the
next CONFIG (decision 3). This case becomes a top-level test in the
three-device ring that sends CONFIGs back to back, once waiting and once not,
and checks that no response is lost.

Without the hold release, the variant with the rule broken deadlocked within
its first few thousand states. Device 1 was deselected with its CONFIGR
pending and held XOFF. The ATE stopped after the HEAD of the next CONFIG,
which device 1 forwarded. The CONFIGR could start only at the end of that
packet, which needed the TAIL that XOFF held back. The release of decision 5
removes it. This case becomes a top-level test that stops the ATE by XOFF
inside a packet that passes a deselected device with a response pending, and
checks that the packet and the response both arrive.

1.6 Left out
------------

The model leaves out link rates, so a full link holds its sender and the room
rule of the forward FIFO becomes a wait for an empty FIFO. It also leaves out
IDLE words, the periodic resend of the flow state, CRC errors, error hold,
CLEAR, RAW and BOND, packets longer than two words, and buffer levels, so a
device raises its own XOFF at any time while it holds a record. The XOFF
headroom and the forward FIFO size are checked against the budgets and by
simulation instead.

2 Pipeline model
================

2.1 Design
----------

Every cycle one word enters stage 0 and every word moves on by one stage. A
word holds up to three events in column order: the end of the packet already
open, the start of a new packet and the end of that new packet. The CRC
result of a packet becomes visible when the word holding its T column reaches
stage 2. The forward decision for a packet is taken when its S word reaches
stage 2, after the ends that precede it in that word and before the ends that
follow it. The selection register is written at stage 2.

A reference selection is computed as words enter, in column order, from the
CRC results drawn for them. Each packet carries the decision that the
reference gives, and the pipeline decision must match it. Packets are TARGET
with ID 1 or 2, CONFIG assigning ID 1, and SCAN. A response behaves like a
TARGET that changes nothing, so it is left out.

2.2 Checks
----------

Every decision must equal the reference decision, which is the selection
produced by all earlier packets. Decisions must come in input order, each
packet decided exactly once, which a sequence number checks. The path has no
stall, so every state has a next cycle and deadlock detection only confirms
that.

2.3 Counterexamples
-------------------

Three alternative pipelines were run to confirm that the model finds what it
should. Each produced a wrong decision, listed in the table below.

===============================  ================================================
Decision taken                   Failing case
===============================  ================================================
At stage 0, on arrival           CONFIG ends with a good CRC in the word where the
                                 next CONFIG starts, and the device acts on both
At stage 1, one stage before     TARGET(2) starts and ends in one word, and the
the CRC result                   SCAN starting in the next word is acted on
                                 although the TARGET deselected the device
At stage 2, before the ends of   TARGET(1) ends and a SCAN starts in the same word,
its own word                     and the SCAN is acted on although the TARGET
                                 deselected the device
===============================  ================================================

These cases become directed tests of the forward unit, together with the case
of a packet that starts and ends within one word.

3 Results
=========

The runs below were made by ``make model`` on an eight-core host.

==========================  ===========  ========  =========
Model                       States       Time (s)  Result
==========================  ===========  ========  =========
ring_messages               1,041,334    42        no error
ring_messages, rule broken  9,928,629    113       no error
forward_pipeline            298,440      23        no error
==========================  ===========  ========  =========

The model sizes are set in the constants at the top of each file. Every link
holds one word, every device has a forward FIFO of two words and two records
and two responses of room, and IDs are two bits wide. These are the smallest
sizes at which a response, a forwarded packet and a flow word meet at one
device.
