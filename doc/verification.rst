=====================================
Pipirima-HSTAP Verification
=====================================

1 Testbench
===========

The top-level testbench drives ``ppr_hstap`` only through its ports. An ATE model
sends packets over lane models into the device, behavioural scan chains answer on
the scan ports, and a transaction-level reference model predicts every response,
every forwarded packet and every shift, capture and update from the packets that
reach each device. The model and the tests are written from the interface
specification, and expected values never come from the design. CRC values come
from a bit-serial CRC-32 in the testbench package, written from the
specification and independent of the RTL's parallel form. ``tb_selftest``
checks it against zlib's ``crc32`` over DPI-C, which the unit testbenches use.

The testbench is class-based SystemVerilog without UVM. It runs in the simulator
and compiles under Verilator 5 for coverage.

1.1 Harness
-----------

The harness holds three devices, each with its own core clock and scan chains.
In the single-device setup the ATE feeds device 0 and device 0 feeds the ATE, and
the clocks of devices 1 and 2 stay off. In the ring the ATE feeds device 0, each
device feeds the next and device 2 feeds the ATE. Every link has four lanes. The
``rx_clk`` of a lane is the clock of the transmitter that feeds it, and each ATE
lane has a transmit clock of its own (lane 0 uses the ATE clock), so the elastic
buffers of one device insert and delete IDLE differently per lane. In x1 lanes 1
to 3 are held in reset. A test that runs x2 or x4 releases every lane, writes
LINK through the pin TAP of every device, switches the ATE and the monitors to the
new width and sends a BOND set, which must come back through every device.

The links of the harness are listed below.

======== ====================== ====================== ===========================
Link     Transmitter            Receiver, single       Receiver, ring
======== ====================== ====================== ===========================
0        ATE                    device 0               device 0
1        device 0               ATE                    device 1
2        device 1               (unused)               device 2
3        device 2               (unused)               ATE
======== ====================== ====================== ===========================

1.2 ATE
-------

The ATE builds every command of the specification, packs packets into words of
eight columns at least eight columns apart, encodes the columns with the block
table and scrambles each lane with a scrambler of its own. It sends link words
and BOND sets only at word boundaries, fills holes inside a word with P columns
and keeps one IDLE block in every 512 blocks. It stripes words over one, two
or four lanes and sends a BOND set on every active lane, with the LANE numbers
in any order or with a number repeated on request. For RAW it sends words of
random blocks on every active lane: data blocks, control blocks of no listed
type and, at least 16 blocks apart, blocks with a 00 or 11 header. The pattern
holds no IDLE, link word or packet start of its own, so a device outside RAW
mode drops it, and the ATE keeps every block other than IDLE that it sends.
Every lane carries every block, so with lane clocks apart the word source keeps
up with the fastest lane and a slower lane falls behind. Its skew grows by the
clock difference, at most 200 ppm of the run (ate_lane_drift_max), and tests
with their own lane clocks keep 16 blocks of the 64-block skew budget on link 0
for it.

The ATE obeys XOFF after a programmable reaction time of up to 469 cycles
(1.2 us), counted from the cycle in which its receiver decodes XOFF, and stops
at the next word boundary. It resumes at XON, after a second programmable
reaction time. It sends CLEAR, XOFF and XON on
request, inside a packet too, and can place a packet at a given column of a word.
Errors are injected as a flipped CRC bit, a flipped payload bit after the CRC is
computed, an E column, bad fields, packets longer than 1,032 columns and bit
errors on the lane.

The ATE receiver, which also serves as the monitor of every link, locks each
lane on 64 good sync headers, descrambles and decodes the block table. In x2 and
x4 it deskews the lanes on BOND sets as the device must: it waits for a good
BOND set at the head of every lane, takes the lane map from the LANE fields,
removes IDLE sets (a position with IDLE on any lane is an IDLE set, and a
damaged block goes with it), and treats a split link-word set, a BOND set on
some lanes only, IDLE beside a BOND packet or another link word, or a lost lane
lock as a loss of alignment. In x1 it frames words of four column blocks as the
device must. IDLE blocks are removed on their own, and a link word or BOND
packet inside a word drops the part of the word before it, so a damaged IDLE
block shifts the framing until the next link word. It then applies the framing
rules of the specification, so that it sees each packet with the verdict that
the device behind it must reach. A packet longer than 1,032 columns is kept
whole up to its T and marked as a framing error, because the device behind
passes it whole when it forwards it and fails it at its 1,033rd column when it
acts on it, which only the reference model knows. It reports packets, CLEAR,
XOFF, XON and BOND sets, counts code errors and ERROR words, and measures the
largest gap between IDLE blocks.

1.3 Lanes
---------

A lane model serialises the transmitter's blocks and cuts 66-bit words at a bit
offset, so ``rx_data`` is never block aligned. Its settings are given below.

================= ==========================================================
Setting           Effect
================= ==========================================================
skew              delay in whole blocks, up to 254, set per lane
offset            delay in bits, 0 to 65
slip              any number of bits more or less of delay, at run time
retime            whole blocks more or less of delay at run time, reached
                  by repeating or dropping IDLE blocks as a retimer does
bit errors        a flipped bit on request or at a random rate
noise             random bits in place of the signal, to break block lock
clock offset      each transmitter clock carries its own ppm offset
================= ==========================================================

1.4 Scan chains
---------------

Each channel has a chain of programmable length, grouped sixteen to a tile. A
rising ``chan_clk`` with ``tile_scan_en`` high shifts ``chan_scan_in`` into cell 0,
and ``chan_scan_out`` is the last cell. A rising ``chan_clk`` with ``tile_scan_en``
low captures the bitwise inverse of the chain, so that a capture is visible in the
next SCANR. A rising ``tile_scan_update`` copies the tile's chains into shadow
registers. Every shift, capture and update goes to the scoreboard.

A chain presents its new ``chan_scan_out`` a delay after the rising ``chan_clk``,
never at the edge itself, so no test depends on the order of events at the core
edge that takes the sample. The delay of each channel is drawn from the seed in
steps of 256 ps from 256 ps to 2,048 ps, the minimum and maximum input delay of
the port, and ``+SCAN_OUT_DELAY_PS`` gives every channel the same delay.

Each tile has a functional clock of its own, with a period between 1,667 ps
(600 MHz) and 3,333 ps and a phase drawn from the seed, so that no two tiles are
related. A test can stop the clock of a tile (it stays low from its next falling
edge) and hold its ``func_rst_n`` low.

The capture tests (capture_timeout, capture_trains, capture_many_tiles,
capture_stopped_clock and capture_func_reset) and random_traffic keep every
functional clock running,
so that the switch between the scan clock and the functional clock meets the
functional clock at any phase. In every other test a clock runs only while its
tile's ``tile_scan_en`` is low and for 128 functional periods after it rises, and
for 64 periods after a release of ``func_rst_n`` or ``core_rst_n``. Each start
takes a phase drawn from the seed, unrelated to the core clock. Idle clocks are
stopped because every edge wakes the functional logic of the tile in simulation. The tile model records every ``chan_clk``
pulse while ``tile_scan_en`` is low as one capture train and checks it against the
functional clock of its tile and the CAPTURE register in force. The checks are
given below.

=============================== ====================================================
Check                           Rule
=============================== ====================================================
pulse count                     PULSES + 1, one pulse in the lean build
rising edges                    on a rising edge of the tile's functional clock
spacing                         SPACING functional periods between rising edges
high phase                      at least the functional high phase, half a core
                                cycle in the lean build
low phase between pulses        at least the functional low phase
low phase before the first      at least the functional low phase
pulse
=============================== ====================================================

A tile model can invert the bit that a channel presents for a given shift of its
next SCAN, leaving the chain itself intact, which models a faulty tile in a
broadcast compare.

1.5 Reference model
-------------------

One model instance follows each device. It takes the packets, CLEAR sets and
BOND sets seen on the device's input link in stream order and keeps the device's
TARGET_ID, match flag, error hold, channel-select tables and its own copy of the
chains. For every packet it decides, by section 5 of the specification, whether
the device acts on it, forwards it, or both. It predicts the forwarded stream (a
packet over the length limit whole, as received), the responses (CONFIGR,
TARGETR, RESETR, CH-SELECTR and SCANR bit for bit), the ERROR words, and the
shift, capture and update events of every channel. A pin
write applies in the model at once, because the tests write through the pin only
on a quiet link, and a bridge write applies in record order. The scan layout
(interleave, round size, divider), the broadcast set, the compare mode and the
capture settings follow both. The bridge controller moves as section 11.5 of the
specification gives: a SCAN without C captures unless it continues a scan parked
on the same register, and a parked scan that another SCAN leaves passes its
Update.

The model queues the PULSES, SPACING, SE settle and divider in force for every
capture, by tile in SCAN order. The tile model takes the next entry when the
tile's ``tile_scan_en`` falls and checks the train and the settle times against
it, so a later register write or TAP reset never changes the check of an earlier
capture.

A forwarded packet that an accepted S or a CLEAR set ends without a T is
expected with every received column, either cut as it came or with E and T in
place of its last two columns when neither is an S. In a word that the RX
buffer's XOFF splits, E in the column of the S and T in the next are accepted
as well, with the S in a later word. The model matches packets and not column positions, so the
columns outside a packet, and with them the place of the next S in the stream,
are checked only by the directed forwarding tests that read the column log of
the monitors.

RAW returns RAWR with the packet's COUNT and bytes 2 and 3, and every record
behind it waits until the loop has ended. The test switches the model to the
loop once RAWR has left the device, and ends it when the monitors have seen the
last looped block or at a TAP reset. In the loop the model ignores the device's
input and output, and the test compares the looped blocks instead: the monitor
of the device's output keeps, per lane, every block other than IDLE after
descrambling and leaves a looped random pattern undecoded. Alone, the device
must return the ATE's own blocks. In the ring, the blocks that reached the
target on its input link are the reference.

1.6 Checks
----------

The scoreboard checks the three properties of the block on every test:

1. Every selected channel gets exactly Cycle-Count shifts, each bit the one the
   payload layout assigns to that shift, in order. Unselected channels get none.
2. A packet whose CRC fails, or that carries an E column or a format error, never
   fires a shift, a capture or an update. Any event without an expectation is an
   error.
3. The output stream of each device is the merge of the packets it must forward
   and its own responses, each in order. A lost, duplicated or reordered packet
   is an error at the hop where it happens.

Each update must latch the chain contents left by the last shift of its SCAN,
and every expectation left at the end of a test is an error. Each device's ERROR
word count must match its entries into error hold.

The resets are low from time zero without a falling edge, so in simulation an
asynchronous reset flop keeps its start value until the first clock edge of its
domain. Assertions are therefore turned on only after every running clock has
had one edge, and the scan chains ignore port events before the first core
clock edge in reset. Both points lie well inside the power-up reset of 16 ATE
cycles. TCK does not run during that reset, so each device of the run gets one
TCK pulse while ``trst_n`` is low, which resets its pin TAP from any start state.

The port checks below run in every test.

============================================ =====================================
Check                                        Ports
============================================ =====================================
stable one core cycle around a shift edge    ``chan_scan_in``, ``chan_clk``
pulses of at least half a core cycle         ``chan_clk``
high for exactly one scan cycle              ``tile_scan_update``
two scan cycles of settling around a capture ``tile_scan_en``, ``chan_clk``
idle during core reset                       ``tile_scan_en``, ``tile_scan_update``
all zero during core reset                   ``tx_data``
no code error on a clean link                ``tx_data``
at most 4,096 blocks between IDLE blocks     ``tx_data`` of every device
============================================ =====================================

1.7 Readings
------------

Where the specification leaves a choice, the model takes the readings below, so
that a failure against one of them points at the specification as much as at
the design.

======================================= ==================================================
Case                                    Reading of the model
======================================= ==================================================
capture pulses of a participating tile  only on its selected channels, also with capture
                                        controllers
ERROR words                             one for each entry into error hold in stream
                                        order, so a failure behind an executor error that
                                        has not run yet sends none
ERROR words of an upstream device       may be forwarded or not
CLEAR and BOND in the lean build        regenerated on TX as in the default build
first packet after a core reset         accepted without a BOND set, in x1
first packet after a lane reset         follows a BOND set, which realigns the lane
TAP reset of the test registers         clears FAIL and FIRST_FAIL with MODE
ATE lanes on clocks of their own        the lanes drift apart by the clock difference,
                                        which the deskew absorbs as skew
packet in progress at a loss of         dropped without error hold, with one ERROR word
alignment                               for the loss
damaged IDLE block inside a packet      the packet may be lost, and its response with it
BOND set with a repeated LANE number    not passed on; the device may keep or lose its
                                        alignment until the next good BOND set
======================================= ==================================================

The ATE sends a BOND set once every link has locked after power-up. Across a
core reset of a device that it knows of, the receiver on that device's output
keeps its block alignment, as an ATE receiver would.

2 Tests
=======

2.1 Test plan
-------------

The top-level tests are listed below. Each runs with a fixed seed and with
assertions on, and passes only with no error and at least its minimum number of
checks. The ring tests run on one device in the lean build, which has no
forwarding. The references are rows of the design review record.

=============================== ================================================= ============
Test                            Checks                                            Covers
=============================== ================================================= ============
one_lane_e2e                    CONFIG enumeration of the ring, TARGET, RESET,    end to end
                                CH-SELECT, SCAN with S, SU, CS and CSU, SCANR
                                bit for bit on every device
interleave_examples             the draft's 0b1111 and CH0/CH3 examples back to   DR-1, DR-2
                                back with C and U, payload positions checked by
                                hand as well as by the model
crc_last_frame                  CRC error and E column in the last frame of a     DR-15
                                1,024-frame SCAN: no shift, capture or update,
                                one ERROR word, later records discarded, CLEAR
target_two_packets_one_word     TARGET ending in the word where the next packet   corner case
                                starts, at all eight start columns
xoff_mid_packet                 XOFF sent inside a packet: the packet acts, no    DR-7
                                new response starts, the XOFF is passed on
xoff_level_single               RX buffer level with the ATE reacting at 469      DR-4
                                cycles, 64 blocks of skew on every link
xoff_level_ring                 the same in the ring, each device targeted        DR-4
forward_latency                 latency of every forwarded block in the ring      DR-6
                                with opposite 100 ppm offsets, and the blocks a
                                target forwards while its SCANRs are pending
forward_latency, x4             the same on four lanes with 64 blocks of skew and DR-6
                                ATE lanes at opposite 100 ppm offsets
xoff_level_ring, x4             RX buffer level on four lanes, 64 blocks of skew  DR-4
                                between the lanes of every hop
scan_duty                       duty at 512 channels with S only, then with C, S  duty
                                and U, 20 SCANs of 1,024 frames on four lanes
scan_no_stall                   no gap between shifts at 256 channels over 40     no stall
                                SCANs, the ATE reacting to XOFF and XON at 1.2 us
one_lane_e2e, x2                x2 alignment and traffic through the ring, ATE    bonding
                                lanes at their own offsets
target_two_packets_one_word, x4 TARGET and the next packet in one bonded word     corner case
random_traffic, x2 and x4       the same random traffic in x2 and x4, alone and   random
                                in the ring, with up to 64 blocks of skew, ATE
                                lanes at their own offsets and bit errors on the
                                ATE lanes, a BOND set before every CLEAR
bond_idle_deletion              160 BOND sets 300 blocks apart, ATE lane 1        bonding
                                200 ppm faster than the device and the other
                                lanes at its rate, IDLE only beside the BOND
                                sets and at the IDLE rate, so one buffer
                                deletes IDLE at the BOND sets; lane 1 is the
                                latest lane, so its deletions are the lane-1
                                blocks less the core cycles between two
                                forwarded packets, which must be within 2 of
                                the 200 ppm that lane 1 ran ahead
bond_idle_damage                a damaged IDLE block on each lane inside a        bonding
                                packet: at most that packet is lost
bond_lane_repeat                BOND set with LANE 1 twice is not passed on, the  bonding
                                next good set realigns
bond_skew_past                  one lane 70 blocks late: bonding is reported,     bonding
                                and the link recovers at 64 blocks
bond_lock_loss                  noise on lane 3 in mid-packet, one ERROR word     bonding
                                for the loss of alignment, BOND and traffic
bond_lane_reset                 ``rx_rst_n`` of lane 2 under traffic, a packet    bonding
                                in the first word after the BOND set
reset_core                      core reset in mid-shift, CONFIG in the first      resets
                                word after release
reset_lane                      lane reset in mid-packet, BOND and a packet       resets
                                right after relock
back_to_back                    32 CH-SELECTs, 40 RESETs and 150 six-frame SCANs  DR-3, DR-13
                                queued behind a stalled engine
target_rule_broken              TARGET to another device with four SCANRs         DR-5, DR-14
                                outstanding
capture_timeout                 capture with the functional clock stopped and     DR-9
                                with ``func_rst_n`` held, then a capture again
capture_trains                  PULSES 0 to 3 with SPACING 0, 1, 2, 3 and 63 on   capture
                                two tiles with unrelated functional clocks, every
                                train measured
capture_many_tiles              three-pulse trains on every tile at once in C, S  capture
                                and U SCANs
capture_stopped_clock           a stopped functional clock: no shift, update or   DR-9
                                SCANR, one ERROR word, CAPTURE_TIMEOUT and
                                TIMEOUT_TILE, then captures again
capture_func_reset              ``func_rst_n`` between the first two pulses of a  resets
                                four-pulse train, captures on another tile and on
                                the same one, and a request pending at the
                                release
bcast_compare                   modes 1 and 2 with faults at known shifts, a      compare
                                masked fault, a fault in the reference tile, MODE
                                rewritten, COMPARE read field by field, results
                                kept over two SCANs between reads
scan_duty_csu                   C, S and U in six 64-shift SCANs at 512 channels  performance
                                on four lanes, with the scan-clock duty
sample_edge                     the bit of every shift on alternating chains      DR-32
                                that change 256 ps and 2,048 ps after their edge
                                at D = 2 and D = 5, and 512 ps before the next
                                edge at D = 5, across pauses for short data, an
                                idle engine, compared rounds (default build) and
                                a capture
hold_deselected                 a failed TARGET naming the ID of a deselected     errors
                                device sends no ERROR word
idle_rate                       x4 ring forwarding at full load: IDLE sets and    DR-20, DR-30
                                re-sent flow words at most 4,096 blocks apart on
                                every output, no re-send added behind the first
                                device. Seed 2 deletes 200 ppm on every hop
deselect_flow                   no XOFF from a device that a TARGET deselects     DR-21
                                with nothing pending, an XOFF with a SCANR
                                pending
forward_overlength              a SCAN of 1,100 columns, a CH-SELECT of 1,064,    errors
                                a SCANR of 1,040 and a SCAN of 1,033 pass every
                                deselected device of the ring whole, each column
                                checked on every link, and each counts once in
                                FORMAT_ERRORS of every device. A SCAN of 1,032
                                columns counts nothing. A SCAN of 1,100 columns
                                to the target fails with one ERROR word and error
                                hold, while a long SCANR passes it, and after
                                CLEAR SCANs and SCANRs cross the ring. In the
                                lean build each forwarded packet is discarded and
                                counted once in DISCARDS and FORMAT_ERRORS
framing_errors                  a P in place of a payload column, an S two        errors
                                columns after the S of its packet, an S that ends
                                an open packet and starts another, and a packet
                                of 1,100 columns, each to the selected device:
                                error hold, one ERROR word, no response, one
                                count in FORMAT_ERRORS (for the P in
                                CRC_ERRORS) and a SCANR after CLEAR
layout_sweep                    interleave 1, 2, 4 and 8 each with round size 0,  layout
(long list)                     N x I, N x I + 5 and N x I - 1 on three channels:
                                the first three shift as the model expects, the
                                last is a layout error with error hold
capture_trains with             PULSES 0 to 3 crossed with SPACING 1, 2, 17 and   capture
``+EVERY_TRAIN`` (long list)    63
one_lane_e2e seed 5             one_lane_e2e in x2 with no lane skew              lanes
(long list)
lean_capture (lean build)       SCAN to 0xFE and RAW are format errors, and a     lean build
                                capture is one scan-clock pulse with four
                                programmed
random_traffic                  random commands and episodes mixed in one run:    random
                                SCANs to groups, 0xFF, 0xFE and the bridge,
                                CH-SELECT of groups, the bridge entry and the
                                broadcast entry, RESET of both types, TARGET,
                                CONFIG, unknown codes and CLEAR, register writes
                                and reads through the bridge that change the
                                interleave, round size, divider, GROUP, CAPTURE
                                and COMPARE at record boundaries, some split over
                                two SCANs parked in Pause-DR, pin writes and
                                reads, broadcast episodes in both compare modes
                                with scan-out faults, and RAW episodes ended by
                                COUNT, CLEAR or ``trst_n``, with CRC, E column,
                                format, FRAMES and lane bit errors, packets of
                                1,033 to 1,100 columns that the target acts on
                                or that the devices forward, and capture
                                trains of one to four pulses on free-running tile
                                clocks
raw_count                       RAW with COUNT 1 and 1,000, in x1 and in x4 with  RAW
                                64 blocks of skew: RAWR echoes COUNT and bytes 2
                                and 3, each lane loops exactly COUNT blocks other
                                than IDLE of the ATE's random pattern, bit for
                                bit and in order, then CLEAR, BOND and SCANs
raw_clear                       RAW with COUNT 0 ended by a CLEAR block in the    RAW
                                pattern, x1 and x4
raw_trst                        RAW with COUNT 0 ended by ``trst_n`` once every   RAW
                                block has come back, and in x1 a RESET of type
                                TRST behind RAW that is answered after the loop
raw_count, raw_clear, raw_trst  the same three with RAW to D1: D0 drops the       RAW
in the ring                     random blocks and passes on only packets and
                                link words, which D1 loops bit for bit and D2
                                forwards
raw_count, raw_clear, raw_trst  the same three alone in x2, and in the ring in    RAW
in x2 and in the x4 ring        x4 with 64 blocks of skew on every link, where
                                the BOND set that ends the loop comes before the
                                CLEAR set so that D1 sees both
trst_pin_bonded                 ``trst_n`` while a SCAN in interleave 2 and D = 3 TAP resets
                                shifts in x4 and a forwarded packet is on the
                                wire: the SCAN ends in its layout, IDCODE reads
                                on the first TCK edges, the link stays aligned,
                                LINK stays x4 and the other test registers reset
trst_packet_bonded              RESET TRST behind two SCANs in x4 while the pin   TAP resets
                                TAP shifts GROUP at 5 MHz: tdo_en falls after the
                                last earlier shift, IDCODE reads on the next TCK
                                edges and the SCAN right behind the RESET runs in
                                the reset layout
raw_trst_mid                    RAW in x4 with a RESET TRST inside the pattern,   RAW
                                which loops bit for bit with the pin TAP left in
                                Shift-DR, then ``trst_n`` in mid-pattern: each
                                lane loops a prefix of its blocks with none sent
                                after ``trst_n``, and IDCODE reads on the first
                                TCK edges
status_align_saturation         270 lane 0 resets in x1: ALIGN_LOSSES reads 100   STATUS
                                after the first 100 and 255 after all of them
status_overflow_saturation      responses held behind a received XOFF that the    STATUS
                                ATE ignores, the RX buffer filled until not even
                                a 2-column record fits: OVERFLOWS rises by
                                exactly 40 for 40 more records and reads 255
                                after 300 more, also after CLEAR
deselect_no_xoff                devices deselected by a TARGET with nothing       flow
                                pending, first on an idle link, then with more
                                than the XOFF level of traffic for another
                                device behind it and an XOFF and XON of the ATE:
                                every XOFF they send follows from the received
                                flow state, alone and in the ring
idle_gap_ring                   three-device ring in x4, 1,024-column packets     IDLE rate
                                back to back through every device and a short
                                SCAN for the target now and then, D0 targeted
                                for about 16,000 words, then D1 and D2: at most
                                4,095 blocks between IDLE sets on every output
random_traffic, one_lane_e2e    random_traffic with seeds 3 and 4 (4 in           resets
from a random start state       ``make regress``) and one_lane_e2e with seed 3,
                                all state of ``ppr_hstap`` at random values at
                                time zero
bridge_moves                    the 16 combinations of I, C, S and U in SCANs to  bridge
                                the bridge, with IR scans parked in Pause-IR and
                                continued over two SCANs, every SCANR bit checked
                                by the model, and IDCODE read back at the end
scan_kinds                      a clean broadcast SCAN in expected-and-mask       SCAN
                                compare (default build), a CH-SELECT of all 32
                                groups with empty entries, group 32 with each
                                combination of C and U with and without S, a
                                FRAMES mismatch found at execution (one ERROR
                                word, no response until CLEAR) and a SCAN cut by
                                CLEAR in mid-packet (no hold, no shift, no
                                response)
lost_start                      a 00 or 11 header on the block that carries S,    DR-35
                                with S in column 0 and in column 1, in x1 and
                                x4, then a SCAN with U: no Update, error hold and
                                one ERROR word, a SCAN executed after CLEAR
lost_lock_x1                    lane 0 loses lock in x1 while a whole SCAN is     DR-35
                                sent and relocks: error hold, two ERROR words, no
                                Update before the CLEAR
align_loss_idle                 loss of alignment in x4 with no packet open:      DR-35
                                error hold, no SCAN executed until CLEAR
raw_deselected                  a raw pattern through a deselected device: one    DR-35
                                count in FORMAT_ERRORS for each run of stray
                                columns, no error hold
random_traffic with             seeds 20 and 21 (x1 and x4) damage the block      DR-35
``+LOST_START``                 that carries S in about one packet in 40, and
                                the model holds the device from the loss to the
                                next CLEAR, so any Update or Capture there fails
stream_break_s                  an S in column 7 of a word that a split x1 word   errors
                                or a loss of alignment (x2, x4) cuts, a SCAN and
                                a RESET cut that way: error hold with one FAIL
                                marker, no Update and no RESETR before the
                                CLEAR, every packet after it answered
xoff_forwarded_open             the ATE stops on XOFF inside a TARGET that the    flow
                                selected device acts on and forwards, with about
                                350 SCANRs waiting, x1 and x4: every SCANR once
                                and in order, OVERFLOWS 0, XON within 60,000
                                cycles
xoff_received_hold              the ATE sends XOFF of its own and the first word  flow
                                of a TARGET naming the selected device while its
                                RX buffer asks for XOFF, then XON inside the
                                TARGET and the T only after XON on TX, x1 and
                                x4: no response starts under the received XOFF,
                                the first within 64 cycles of the received XON
                                and ahead of the forwarded TARGET, every SCANR in
                                order, and a hang ends at the cycle watchdog
xoff_split_close                under the RX buffer's XOFF a forwarded response   forwarding
                                of 128 words (119 in x1, timed from a first
                                round) starts on TX because a SCANR of 129 words
                                lacks room, and an S in column 0 or 1 cuts it:
                                at this device's TX no P inside the open packet,
                                which ends by E and T in place of its last two
                                columns, by E and T in the cut column and the
                                next with P to the end of the word, or by the S
                                right behind it, then only P and own responses
                                up to the S, which keeps its column, and that
                                packet whole
xoff_split_close with           seeds 5 and 6 (x4) time the long SCANR in two     forwarding
``+DRAIN=1``                    rounds so that the packet drains on TX
                                while the ATE sends IDLE, and the cut word
                                follows once the word before it has left TX:
                                the packet whole, then E and T at the cut
                                (``E T P P P P P P`` or ``E E T P P P P P``) and
                                the S in a later word, and the run fails when
                                the word had not left in time
forward_rejected_s              an S rejected inside a forwarded packet passes    forwarding
                                as a column of that packet, with no word added
forward_cut_latency             forwarded packets cut by an accepted S, once,     forwarding
                                twice and 373 times in a row, and by a CLEAR, in
                                x1 and x4: every block within 22 to 23 (x1) or
                                19 to 20 (x4) cycles
forward_error_word              an ERROR word from upstream passes a deselected   forwarding
                                device in its slot
forward_fill_cut                a deselected device forwards a RESETR of 1 to 14  forwarding
                                D columns and P to the end of its word, then one
                                word of P (none with ``+FILL_WORDS=0``), cut by
                                the accepted S of a RAWR, in x1, x2 and x4: every
                                column up to the S as it came or with E and T in
                                place of the last two, the S in column 0 and as
                                many columns after the RESETR's S as were sent,
                                the RAWR whole within 22 to 23 (x1) or 19 to 20
                                (x2, x4) cycles, and one count in FORMAT_ERRORS
                                and none in CRC_ERRORS for each cut
reset_core_first_packet         a CH-SELECT whose S block arrives one or two      resets
                                core cycles after ``core_rst_n`` rises, and a
                                RESET behind it: both answered, FORMAT_ERRORS 0
raw_flow_resend                 XON on TX within 400 cycles of the last looped    RAW
                                block after a RAW of COUNT 4 to 20
=============================== ================================================= ============

The top-level tests reach three cases of the XOFF split only in part. The close
of a cut packet in column 7 of a split word cannot arise from the framer's
output, because an accepted S in column 7 always leaves room for the close of
section 5.2 in front of it, and the tx unit test reaches it only with the framer's
abort held low. Of the three endings of the cut packet that xoff_split_close
accepts, the S right behind the packet's last column with no close never
occurred, because every run closed the packet in place or at the cut. The
drain variant of xoff_split_close is reached only in x4, because in x1 and x2
the packet cannot fill and then drain the forward FIFO within the ATE's
reaction of 1.2 us, and its runs keep about 60 cycles of margin to that limit,
so a change of the RX buffer or prefetch timing can make them fail as not
reached.

random_traffic never places a whole word of P inside a forwarded packet that a
bit error has left without its T. The ATE fills a word only up to its end after
a T and sends IDLE when it has nothing to send, and a single bit error turns
columns into E, never into P. The loss or addition of such a word is therefore
caught by forward_fill_cut alone.

2.2 Self-tests
--------------

Three unit benches check the testbench itself. ``tb_selftest`` checks the CRC
against zlib's check value and against zlib itself on 40,000 running values of
random columns and bytes, the block table and scrambler round trip, the field
checks, the reference model on the draft's interleave examples (including 0b0111
with round size 4 and CH0/CH3 at interleave 4 and 8), the chain model, an ATE to
lane to receiver loop with skew, bit errors, slips and retimes (every packet
must arrive whole with the block lock kept), and the clock offsets.
``tb_ring_selftest`` runs the top-level tests against a behavioural stand-in for
the device ports that acts on whole packets, which checks the harness, the
monitors and the scoreboard before the design is wired. ``tb_bond_selftest`` runs random_traffic through the stand-in ring in x4, with 64
blocks of skew, ATE lanes on clocks of their own and bit errors, so the striping,
the deskew of the monitors and the position-paired latency are checked without
the design's bonding.

2.3 Random traffic
------------------

random_traffic randomizes one command at a time (``ppr_random_cmd``): its kind,
its fault and the fields that shape it. Payloads and channel-select entries are
sized and filled after randomization, because the simulator randomizes slowly
and mishandles constraints on array sizes. The test keeps its own expectation of
the target's tables and registers, so that it can build each packet in the
layout that will be in force when the packet executes, and takes that
expectation from the model again whenever the link is quiet. Expected values
come from the model alone, so a packet built on a wrong expectation (after a bit
error, for example) is still checked, as the layout or format error it becomes.

The kinds and their weights are given below. A fault (CRC, E column, format,
FRAMES, a lane bit error or a length over the limit) is drawn for every packet
command, and none for the episodes. A packet over the limit is a SCAN,
CH-SELECT, RESET or unknown code padded with random columns to 1,033 to 1,100
columns with a good CRC, and half of the unknown codes are then response codes,
which every device forwards.

============== ====== ==================================================================
Kind           Weight Stimulus
============== ====== ==================================================================
SCAN           30     to a group in use, 0xFF, 0xFE or now and then an empty group, C
                      and U at random, at most 160 shifts and one packet of payload
large SCAN     3      the same with as many shifts as 1,024 frames hold, at most 2,048
CH-SELECT      14     one to four groups, the bridge entry or the broadcast entry
RESET          5      TMS or TRST, one in four behind a SCAN with S and U and ahead of a
                      SCAN with C, S and U, one in four ahead of the capture alone
TARGET         6      the device's own ID or another; in the ring a new target
CONFIG         3      an ID that every configured device forwards
unknown code   2      a code outside the command set
CLEAR          4      a CLEAR set
bridge write   10     IR scan, then a DR scan of SCAN (interleave, round size, divider),
                      GROUP, CAPTURE or COMPARE
bridge read    5      the same for IDCODE, SCAN, GROUP, CAPTURE, STATUS, COMPARE or
                      BYPASS, writing back the expected value; a read-only register
                      now and then in two SCANs parked in Pause-DR between them
pin access     2      a write of SCAN, GROUP, CAPTURE or COMPARE, or a read checked
                      against the model, on a quiet link
broadcast      3      episode below
RAW            2      episode below
============== ====== ==================================================================

A broadcast episode starts on a quiet link with the target selected. It writes
the SCAN layout, GROUP and COMPARE mode 1 through the bridge or the pin, writes
the broadcast entry, and sends a shift-only broadcast SCAN as long as the longest
selected chain. Every tile has the chain lengths of tile 1, so afterwards the
selected chains of the set agree. A write of the episode's mode then clears the
results. Once the link is quiet, up to four scan-out faults are armed for the
first of one to three broadcast SCANs. In mode 2 the expected sub-round comes
from copies of the reference tile's chains in the model, each mask bit is 1 with
a probability of 0.9, and one SCAN in six carries a wrong expected bit. COMPARE
is then read through the bridge, whose SCANR the model checks bit for bit, or
one time in eight through the pin, field by field.

A RAW episode runs the code of raw_count, raw_clear or raw_trst on the target,
with the bit errors of the ATE lanes paused, and ends with a CLEAR set and a
BOND set. In the ring the target is D1 or D2, on x1 links only.

Every run holds a broadcast episode and a RAW episode among its first 20
commands, where the build and the setup allow them. It also sends, among its
first 20 commands, a response over the length limit, which every device forwards
whole, and a SCAN over the limit to the target, which the devices ahead of it
forward whole and the target fails. The ATE holds at most 24
packets in its queue, so that ``+TIME_LIMIT_US`` bounds the simulated time of a
run. At the end the SCAN, GROUP and CAPTURE registers of every device are read
through the pin and compared with the model.

Three choices keep the outcome predictable. TIMEOUT of CAPTURE stays at 1,024
scan cycles or more, so that no free-running tile clock can time out. LINK is
never written, because a change needs a BOND set. A split bridge scan parks
only on a read-only register, because the specification does not say whether a
RESET of type TMS passes Update-DR on its way to Test-Logic-Reset.

3 Measurements
==============

Every run prints its figures as ``MEASURE name value unit``. The figures are
given below.

=============================== ======== ===========================================================
Name                            Unit     Meaning
=============================== ======== ===========================================================
forward_latency_min_dN          cycles   shortest latency of a block through device N
forward_latency_max_dN          cycles   longest latency, target at most 24
forward_latency_spread_dN       cycles   longest less shortest latency, target at most 1
forward_blocks_dN               blocks   blocks measured through device N
forward_latency_pending_max_dN  cycles   longest latency of a block forwarded while device N had
                                         an own response pending, reported only
forward_blocks_pending_dN       blocks   blocks measured with a response pending
scan_duty_512                   %        scan-clock duty at 512 channels, D = 2, 1,024-frame
                                         shift-only SCANs on four lanes, target at least 97
scan_duty_512_csu               %        the same with C, S and U in every SCAN, reported only
scan_stalls_256                 gaps     shift edges more than one scan cycle apart at 256
                                         channels, target 0
scan_gap_max_256                cycles   longest gap between shift edges, in scan cycles
bond_skew_past_aligned          sets     BOND sets passed on with one lane 70 blocks late
ate_lane_drift_max              blocks   largest skew the ATE lane clocks added during the run
idle_gap_full_load_dN           blocks   longest run without an IDLE set on the output of device N
                                         in idle_rate
rate_gap_full_load_dN           blocks   the same with re-sent flow words counted as IDLE sets,
                                         target at most 4,096
idle_rate_full_load_dN          ppm      IDLE sets on the output of device N during the stream
flow_rate_full_load_dN          ppm      flow words on the output of device N during the stream
rx_overflows_dN                 events   OVERFLOWS read from STATUS at the end, target 0
rx_level_peak_dN                words    peak RX buffer level from the XOFF level
rx_level_peak_balance_dN        words    peak RX buffer level from words received less words used
rx_level_at_xon_dN              words    level from the XOFF level at the next XON, for comparison
                                         with the XON level of 150 words
xoff_count_dN                   events   XOFF sets from device N
ate_reaction_dN                 ns       time from XOFF at the ATE receiver to the ATE stopping
idle_gap_max_linkL              blocks   largest gap between IDLE blocks on link L
idle_gap_max_linkL_targetD      blocks   the same at full load while device D is targeted, target
                                         below 4,096
idle_deletions_lane1            blocks   IDLE deletions less insertions of lane 1 in
                                         bond_idle_deletion, target the lane-1 drift within 2
deselect_traffic_words          words    record words sent past deselected devices in
                                         deselect_no_xoff
scan_duty_csu_512               %        shift cycles over scan cycles from the first to the last
                                         shift edge of scan_duty_csu, on four lanes, reported only
capture_pP_sS_spacing           periods  largest distance between pulses at PULSES P and SPACING S
capture_pP_sS_high_min          ns       shortest high phase of a capture pulse at P and S
capture_timeout_to_error_word   ns       from scan enable low at a stopped tile to its ERROR word
=============================== ======== ===========================================================

A line with a target ends with ``target`` and the target, for example
``MEASURE scan_duty_512 99.412 % target >=97``.

Forwarding latency is measured on every run and checked against its target in
forward_latency for the devices with no response pending. It is counted in core
cycles of the forwarding device, from the ``rx_clk`` edge that samples the last
bit of a block on the latest lane of its word to the core clock edge that
launches the same block on ``tx_data``. Every block of every forwarded packet is
measured. The reference model pairs each forwarded packet on the output with the
input packet it expects there, so blocks are paired by stream position, also
while an own response is pending. Such blocks are reported apart, because the
target covers only a device with no response pending.

The scan-clock duty is taken at ``chan_clk`` of channel 0 from the first shift
of the third SCAN to the last shift of the last one, over at least 16 SCANs, as
the shift edges counted times the scan cycle over the time between the first
and the last edge.

The RX buffer level cannot be seen at the ports, so it is inferred. The first
estimate starts at 183 words (1,024 words less the XOFF level of 841 free
words) when the device's XOFF leaves it, adds the record columns that reach the
device after that and subtracts the payload the chains shift in. The second
estimate is every record column received less every column shifted, less a full
prefetch FIFO of 512 words. In x1 the ATE sends a quarter of a word per cycle, so
the peak stays far below the four-lane budget.

4 Running
=========

A test runs by name through the test runner with the top-level file list, for
example ``dv/bin/run_test one_lane_e2e dv/top/files.f build/test/one_lane_e2e
+TEST=one_lane_e2e``. The lists ``dv/top/testlist`` and ``dv/top/testlist_lean``
hold one run a line as name, seed and the further arguments of the run, and
``dv/top/files_lean.f`` builds the lean configuration. The argument
``RANDOM_INIT=N`` starts every state of ``ppr_hstap`` at random values drawn
with seed N, by the simulator option that ``tools/tools.mk`` names. The
self-tests run with ``make test-tb_selftest`` and ``make test-tb_ring_selftest``.

``make regress`` runs the lines of ``dv/top/regress_seeds`` on the default build,
a longer sweep of random_traffic seeds and settings outside CI, with the same
runner, so ``JOBS`` sets the number of parallel runs. ``make test`` holds nine
random_traffic lines on the default build and two on the lean build, spread over
x1, x2 and x4, one device and the ring, skew, ATE lane offsets, bit errors and
two random start states. Each stops issuing commands after 60 us of simulated
time, or 30 us in the ring, whose set-up alone takes about 25 us.

``make test`` runs every seed of a unit testbench and every line of the two lists
as a job of its own and starts the jobs longest first, by the processor seconds
given for each in ``dv/bin/durations``. A job that the table does not hold
starts before all others. Every PASS or FAIL line ends with the wall and
processor seconds of the run, and the suite writes the table of its own run to
``build/test/durations``, which replaces the one in ``dv/bin`` when tests are
added or change length. In CI the mutants and the tests run side by side in one
pool of simulator slots, one slot a core, and a waiting test takes a free slot
before a waiting mutant.

``make regress`` runs the seeds kept out of ``make test`` for their run time,
from ``dv/top/testlist_long``, ``dv/top/testlist_lean_long`` and the
``seeds_long`` file of a unit testbench, in the same way. Most tests named there
keep at least one seed in ``make test``. raw_count in the x4 ring (seed 8) is
one of them, and raw_clear and raw_trst still run RAW in the x4 ring in ``make
test``. Five tests run in ``make regress`` alone. idle_rate runs seed 1
(clocks alternating at +100 and -100 ppm) and seed 2 (every hop 200 ppm slower
than the one before it), each a three-device x4 ring at full load for 200,000
words, which took 340 to 400 s of processor time. The tx unit testbench in
``make test`` checks the IDLE spacing of the device's own responses, on which
idle_rate depends. idle_gap_ring, a three-device x4 ring at full load, took 140
to 225 s, and layout_sweep walks every interleave against four round sizes for
the functional bins. bridge_moves and scan_kinds were written for functional
bins that no other run hit, and run in both builds.

The plusargs are listed below.

=================== ============================================================
Plusarg             Effect
=================== ============================================================
+TEST=name          test to run, one_lane_e2e by default
+SEED=n             seed of the testbench's random numbers
+RING=0 or 1        single device or ring, where the build forwards
+MAX_CYCLES=n       watchdog in ATE cycles
+VERBOSE=n          1 for lock and error hold events, 2 for every packet
+COMMANDS=n         commands of random_traffic, 100 by default
+TIME_LIMIT_US=n    random_traffic issues no command after n us of simulated time
+BIT_ERRORS=n       random bit errors per 10^9 bits on every ATE lane
+FREE_CLOCKS=0 or 1 tile functional clocks of random_traffic free-running after
                    the set-up, 1 by default
+STANDIN=1          random_traffic against the stand-in: no RAW, no scan-out
                    faults, divider and SE settle at their reset values
+SCANS=n            SCANs per phase of forward_latency
+COUNT=n            COUNT of the RAW in raw_count, 1 by default
+WORDS=n            words of the forwarded stream of idle_rate, 200,000 by default
+HOP_PPM=n          every device n ppm slower than the transmitter before it in
                    idle_rate, instead of clocks alternating at +100 and -100 ppm
+QUIET_TIMEOUT=n     upper limit in ATE cycles of every wait for the devices
=================== ============================================================

Under Verilator the testbench builds with ``--binary --timing`` and the CRC
library linked in, and runs with ``+verilator+error+limit+`` set high, because
Verilator otherwise stops at the first ``$error``.

5 Formal proofs
===============

Each SymbiYosys job under ``formal/`` has a harness module that instantiates
the unit, starts it in reset and states the property as immediate assertions.
A job of mode prove runs ``abc pdr``, whose PASS is an unbounded proof. A job
of mode bmc runs ``abc bmc3`` and checks every trace from reset up to its stated
depth, so its PASS is a bounded result and is reported with the depth, never as
a proof. ``formal/run_formal`` fails on any other status, on a run past
``FORMAL_TIMEOUT`` (900 s by default, 1,800 s in ``make formal-long``) and on
a job of neither mode. Jobs with
several clocks run with ``multiclock on``. ``make formal`` runs the short jobs
in CI, and ``make formal-long`` runs the long ones outside it.

The async FIFO, clock mux and TAP jobs read the RTL with ``FORMAL`` defined.
The other jobs also define ``SYNTHESIS``, which leaves out the assertion
sections of the RTL, because the prover reads neither their X checks nor their
multi-cycle sequences. Their properties are written a second time as
concurrent assertions at the end of each unit, and the unit testbenches
(deskew_fifo, forward, scan_dist, cmd, rx_buffer and tap) run them in simulation.

In the tap_reset job every flop clocked by TCK is mapped
(``formal/tap_reset/race_map.v``) so that each of its bits takes the value of
its input in the step before the edge or in the step before that, as the
prover picks, which is how a flop can settle when its input changes inside
its setup and hold window. TCK holds each level for at least two steps and
TMS and TDI change only on its rising edge, so only the TAP reset, free at
every step, meets a TCK edge.

5.1 Results
-----------

The jobs, their sizes and their results are listed below. Times are wall
seconds, with the engine given one core. Every long job but
clock_mux_race was run on a revision before the changes to the tile clock
switch and the capture controller, whose files none of them reads, each on one core beside other
runs. The short jobs run in CI. forward_order checks words of P inside an open packet as well.

=============================== ============================ ============================= ======== ======= ===== ========
Job                             Unit                         Sizes                         Engine   Result  Depth Time, s
=============================== ============================ ============================= ======== ======= ===== ========
async_fifo (2 tasks)            ``ppr_async_fifo``           DEPTH 4, 4-bit words          abc pdr  proved  none  12, 12
clock_mux (2 tasks)             ``ppr_clock_mux``            one bit                       abc pdr  proved  none  2, 1
tap_fsm                         ``ppr_tap_fsm``              full                          abc pdr  proved  none  1
deskew_fifo                     ``ppr_deskew_fifo``          DEPTH 4, 4-bit entries        abc pdr  proved  none  822
deskew_fifo_order               ``ppr_deskew_fifo``          DEPTH 4, 4-bit entries        abc pdr  proved  none  2,287
forward                         ``ppr_forward``              FIFO of 4 words               abc pdr  proved  none  2
forward_order                   ``ppr_forward``              FIFO of 4 words               abc bmc3 bounded 12    923
shift_sequencer (2 tasks)       ``ppr_scan_shift_sequencer`` lean build, shift FIFO of 4,  abc pdr  proved  none  4, 4
                                                             Cycle-Count 1 to 7, channel
                                                             0 or 511
shift_sequencer_order (2 tasks) ``ppr_scan_shift_sequencer`` as above                      abc bmc3 bounded 27    213, 200
fail_reclaim                    ``ppr_rx_buffer_write``      store of 4 words, bit 0 of    abc bmc3 bounded 11    553
                                                             each column
fail_hold                       ``ppr_cmd_exec``             default build, full widths    abc bmc3 bounded 20    204
tap_reset                       ``ppr_tap``, ``ppr_regs``    default build, pin queue of 4 abc bmc3 bounded 40    181
clock_mux_race (2 tasks)        ``ppr_clock_mux``            one bit                       abc pdr  failed  7, 3  1, 1
=============================== ============================ ============================= ======== ======= ===== ========

The short jobs of ``make formal`` are async_fifo, clock_mux, tap_fsm, forward
and shift_sequencer, which took about 40 s together, the two async_fifo tasks
most of it. The others run in ``make formal-long``. On a revision before
the tile clock switch changes they ran in several calls beside other runs, the longest 2,287 s.

deskew_fifo_order is proved by ``abc pdr`` in 700 to 900 s on one core of a
busy machine. The other two order jobs and the two jobs on failed records
are bounded because ``abc pdr`` gave no answer on them. forward_order and the
first task of shift_sequencer_order ran 900 s each, and fail_reclaim and
fail_hold about 600 s each, before they were stopped. k-induction (smtbmc with
yices) gave no answer within 900 s on forward_order or deskew_fifo_order
either. Each bounded depth is the largest that finished
within about five minutes on one core when it was set, though forward_order,
with its wider harness, now takes about 15 minutes at depth 12. Each depth
counts clock cycles from the
first cycle of reset. A depth of 12 lets at most eleven items into the
forwarder. A depth of 27 covers about twelve scan cycles at the smallest
divider, so only SCANs of a few shifts, and fewer scan cycles at larger
dividers. A depth of 11
gives at most ten record writes, and the words of the last three have not
left the write side by the last step, so only a few records pass through the
store of four words. A depth of 20 lets at most nineteen beats into the
executor, and a SCAN checked against the layout takes several of those
cycles.
The depth of tap_reset counts solver steps, at least four to a TCK cycle.
The pin queue opens at step 25 at the earliest, so a depth of 40 leaves about
three TCK cycles with the queue open, in which writes held from before the
opening can enter as well as the write of an Update-DR.

5.2 Properties
--------------

The properties of each job and their simulation counterparts are given below.

====================== ======================================================= ==================================
Job                    Property                                                Simulation counterpart
====================== ======================================================= ==================================
async_fifo             with and without the read-side hold: never over DEPTH   occupancy and empty-read
                       words, no read when empty, and every word read in push  assertions of the unit, order by
                       order (each word carries its push number)               the unit testbench's scoreboard
clock_mux              with either reset state and both clocks free: the two   ``!(held0 && held1)`` on either
                       gate latches never pass together, the output rises only clock, the common_sync clock
                       with a clock and falls only with the clock that raised  bench
                       it or at a reset that cuts a side that resets off, no
                       side passes in reset but a clk0 side that resets on,
                       which passes whole clk0 pulses from the first low clk0,
                       clk1 passes only after ``clk1_taken`` and exactly when
                       it was high at the rising edge, and a steady select is
                       followed once both clocks have given two rising edges
tap_fsm                the state follows an independent copy of the IEEE       five TMS-high steps reach
                       1149.1 state table, and five TMS-high steps reach       Test-Logic-Reset
                       Test-Logic-Reset from any state
deskew_fifo            no overflow and no underflow: at most DEPTH + 5 entries ``a_drop_when_full``,
                       held, head and next shown only over held entries,       ``a_entries_conserved``
                       ``overflow`` raised only for a write made with DEPTH
                       entries held, and a held entry at the head within four
                       cycles
deskew_fifo_order      each write not flagged by ``overflow`` carries its      ``a_tracked_in_order``
                       number among such writes, and head and next always
                       equal the count of entries popped and its successor, so
                       no entry is lost, repeated or reordered
forward                the link sends nothing while ``fifo_free`` is 0: no     ``a_no_drop``,
                       queued item is dropped, the items held equal those      ``a_open_word_pushed``
                       pushed less those sent, at most 6 are held, a held item
                       is on the output within three cycles, and every word
                       inside an open forwarded packet is pushed as a word,
                       with its own columns when all are forwarded and none is
                       a T (P columns included)
forward_order          the item numbered by a free constant is the next item   ``a_tracked_item_at_head``,
                       out once those ahead have left, its close word (if any) ``a_tracked_close``
                       goes out once ahead of it, and its own word goes out
                       once with its content
shift_sequencer        a vector is taken only from a non-empty FIFO, and the   ``a_enable_at_boundary``,
                       channel enable, scan pulse enable, scan data and tile   ``a_data_at_boundary``,
                       scan enable change only at the edge that opens a scan   ``a_tiles_at_boundary``,
                       cycle, so the scan clock pauses on whole cycles only;   ``a_sample_at_shift_edge``
                       the scan outputs are sampled at the core edge of every
                       shift edge and at no other
shift_sequencer_order  every vector taken gives exactly one shift edge, in     ``a_vector_edge``,
                       the next scan cycle, with its own bit and on a          ``a_edge_has_vector``,
                       selected channel only; no shift edge comes without a    ``a_exact_shift_count`` and
                       vector; the vector the sequencer tags as the last of a  ``a_last_vector_matches``
                       SCAN is the Cycle-Count-th of that SCAN
fail_reclaim           no column between the read point and the commit point   the write-side assertions on a
                       belongs to a record whose verdict is FAIL or DROP, so   new record and a failed close,
                       the store never offers such a record to the reader      and the rx_buffer scoreboard
fail_hold              no SCAN with C or U in its ICSU nibble goes to the scan the assertion on poisoned slots
                       engine or the bridge while a FAIL marker is ahead of it at the end of ``ppr_cmd_exec``
                       in the record stream with no CLEAR marker between
tap_reset              with a TAP reset at any step: the binary and Gray write ``a_pin_queue_gray``,
                       pointers of the pin-write queue agree, the read pointer ``a_pin_entry_whole``,
                       never passes the write pointer, the core applies only   ``a_pin_send_whole`` and
                       whole writes and the mirror holds only reset values and ``a_no_overflow`` of the queue
                       whole writes
====================== ======================================================= ==================================

The harnesses leave parts of the block out, as listed below.

* clock_mux: the clock gate cell is its simulation model, whose latch follows
  its enable in every step with its pin low, and every flop takes the value
  that its input had in the step before its edge. A select that changes in
  the step of a clock edge is therefore never taken by one flop and
  missed by another, and the proof says nothing about that race. The harness
  flops run on the solver step.
* clock_mux_race: the clock_mux harness with every flop of the switch mapped
  as in tap_reset, so that it may take the old or the new value of an input
  that changed in the step before its edge. It fails in both tasks, at steps
  7 and 3, with both gate latches passing: a select that flips back near a
  clk0 edge is taken by ``request0`` and missed by ``busy0``, and a select
  that changes between two nearly coincident edges is taken by both sides.
  This is a known issue of the README, and ``make formal-long`` fails on it.
* deskew_fifo: the register file macro is replaced by a model of its first
  four rows (``formal/deskew_fifo``) that returns a free value for a read of the
  row written at the same edge and for a row past the four. The RAM wrapper is
  the real one.
* forward: column data is cut to one free bit a column, which the queue moves
  as it moves the other 31, and the link stops once ``fifo_free`` is 0, which
  XOFF ensures at full size. The items are taken where they enter the queue, so
  the column walk that chooses which columns pass is not covered, and simulation
  alone checks it.
* shift_sequencer: the lean build, without capture controllers, with the
  settings held for the whole run and the channel tracked fixed per task (0 and
  511). The clock gate cell is left out, and a channel clock edge is taken as
  the scan pulse enable and the channel enable high together. A SCAN's vectors
  are pushed after it reaches the head of the queue. The LSB-first placement of
  payload bits into vectors is made upstream of the sequencer, by extraction
  and expansion, and the scan_dist and scan testbenches check it. The proof
  shows that the sequencer hands the vectors to each selected channel in FIFO
  order, one per shift edge, and that the scan outputs are sampled at the core
  edge of every shift edge of the tracked channel and at no edge without a
  shift.
* fail_reclaim: the write side alone, with a store of four words. The verdict
  of each record is chosen freely at its S column and bound to that choice, and
  every column of a record that will fail carries a 1 in bit 0, which neither
  marker column has. The other data bits are held at 0, because the write side
  moves them with bit 0 and never decodes them. The banks are replaced by a
  shadow of bit 0 of every column, written as the write side writes a word. The
  reader is a free read point that moves up to the commit point by at most one
  word a cycle. The ingress rules that the write side relies on are assumed:
  one S column a word, a verdict only for an open or starting record, a CLEAR
  that ends the open record with DROP, and a new record only once the open one
  has its verdict.
* fail_hold: the executor at full widths with every input other than the reset
  free, and a record stream framed as the RX buffer delivers it (records whole,
  markers as single beats). The harness tags each header entering the record
  queue in a shadow of the queue.
* tap_reset: the pin TAP and the register file of the default build, with no
  bridge writes and no RESET of type TRST, whose reset reaches the TCK side
  as ``trst_n`` does. The controller starts in any state but Update-DR and
  writes each register only with a pattern of its own, so a write put together
  from two writes or from a stale slot shows as a value that is not its
  register's. The core side starts in reset, and the queue opens at step 25 at
  the earliest.

Each harness of the async FIFO and TAP jobs was run once against a copy of
its unit with a planted fault, and each such run failed. The same was done for
the other jobs with copies kept under ``build/``, with the outcomes below.
These faults are deliberate test bugs. The clock_mux faults were each run in
both tasks, and a fault on the clk0 side fails only the task whose reset state
builds that side.

====================== ================================================= ===================================
Job                    Planted fault                                     Outcome
====================== ================================================= ===================================
clock_mux              the clk1 gate pin without ``rst_n``               FAIL at step 0, both latches
                                                                         passing (clk0 on in reset) or output
                                                                         high in reset (clk0 off)
clock_mux              ``ask1`` without the busy flag of clk0            FAIL at steps 3 and 4, both latches
                                                                         passing
clock_mux              ``busy1`` cleared with its request                FAIL at steps 9 and 6, both latches
                                                                         passing
clock_mux              the clk0 gate pin with ``rst_n`` when clk0 resets FAIL at step 1, a partial clk0 pulse
                       on                                                at the release
clock_mux              ``request0`` reset to 0 when clk0 resets on       FAIL at step 1, output not clk0 in
                                                                         reset
clock_mux              ``request0`` reset to 1 when clk0 resets off      FAIL at step 1, an output edge at the
                                                                         release
clock_mux              ``clk1_taken`` taken from ``busy1``               FAIL at steps 9 and 6, taken flag
clock_mux              ``busy1`` held once set                           FAIL at steps 12 and 9, switch never
                                                                         completes
deskew_fifo            the RAM taken as full at DEPTH + 1 entries        FAIL at step 11, over DEPTH + 5 held
deskew_fifo_order      the two RAM banks swapped in the landing order    FAIL of the engine at frame 9, job
                                                                         ERROR (see below)
forward                ``fifo_free`` one word above the true count       FAIL at step 8, queued item dropped
forward_order          an item passing the RAM while one item is still   FAIL at step 6, tracked word
                       in it
shift_sequencer        a vector taken in every cycle of a planned shift  FAIL at step 6, scan data moved
                                                                         inside a scan cycle
shift_sequencer        the sample strobe one core cycle ahead of the     FAIL at step 4, sample without a
                       shift edge                                        shift edge
shift_sequencer_order  the last shift of a SCAN planned one vector early FAIL at step 6, last-vector tag
fail_reclaim           the shared word of a reclaimed record rebuilt     FAIL at step 5, column of a failed record
                       from the assembly word instead of its snapshot
fail_hold              a FAIL marker that leaves the error hold as it    FAIL at step 7, SCAN with C or U
                       is                                                behind the marker
tap_reset              the push, the LINK mirror and the held writes     FAIL at step 29, Gray write pointer
                       taken through logic from flops that the TAP reset one ahead of the binary one
                       clears
====================== ================================================= ===================================

The planted fault of fail_hold also trips the assertion on poisoned slots in
the cmd testbench, on both seeds that were run.

In the deskew_fifo_order run the trace of the failure could not be converted by
the witness tool of SymbiYosys, which stopped with an error, so the job ended in
ERROR rather than FAIL. ``run_formal`` counts both as a failure.

5.3 Failed records
------------------

The rule that a packet whose CRC fails never fires Update or Capture (check 2 of
section 1.6) is split into two jobs. fail_reclaim shows on the write side of
the RX buffer that a record closed with a failed verdict (CRC mismatch, E
column, framing or format error) or a DROP never reaches the committed part of
the store, so such a record leaves the RX buffer at most as its FAIL marker.
fail_hold shows that the executor starts no SCAN with C or U from a record that
follows a FAIL marker until a CLEAR marker ends the error hold. fail_hold
covers the records behind the marker and relies on fail_reclaim for the failed
record itself, which never appears in the stream as a record. A failed record
whose marker is left out follows a FAIL marker with no CLEAR between, so the
hold of that marker covers the records behind it. The links below remain
without proof.

* The reader, the banks and the prefetch FIFO are taken to pass exactly the
  committed columns, in order, as records and markers framed by their headers.
  fail_hold assumes this framing and the assertions of ``ppr_rx_buffer`` and
  ``ppr_rx_buffer_read`` check it in simulation.
* The ingress is taken to give a failed verdict for every CRC mismatch, E
  column, framing or format error, and to close the open record before the next
  S column. The last rule is an assertion of ``ppr_rx_buffer_write``, and the
  cmd and rx_buffer testbenches run it.

Both jobs are bounded, so neither is a proof of the rule.

6 Mutants
=========

``make mutants`` applies each one-line fault of ``dv/mutants/mutants.tsv`` to
a copy of the sources and runs the unit test named in its row, or the
top-level test, for every unit listed in ``dv/mutants/enabled_units``, which
holds all ten RTL folders. The faults are deliberate test bugs and never a switch of the
product. Every part of the block holds at least three rows, drawn with
``shuf`` from a committed seed, half of them in control logic. A row that
survives its test needs a new check, a proof that it is equivalent, or a
written waiver, and at most two rows are waived. ``dv/mutants/README.rst``
gives the rules, the parts and the proofs.

The figures of the table, from one local run of ``.ci/run`` on the present
RTL, are given below.

==================== =====
Outcome              Rows
==================== =====
killed               82
proved equivalent    15
waived               2
other survivors      0
total                101
==================== =====

Rows m005, m010, m013, m018 and m019 left the table, because their mutants
do not build or the lines they were drawn on are gone, and
``dv/mutants/removed`` gives the reason of each. Rows m084 to m089 were drawn
on the lines of the framer and the command ingress that the lost-start rules
changed (``draw_mutants --since``), and rows m090 to m094 on the lines of the
transmit arbiter and the forwarder that the received flow state and the close
in a split word changed. In CI the mutants share the simulator slots with
``make test``.

A proof of a surviving row is a function of the files that it reads, so
``dv/mutants/proved`` records every proof of ``dv/mutants/equivalent`` with a
key of its inputs: the row, the method, the package, every RTL file of the
unit and of ``rtl/common``, the models and stubs of the proof, the proof
scripts and the version lines of both provers. ``make mutants`` keeps a proof
whose key is recorded and reports the row as ``survived, proved equivalent
(kept proof)``, and runs the proof again when any of those inputs differ.
``make mutant-proofs`` runs every proof afresh and writes the file, and it
fails when a row is not proved. On two loaded cores the proofs had taken up to
989 s each (m057), about 25 minutes of processor time in all, which CI no
longer spends while the units are unchanged. The file was last written on the
present RTL, where all twelve rows were proved.

7 Netlists
==========

The netlists of synthesis and layout are checked against the RTL by
equivalence proofs and by top-level tests run on the gates. Both run outside
CI. The commands of the tools are kept in ``tools/``.

7.1 Equivalence
---------------

Synthesis keeps the 17 units below ``ppr_hstap`` as modules of the netlist,
each with the ports of its RTL, and moves no logic across their borders. This
is the netlist that ``make synth`` writes and that the layout starts from.
``make eqcheck`` synthesizes each build again, with the inner stages of the
run written beside the netlist, which leaves the netlist unchanged, and makes
the proofs below.

1. Each module that the top module instantiates is proved equal to the RTL of
   its unit.
2. The top module is proved equal to the top RTL, with every unit a black box
   in both designs, compared at its pins.
3. The routed netlist is proved equal to the netlist that its layout started
   from.

The first two together prove the netlist equal to the RTL, because every box of
the second proof stands for a module that the first proves equal to its unit.
The RTL is read into a reference of word-level cells. The RAM macros and the
clock gate cell are cells in both designs and are compared at their pins.
Every bit of an input named ``*clk`` or ``tck`` is a clock. With several
clocks the proof does not look for glitches on clocks and resets, and it takes
an X of the RTL as free, so the netlist may give it any value. Registers need
not pair one to one, and each power-up state of the netlist must act as some
power-up state of the RTL. A proof counts only when the checker ends with a
pass. A difference, a time-out or any other end fails the target.

A unit with several instances is built where each instance stands and can be
written in variants, which are proved one by one against the same RTL. In both
builds the four lanes gave ``ppr_lane_rx`` to ``ppr_lane_rx$3``, and the six
reset synchronizers of the top level gave three variants of
``ppr_reset_sync`` on the release revision and in the lean build of the
present one, and two in its default build.
The pulse queue of the top level is written as
``ppr_pulse_queue__10481967$1``, because it is given parameters. The reset
synchronizers and pulse queues inside other units are kept as modules too, and
are proved as part of the unit around them.

The synthesis tool refuses a black box that is given a type parameter, so the
proof of the top module reads a copy of ``ppr_hstap.sv`` in which the unit
instances take no parameters. Every unit takes the values that the top level
gives it as its defaults (the package types and ``CFG_BUILD``), and the script
checks each value dropped against the default in the unit's header before the
copy is read. The unit proofs confirm it, since each unit module is built with
the values of the top level and proved against the unit with its defaults.

The command unit (``ppr_cmd``) is proved from its reset, with ``core_rst_n``
held low for one core clock cycle, and its claim holds from the end of that
reset. Synthesis recodes the state machines of the unit, and without the reset
the checker found no relation between the registers of the two designs and
ended without an answer in both builds when the unit was synthesized apart,
because a power-up state outside the codes of the RTL cannot be ruled out. In
the block the unit's reset is the synchronized core reset, so the claim for
the whole holds once ``core_rst_n`` has been asserted. Every other proof holds
from any power-up state.

On the present revision one call of ``make eqcheck`` proved all 47 steps in
both builds in about 24 minutes, each unit proof within 232 s and 2.05 GB and
each routed netlist against its layout netlist in 19 s and 1.43 GB. It ran
beside ``make coverage`` and ``make gls``. The default netlist holds two
variants of the reset synchronizer and the lean netlist three. The table below gives every proof of one
call of ``make eqcheck`` on the release revision, with
the cells of each module as synthesis reports them (without those of the
modules below it), the wall time of the proof and the peak memory that the
checker reports. A number in parentheses counts the variants of a unit, and
their row gives the range of their cells and the longest of their proofs. The
proofs ran one at a time with the default four threads and 10 GB budget, on
four cores of a machine that ran synthesis, gate-level runs and a formal job
beside them. No stages guide the unit proofs, because the stages of the whole block
name the registers from the top level.

====================== ============== ===================== ============== ======================
Module                 Default cells  Default result        Lean cells     Lean result
====================== ============== ===================== ============== ======================
``ppr_bridge``                  8,852 proved, 2 s, 0.21 GB           8,878 proved, 2 s, 0.22 GB
``ppr_cmd``                    21,840 proved, 31 s, 0.81 GB         21,699 proved, 28 s, 0.70 GB
``ppr_deskew``                 18,671 proved, 9 s, 0.43 GB          19,164 proved, 10 s, 0.43 GB
``ppr_forward``                 4,410 proved, 1 s, 0.17 GB           6,761 proved, 1 s, 0.14 GB
``ppr_framer``                  7,786 proved, 1 s, 0.22 GB           7,789 proved, 1 s, 0.21 GB
``ppr_lane_rx`` (4)    6,710 to 6,737 proved, 2 s, 0.20 GB  6,597 to 6,640 proved, 2 s, 0.19 GB
``ppr_pulse_queue``                40 proved, 1 s, 0.15 GB              41 proved, 0 s, 0.14 GB
``ppr_regs``                    8,366 proved, 1 s, 0.22 GB           8,342 proved, 2 s, 0.22 GB
``ppr_reset_sync`` (3)              5 proved, 1 s, 0.15 GB               5 proved, 1 s, 0.15 GB
``ppr_resp_buffer``             7,304 proved, 1 s, 0.17 GB           6,286 proved, 1 s, 0.17 GB
``ppr_resp_mux``                  323 proved, 0 s, 0.15 GB             325 proved, 0 s, 0.14 GB
``ppr_rx_buffer``              48,782 proved, 13 s, 0.78 GB         49,550 proved, 18 s, 0.64 GB
``ppr_scan_collect``           87,951 proved, 10 s, 0.66 GB         78,883 proved, 14 s, 0.69 GB
``ppr_scan_dist``              90,835 proved, 28 s, 0.94 GB         83,511 proved, 78 s, 0.88 GB
``ppr_status``                    281 proved, 0 s, 0.14 GB             279 proved, 0 s, 0.14 GB
``ppr_tap``                     5,005 proved, 0 s, 0.18 GB           4,973 proved, 1 s, 0.18 GB
``ppr_tx``                     18,863 proved, 7 s, 0.64 GB          17,316 proved, 6 s, 0.58 GB
top module                         11 proved, 1 s, 0.15 GB              10 proved, 1 s, 0.19 GB
====================== ============== ===================== ============== ======================

The call took 12 min 2 s for both builds with a peak of 3.1 GB, which came
from synthesis, and no proof took more than 1 GB. It proved 48 steps: every
unit module and the top module of each build, and each routed netlist
against the netlist that its layout started from (9 s and 1.36 GB default,
9 s and 1.30 GB lean). The layouts of ``make pnr`` (Layout,
section 5.8) started from the netlists that ``make synth`` and ``make
eqcheck`` write, byte for byte, so the chain from the RTL to each routed
netlist is proved by the target itself. ``make eqcheck`` checks that identity
before it runs the routed step.

The whole netlist was also proved in one run against the reference of the
whole RTL, with the stages as hints (``EQ_WHOLE=1``), on an earlier revision of
the RTL (358,295 cells, default build). It ended without an answer after
1,783 s of its 1,800 s budget, with 8 compare points undecided and a peak of
2.6 GB, and was not run on the release revision.

As checks of the method, one AND gate of a unit module and one of the top
module were each changed to an OR gate, and one AND gate of each of two routed
netlists was changed in the same way, on earlier revisions of the RTL. Every
one of those proofs ended without a pass. With the stages written, synthesis
gave the same default netlist byte for byte as without them. The routed
netlists hold fewer registers than the layout netlists, because the floorplan
step of the layout removes instances that drive no load.

7.2 Gate-level tests
--------------------

``make gls`` runs top-level tests on the netlist of ``make synth`` and then on
the routed netlist, in place of the RTL. The netlist runs on the PDK's Verilog
models of the standard cells, without their specify blocks, and on the models
of the RAM macros in ``rtl/common/macros``. Every flop starts unknown, so only
the resets bring the design out of X. The harness builds one device
(``PPR_TB_ONE_DEVICE``) and every test runs without the ring, because the
default netlist took up to 2.3 GB in the simulator for one device, and a
three-device run was killed for lack of memory on the shared machine.
``GLS_BUILD`` selects the build and ``GLS_TESTS`` the tests, as name and seed
of a line of the test list (one_lane_e2e seed 1 and raw_clear seed 2 in the
default build, one_lane_e2e seed 1 and random_traffic seed 5 in the lean one).

The wrapper ``ppr_gls_device`` takes the place of ``ppr_hstap`` in the harness
and adds the reset check. Once every reset input has been low and the core
reset has been high for 64 core cycles, it checks every 256 core cycles and at
the end of the run that every control flop of the netlist is known, and that
``tx_data``, ``tdo_en``, ``chan_clk``, ``tile_scan_en`` and
``tile_scan_update`` are known. A control flop is a flop with an asynchronous
reset outside the data registers of ``dv/gls/data_registers``, each listed with
its reason. A device that never reaches the check fails, and the names of
unknown control flops go to the log and to a file beside it. The test itself
runs with all its own checks.

``dv/bin/gls_flops`` lists the flops from the netlist before the run. It reads
the synthesized netlist, which keeps the 17 units as modules, and the routed
netlist, which the layout flattens. In the first it walks the unit instances
from the top module and names each flop by its instance path. A reset pin on a
port of a unit module is followed to the net that the instance above connects,
because one module can be placed with a driven reset in one place and a tied
one in another. The router writes the path of a unit with a slash, which is
read as a dot, so the names of ``dv/gls/data_registers`` match the same flops
in both forms. A flop whose name carries the asynchronous set or reset that
synthesis gave it (``$_DFF_PN0_``, ``$_DFFE_PN1P_`` and the like) counts as a
control flop even when its pins are tied high, so that a reset lost in a later
step fails the run rather than moving the flop to the data flops. In the
netlists below every flop with such a name has a driven set or reset pin, and
every other flop has both pins tied high. A register of the list that matches
no flop is reported. It fails nothing, because its flops would then be checked
as control flops, and the lean build has no flops of ``blk_plain``.

The runs of the table below are of the release revision. The synthesized
netlists are those that ``make eqcheck`` proved equal to the RTL (section 7.1),
and each routed netlist comes from a layout that started from the same netlist,
byte for byte. The flops of each netlist are counted below.

=================== ========== ============= =============== ================
Netlist             Flops      Control flops Data registers  Module instances
                                             with a reset
=================== ========== ============= =============== ================
default, synthesis  91,207     21,509        1,597           76
default, routed     90,836     21,387        1,593           flat
lean, synthesis     86,960     18,779        1,333           44
lean, routed        85,590     18,301        1,329           flat
=================== ========== ============= =============== ================

The layout drops 371 flops of the default netlist, 122 of them control flops,
and 1,370 flops of the lean netlist, 478 of them control flops. Most are bits
of the forward and frame words of the command ingress, the executor's SCAN
descriptor and the RX buffer's free count, and the ``lock_lost`` flag of each
lane. Every control flop of a routed netlist is a control flop of the
synthesized one, under the same name.

On the present revision the same eight runs passed with every control flop
known at every check: 21,785 control flops of the synthesized default netlist,
21,701 of the routed one, 18,985 of the synthesized lean netlist and 18,525 of
the routed one. The shift sequencer loads its shift count from the queue head
in every idle cycle and that count less one a cycle later, and the tiles of an
owed update on every plan, an empty head included, so these three registers are listed in
``dv/gls/data_registers``. Without those three lines, raw_clear on the
synthesized default netlist has the 32 flops of the two counts unknown at its
checks, and update tiles 0 and 1 as well at the end.
The table below gives every run of the release revision with
its wall and processor time, on a machine shared with an equivalence run and a
formal job. The runs of the default build
are those of one call of
``make gls``, and those of the lean build of one call of ``make gls
GLS_BUILD=lean``. Every run passed its own checks, found every control flop
and control output known at each check, and ended with ``TEST PASSED``.

======================== =========== =================================== =============
Test                     Netlist     Result                              Wall, CPU
======================== =========== =================================== =============
one_lane_e2e seed 1      default     pass, 21,509 control flops known    12 s, 23 s
                         synthesis   at each of 12 checks
raw_clear seed 2         default     pass, 21,509 control flops known    35 s, 54 s
(x4, 64 blocks of skew)  synthesis   at each of 32 checks
one_lane_e2e seed 1      default     pass, 21,387 control flops known    20 s, 38 s
                         routed      at each of 12 checks
raw_clear seed 2         default     pass, 21,387 control flops known    52 s, 76 s
                         routed      at each of 32 checks
one_lane_e2e seed 1      lean        pass, 18,779 control flops known    33 s, 33 s
                         synthesis   at each of 12 checks
random_traffic seed 5    lean        pass, 18,779 control flops known    184 s, 181 s
(x4, 80 commands, bit    synthesis   at each of 110 checks
errors)
one_lane_e2e seed 1      lean        pass, 18,301 control flops known    27 s, 27 s
                         routed      at each of 12 checks
random_traffic seed 5    lean        pass, 18,301 control flops known    190 s, 190 s
                         routed      at each of 110 checks
======================== =========== =================================== =============

As a check of the check, the reset pin of one counter flop
(``u_regs.snap_count_q[0]``) was tied high in a copy of each default netlist
of the release revision, and ``make gls GLS_TESTS=one_lane_e2e/1`` was run on
the two copies. Both runs failed, as the table below shows. The flop stays
on the list of control flops by its name, and without that rule it would have
moved to the data flops. At the first check the counter, the STATUS and
COMPARE snapshot registers that it gates and the flag ``snap_due_q`` were
unknown, 1,020 control flops in all, and 1,023 by the end of the run.

======================== =========== =================================== =============
Test                     Netlist     Result                              Wall, CPU
======================== =========== =================================== =============
one_lane_e2e seed 1      default     fail, 1,020 to 1,023 control flops  17 s, 58 s
                         synthesis,  unknown at each of 12 checks
                         reset tied
one_lane_e2e seed 1      default     fail, 1,020 to 1,023 control flops  18 s, 47 s
                         routed,     unknown at each of 12 checks
                         reset tied
======================== =========== =================================== =============

A routed netlist runs without its delays, as the synthesized one does.

The scan extractor (``u_scan_dist.u_extract``) keeps a head word whose fields
are listed in part as data. When the extractor pops its last head word while
the executor's beat FIFO (``u_cmd.u_exec.u_records.beat_q``, a data array
without reset) is empty, it clears ``head_q.valid`` and loads the other head
fields and ``ptr_q`` from the idle output of the FIFO. That output is an entry
not yet written since reset. On the flat netlists raw_clear left
``head_q.last`` and ``ptr_q[7:5]`` unknown at 9 of its 32 checks, and a trace
of the netlist led from each of them back to the ``last`` and ``col_valid``
bits of that entry. On the netlists that keep the units, ``head_q.first`` and
the low column ``head_q.lo`` (``head_q[4]`` and ``head_q[2:0]``) were unknown
as well, at 9 of the 32 checks of the synthesized netlist from 10.7 ms to
15.9 ms of simulated time, and the routed netlist left the same four flops
unknown. An RTL run of the same test with
the same seed holds ``head_q.first`` and ``head_q.last`` unknown from 10.2 ms
to 16.2 ms. ``head_q.lo`` and ``ptr_q`` stay known in the RTL only because
their search for the first valid column takes an unknown ``col_valid`` bit as
false. No logic reads these fields while ``head_q.valid`` is low, and
``ptr_q`` is loaded again as a beat enters the head, so they are listed as data
and no RTL change was made. ``head_q.valid`` remains a control flop.

The RX buffer read window (``u_rx_buffer.u_read.window_q``) and the check input
of the executor (``u_cmd.u_exec.u_check.check_in_q``) hold unknown values in
the RTL as well. Dumps of one_lane_e2e seed 1 in the RTL and in the netlist
show the window unknown after reset and between records over the same spans,
and a trace of the netlist leads back to an entry of the read chunk FIFO not
yet written, which the window takes into its columns beyond ``count_q``. The
RTL holds 51 of the 277 bits of ``check_in_q`` unknown for most of that run,
and each bit sampled (one in nine) is unknown in the netlist exactly where it
is in the RTL.

The layout check pipeline (``u_cmd.u_exec.u_check.u_layout``) takes the header
fields in every cycle, and between checks they come from an entry of the
executor's header queue (``u_cmd.u_exec.u_records.header_q``) that may not have
been written since reset. Its registers of round counts and sizes, slot size,
partial products, product and frame counts then hold unknown values, as in the
RTL, and are listed as data. Its bad flags are held set and its triple flags
clear while no check is in progress, so these flags and ``pass`` count as
control flops in the runs above.

8 Coverage
==========

8.1 Line and branch coverage
----------------------------

The simulator counts no line or branch coverage, so ``make coverage`` measures it
under Verilator. Each testbench is verilated once with ``--coverage-line``, which
also counts branches, and compiled once, and that model then runs every seed
given for it. The top-level model of a build takes the test name and the seed as
plusargs (``+TEST``, ``+SEED`` and Verilator's own seed), so one model serves
every top-level run of its build. The target runs every seed of each unit
testbench (``COV_UNITS``, every unit testbench but the self-tests) and the
top-level runs named in ``COV_TOP`` and ``COV_TOP_LEAN`` (as name and seed of a
line of the test list or its long list), merges the data of the passing runs and
prints the lines and branches hit for each unit folder of ``rtl/`` and for each
build. A point of the RTL counts once over its instances, parameter sets and
runs, so a line reached by a unit testbench and by the top level is one line.
Verilator names the module of each parameter set apart (``ppr_cmd__Cz3``), so
the target drops that suffix as well as the hierarchy. A build counts only the
points that its top-level model holds, and a unit testbench adds hits to those
points but no point of its own. A unit testbench counts in the build that its
file list defines, and the lean unit testbenches (``dv/unit/*_lean``) are the
unit testbenches of that name built with ``PPR_LEAN``. A run that fails, times
out or writes no data is listed as not counted and fails the target. The
target stays out of CI, because a whole run takes longer on two cores than CI
allows (section 8.3).

The points that no test can reach are listed in ``dv/coverage_exclusions``, one
entry a line with the file, the first line of each point it takes, the kind of
point (lines, branches, or one side of a branch), the build, the class and the
reason. No exclusion is written into the RTL. The target prints the lines and
branches of each unit before and after the exclusions and the number of points
of each class. An excluded point that a run reaches, and an entry that takes no
point of the builds it names, fail the target, so the list cannot hide a
reachable point or outlive the code that it names.

The settings of the target are given below.

=================== ======= ==========================================================
Setting             Default Effect
=================== ======= ==========================================================
``JOBS``            3       processes at once, for builds and runs in one pool
``COV_BUILD_JOBS``  3       compile jobs of a top-level build, each taking a slot
``COV_OPT``         -O0     optimization of the model code
``COV_GROUPS``      12      files of each model that are compiled as one
``COV_TIMEOUT``     3600    seconds before a run is stopped and counted as failed
``COV_REUSE``       0       1 keeps the data of a run that passed since its model was
                            built, so that a stopped run of the target can go on
``COV_REPORT_ONLY`` 0       1 builds and runs nothing and reports the kept data of
                            the runs that passed, listing every other run as not run
``COV_BUILDS``      both    ``default``, ``lean`` or both, the builds whose testbenches
                            are built and run
``COV_UNITS_LONG``  lean    unit seeds as UNIT/SEED beyond the ``seeds`` files, by
                            default the ``seeds_long`` seeds of the lean unit
                            testbenches
=================== ======= ==========================================================

With line coverage the RTL of the top level becomes about 170 MB of C++,
because every generate loop over the 512 channels and 32 tiles is unrolled with
its own counters. The two top-level verilations start first, side by side, and
the two compiles follow one after the other, because a verilation takes 1.5 GB
and a compile 3.0 GB. Nothing new starts while a compile waits for its slots.
Runs go ahead of unit builds, the longest first by ``dv/bin/durations``.

The build times below were measured in the second pass of section 8.3.

========================================= ================= =================
Step                                      Default build     Lean build
========================================= ================= =================
Verilation, both builds side by side      1.5 min, 1.5 GB   1.5 min, 1.5 GB
Compile at -O0, 12 groups, 3 jobs         1.6 min, 3.0 GB   1.7 min, 3.0 GB
========================================= ================= =================

The model code compiles at -O0, because the default optimization of Verilator
took hours on the 170 MB of C++.

A top-level run costs about six times its processor time in the simulator.
one_lane_e2e seed 1 took 137 s in the coverage model against 21 s, compile
included, in the simulator. ``COV_TOP`` therefore holds a
representative set of the test list (x1, x2 and x4 links, the ring, capture,
compare, RAW, the TAP, random traffic and the runs that reach bins no other run
reaches) rather than the whole list. ``COV_TOP_LEAN`` holds every lean line but
random_traffic seeds 6, 7 and 8 of the long list, because the lean list is
shorter and its runs cost 2 to 18 times their processor time in the simulator.

The constraint solver of Verilator settles the bucket of each ``dist`` before
the other constraints and fails where they rule that bucket out. random_traffic
therefore repeats a failed command draw up to 32 times, and sets the kind and
fault weights aside for its over-length SCAN only when the first draw fails.
The simulator failed no draw in any run before the repeat was added, so its
draws are unchanged.

8.2 Functional coverage
-----------------------

The class ``ppr_coverage`` (``dv/common/ppr_tb_coverage.svh``) holds one
covergroup for each feature and corner case below. It is sampled from what the
testbench sends and observes: the packets, flow words and BOND sets that the
monitor of each link reports, the reference model's verdict on each packet that
reaches a device (acted on, format, layout, compare result), the capture trains
that the tile model measures, STATUS read and ``trst_n`` pulled low by the JTAG
driver, and the lane settings of the run. Nothing is taken from the RTL.

Each run prints every bin with its hits as ``COVER group.point.bin hits`` at the
end, because the coverage query of a covergroup returns 0 under Verilator and
gives no bins in the simulator. ``dv/bin/cover_bins`` merges these lines over
the passing runs and lists each bin as hit or not, per build. ``make coverage``
calls it on its top-level runs, and ``make cover-bins`` on the top-level logs of
``make test`` or ``make top-NAME`` in the simulator.

The covergroups are listed below.

=========== ================================================ ============================================
Covergroup  Sampled                                          Bins
=========== ================================================ ============================================
cg_link     width and configured lane skew of every link at  x1, and x2 and x4 each with skew 0, 1 to 63
            the end of the run                               and 64 blocks
cg_layout   interleave and round of every SCAN with S that a interleave 1, 2, 4 and 8 crossed with ROUND
            device executes                                  0 (N x I), R equal to N x I, R above N x I
                                                             and a layout error
cg_chsel    every entry of a CH-SELECT that a device         first group 0, 1, 2 to 31, 32 and 0xFE,
            executes                                         one, 2 to 31 or 32 entries, and 0, 1, 2 to
                                                             15 or 16 channels in the entry
cg_scan     every SCAN that a device executes or rejects at  SCAN ID 0, 1, 2 to 31, 32, 0xFF and 0xFE,
            execution                                        and each of the 16 I, C, S and U
                                                             combinations
cg_capture  every capture train that the tile model checks   1 to 4 pulses crossed with SPACING 1, 2,
                                                             3 to 62 and 63 (0 acts as 1)
cg_compare  every broadcast SCAN that a device executes      MODE off (0 or 3), 1 and 2, crossed with a
                                                             compare failure in the SCAN or none, but
                                                             for a failure with MODE off
cg_raw      the end of every RAW loop                        ended by COUNT, CLEAR or ``trst_n``,
                                                             crossed with x1, x2 and x4, and alone or
                                                             in the ring
cg_error    every failed packet that a device acts on, a     each condition of the error table (section
            packet that CLEAR or a lost block lock cuts at a 8.1 of the specification) and the framing
            selected device, the monitor counters and STATUS errors one by one
            reads
cg_corner   the corner cases                                 see below
=========== ================================================ ============================================

A packet that CLEAR or a lost block lock on lane 0 in x1 cuts leaves no
record (section 6.1 of the specification), so the device never acts on it. The
bins ``cut_by_clear`` and ``cut_by_lock_loss`` are therefore sampled from the
monitor of the device's input, for a device that is selected when the cut
packet starts. A failure of a SCAN with MODE 0 or 3 cannot occur, because
those modes compare nothing (section 7.5 of the specification), so the cross of
cg_compare leaves that bin out, and a sample of it fails the run.

The corner bins are hit as given below.

=============================== =================================================================
Bin                             Hit when
=============================== =================================================================
crc_error_last_frame            a SCAN with U and payload reaches a device with a CRC mismatch
crc_error_1024_frames           the same with 1,024 frames
e_column_last_frame             an E column takes the place of the last payload frame of a SCAN
xoff_in_packet_to_device        XOFF arrives at a device inside a packet
xon_in_packet_to_device         XON arrives at a device inside a packet
xoff_in_packet_from_device      a device sends XOFF inside a packet that it sends
target_shares_word_x1           the S of a packet lies in the word where the T of a TARGET lies,
                                in x1
target_shares_word_bonded       the same in x2 or x4
idle_deletion_one_lane          a bonded link into device 0 whose lanes run faster than the device
                                on one lane alone, so that one elastic buffer deletes IDLE
idle_deletion_several_lanes     the same on two or more lanes
trst_pin_during_shift           the JTAG driver pulls ``trst_n`` low while the scoreboard still
                                expects shift, capture or update events of a SCAN
trst_pin_during_tap_shift       the same with the pin TAP in Shift-IR or Shift-DR
trst_packet_during_shift        a device acts on a RESET of type TRST while the scoreboard still
                                expects events of a SCAN
=============================== =================================================================

8.3 Results
-----------

On the present revision ``make coverage`` ran with four processes
(``JOBS=4``) beside equivalence, gate-level, regress and CI runs, in 113.6 min
of wall time. 188 of the 191 runs passed. The three seeds of the forward unit
testbench failed in its directed checks of the close placed in the
transmitter slot ("close for a slot that cannot take it" and the cut words
behind it), as on the revisions before. They pass in the simulator in ``make
test``, so the fault is taken to lie in how that testbench and the Verilator
model order the transmitter slot at a clock edge. It was not traced further.
Their points are not counted, and the target fails. The run reached no
excluded point and found a point for every entry. All six points of the tile
clock switch in the default build were covered. After the exclusions
the default build has 99.0% of its lines and 96.9% of its branches (90.6% and
96.1% before), and the lean build 98.5% and 95.1% (87.0% and 92.4% before). The per-unit figures of this run are in
the report that ``make coverage`` prints. All 144 functional bins were hit over 33 default and 50 lean top-level runs.

The figures below come from ``make coverage`` on the RTL, testbench, lists and
exclusion list of the release revision, with six processes (``JOBS=6
COV_BUILD_JOBS=3``) on an eight-core machine that ran synthesis, a formal job
and single simulator runs beside it. Every one of the 191 runs of the lists passed, 98 in
the default build (33 top-level and 65 unit runs) and 93 in the lean build (50
top-level and 43 unit runs), and no excluded point was reached.

The target ran in two passes. The first pass built and ran everything in
57 min of wall time and 4.6 hours of processor time. It found the fault of the
link monitor described below in lean random_traffic seed 5, and three excluded
points of the lean build reached. The second pass, with ``COV_REUSE=1`` after
the monitor was corrected and the three entries were removed, built both
top-level models again and ran every top-level run again in 29 min and 2.3
hours of processor time. It kept the data of the unit runs of the first pass,
whose models were unchanged. A whole run, as the first pass was, takes about
4.6 hours of processor time, which is over two hours on the two cores of CI
and beyond the 120 minutes that a CI run may take, so the target stays out of
CI.

The lines and branches of each unit are given below for the default build.

=========== ==================== ==================== ==================== ====================
Unit        Lines                Branches             Lines after          Branches after
                                                      exclusions           exclusions
=========== ==================== ==================== ==================== ====================
capture     88.9% (16/18)        97.2% (35/36)        94.1% (16/17)        97.2% (35/36)
cmd         93.0% (107/115)      95.1% (232/244)      100.0% (107/107)     97.1% (232/239)
common      82.9% (29/35)        98.1% (51/52)        100.0% (29/29)       98.1% (51/52)
deskew      90.8% (99/109)       100.0% (100/100)     98.0% (99/101)       100.0% (100/100)
forward     100.0% (26/26)       98.1% (51/52)        100.0% (26/26)       98.1% (51/52)
framer      87.2% (41/47)        100.0% (80/80)       100.0% (41/41)       100.0% (80/80)
lane_rx     80.0% (32/40)        100.0% (34/34)       100.0% (32/32)       100.0% (34/34)
rx_buffer   97.6% (81/83)        100.0% (172/172)     97.6% (81/83)        100.0% (172/172)
scan        96.6% (255/264)      97.2% (414/426)      99.6% (255/256)      99.0% (414/418)
tap         98.5% (133/135)      97.6% (162/166)      99.3% (133/134)      97.6% (162/166)
top         22.7% (5/22)         58.3% (21/36)        100.0% (5/5)         60.0% (21/35)
tx          75.2% (97/129)       98.0% (147/150)      99.0% (97/98)        98.7% (147/149)
all         90.0% (921/1,023)    96.8% (1,499/1,548)  99.1% (921/929)      97.8% (1,499/1,533)
=========== ==================== ==================== ==================== ====================

The same figures are given below for the lean build.

=========== ==================== ==================== ==================== ====================
Unit        Lines                Branches             Lines after          Branches after
                                                      exclusions           exclusions
=========== ==================== ==================== ==================== ====================
cmd         88.7% (102/115)      93.4% (228/244)      99.0% (102/103)      97.4% (228/234)
common      80.0% (24/30)        97.7% (43/44)        100.0% (24/24)       97.7% (43/44)
deskew      90.8% (99/109)       100.0% (100/100)     98.0% (99/101)       100.0% (100/100)
forward     69.2% (18/26)        63.5% (33/52)        100.0% (18/18)       94.3% (33/35)
framer      87.2% (41/47)        100.0% (80/80)       100.0% (41/41)       100.0% (80/80)
lane_rx     79.5% (31/39)        100.0% (30/30)       100.0% (31/31)       100.0% (30/30)
rx_buffer   97.6% (81/83)        100.0% (172/172)     97.6% (81/83)        100.0% (172/172)
scan        91.3% (220/241)      93.5% (376/402)      99.1% (220/222)      99.5% (376/378)
tap         99.3% (134/135)      97.0% (161/166)      100.0% (134/134)     97.0% (161/166)
top         22.7% (5/22)         97.2% (35/36)        100.0% (5/5)         100.0% (35/35)
tx          70.0% (84/120)       91.3% (126/138)      96.6% (84/87)        95.5% (126/132)
all         86.8% (839/967)      94.5% (1,384/1,464)  98.8% (839/849)      98.4% (1,384/1,406)
=========== ==================== ==================== ==================== ====================

Both builds meet the 90% target in lines and branches after the exclusions.
Before them the default build meets it in both, and the lean build in
branches but not in lines, where the constant functions, returning blocks and
lean tie-offs weigh most. A point counts once per source position (section
8.1). The points that a unit testbench builds outside the build's top-level
model are left out, 18 in the default build and 31 in the lean build, the
clock multiplexer and pulse synchronizer that the lean build does not build
among them.

The excluded points of each class are counted below, as points on lines and
branch points.

==================== ============= ============= ===============================================================================
Class                Default build Lean build    Reason
==================== ============= ============= ===============================================================================
Constant functions   35 / 8        35 / 8        run only at elaboration, to set localparams
Returning blocks     49 / 4        46 / 4        a case item or if block that returns from a function, counted as never run
Lean tie-offs        0 / 0         28 / 43       RAW, forwarding, compare and capture controllers absent in the lean build
Defensive defaults   4 / 3         3 / 3         a default or check that the specification or the state encoding makes unreachable
Two-state simulation 6 / 0         6 / 0         a write of X after an unknown enable or address in the macro models
==================== ============= ============= ===============================================================================

The lean scan_dist unit testbench sends broadcast CH-SELECT and SCAN records
straight into the unit, which the lean top level never passes on. The write of
the broadcast entry, the broadcast descriptor and the broadcast tile set are
therefore reached in the lean build and are not excluded. The unreached points
that are not excluded are marked in the annotated sources that the target
writes for each build.

The check of random_traffic that a device sends one ERROR word for each entry
into error hold failed in lean seed 5 under Verilator, whose draws differ from
the simulator's. The device had sent the ERROR word, after the CLEAR set that
followed the failed packet, and only IDLE sets came after it before the end of
the run. The link monitor ended a run of E columns only at a column or link
word that went through its block decoder, which a bonded IDLE set skips, so
the word was never counted. An IDLE set now ends the run, and so does the end
of the test. The order of the ERROR word and the CLEAR set is as section 8.2
of the specification states.

The functional bins of the counted top-level runs, merged over both builds,
are counted below.

=========== ===== ====
Covergroup  Bins  Hit
=========== ===== ====
cg_capture  24    24
cg_chsel    12    12
cg_compare  10    10
cg_corner   13    13
cg_error    15    15
cg_layout   24    24
cg_link     7     7
cg_raw      17    17
cg_scan     22    22
all         144   144
=========== ===== ====

Every bin is hit, 144 of 144 over 33 default and 50 lean top-level runs. The
tests bridge_moves and scan_kinds hit the ICSU combinations, group 32, the
32-entry CH-SELECT with empty entries, a clean expected-and-mask compare, the
FRAMES mismatch and the packet cut by CLEAR. one_lane_e2e seeds 5 to 7 hit the
x2 and x4 skews, target_two_packets_one_word seed 3 the bonded TARGET sharing
a word, the RAW lines of the default list the ends by CLEAR and ``trst_n`` at
every width, and reset_lane the packet cut by a lost lock. The bin
``off_x_fail`` of cg_compare is left out as impossible (section 8.2).


9 Not run
=========

The cases below are written or planned but not in the test lists.

=================================== ==================================================================
Case                                Reason
=================================== ==================================================================
forwarding soak of a million words  forward_latency sends about 3,000 words a phase to stay within a
                                    minute, and +SCANS scales it
RAW episodes of random_traffic in   the monitor of the target's input drops its alignment with the
a ring on x2 or x4 links            device, and so can no longer check the forwarded words of the
                                    device before it until the next BOND set
proof of the whole netlist in one   no answer within 1,800 s (section 7.1), so each unit module and
run                                 the top module are proved apart
gate-level tests in the ring        three copies of the netlist do not fit in the memory of the shared
                                    machine, so the netlist runs as one device
=================================== ==================================================================

forward_latency, target_rule_broken and the ring variants are left out of the
lean list, because the lean build forwards nothing. In the lean build
capture_timeout checks that a stopped functional clock does not affect the
capture.
