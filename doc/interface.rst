======================================
Pipirima-HSTAP Interface Specification
======================================

1 Overview
==========

Pipirima-HSTAP is a packet-driven test access block. Test packets arrive on up to
four 64b/66b lanes at 25.78125 Gb/s, scan stimulus is shifted into 512 scan
channels in 32 tile groups, and the scan response returns as packets on the same
number of transmit lanes. A device that is not the target of a packet passes it on
to the next device of a daisy chain. An IEEE 1149.1 TAP gives access to the
configuration registers without the link.

After lane receive, every packet travels one 256-bit datapath in the core clock.
A word holds eight 4-byte columns, so one word per core cycle carries 100 Gb/s at
390.625 MHz.

The product claims no IEEE 1149.10 conformance. The packet layer follows one
reading of the draft high-speed test access port presentation, and section 14
lists every place where a reading had to be fixed.

2 Ports and clocks
==================

2.1 Ports
---------

The ports of ``ppr_hstap`` are listed below. Widths use the package constants
(4 lanes, 32 groups, 512 channels, 66-bit blocks).

===================== ====== ========= ========== ==================================================
Port                  Dir    Width     Clock      Description
===================== ====== ========= ========== ==================================================
core_clk              in     1         (clock)    core clock, 390.625 MHz
core_rst_n            in     1         async      core reset, active low
rx_clk[l]             in     4         (clock)    recovered word clock of lane l, 390.625 MHz +/- 100 ppm
rx_rst_n[l]           in     4         async      reset of lane l's receive logic, active low
rx_data[l]            in     4 x 66    rx_clk[l]  received bits of lane l, bit 0 earliest, not block aligned
tx_data[l]            out    4 x 66    core_clk   transmitted block of lane l, bit 0 sent first
func_clk[g]           in     32        (clock)    functional clock of tile g+1, up to 600 MHz
func_rst_n[g]         in     32        async      reset of the capture controller of tile g+1
tck                   in     1         (clock)    test clock, up to 50 MHz
tms                   in     1         tck        test mode select (pull-up at the pad)
tdi                   in     1         tck        test data in (pull-up at the pad)
trst_n                in     1         async      test reset, active low (pull-up at the pad)
tdo                   out    1         tck fall   test data out
tdo_en                out    1         tck fall   output enable of tdo, high in Shift-IR and Shift-DR
chan_clk[c]           out    512       (clock)    gated scan clock of channel c
chan_scan_in[c]       out    512       chan_clk   scan data into the chain of channel c
chan_scan_out[c]      in     512       chan_clk   scan data out of the chain of channel c
tile_scan_en[g]       out    32        scan clock scan enable of tile g+1 (1 shift, 0 capture)
tile_scan_update[g]   out    32        scan clock update strobe of tile g+1
===================== ====== ========= ========== ==================================================

Channel c belongs to group g = c / 16 + 1 and is channel c mod 16 of that group.
Tile g is the tile of group g.

2.2 Clock domains
-----------------

The block has the clock domains below. Every crossing sits behind a synchronizer
wrapper (asynchronous FIFO, reset or level synchronizer).

=============== ============================== =====================================================
Domain          Frequency                      Contents
=============== ============================== =====================================================
rx_clk[l]       390.625 MHz, 100 ppm from core block lock, descrambler, block class, EB write side
core_clk        390.625 MHz                    everything else, scan clock generation included
scan clock      core_clk / D, D from 2         generated clock, no logic of its own
func_clk[g]     up to 600 MHz, asynchronous    capture controller of tile g+1
tck             up to 50 MHz                   pin TAP controller, IR, BYPASS, IDCODE, register mirror
=============== ============================== =====================================================

2.3 Port timing
---------------

Each synchronous port has a window, from the clock edge that launches a value to
the edge that captures it. An input may take up to 40 % of its window outside
the block and at least 5 %, and an output leaves 40 % and 5 % of its window to
the receiver. The windows and the resulting delays are listed below, at D = 2
for the scan ports. A larger D widens the window of ``chan_scan_out`` to D core
periods and leaves the delays unchanged.

===================== =============================== =============================== ========= ========= =========
Ports                 Launch                          Capture                         Window    Max delay Min delay
===================== =============================== =============================== ========= ========= =========
rx_data[l]            rx_clk[l] rise                  next rx_clk[l] rise             2,560 ps  1,024 ps  128 ps
tx_data               core_clk rise                   next core_clk rise              2,560 ps  1,024 ps  128 ps
chan_scan_out         chan_clk rise of shift k        core_clk rise that raises       5,120 ps  2,048 ps  256 ps
                                                      chan_clk for shift k + 1
chan_scan_in,         core_clk rise one core cycle    chan_clk rise                   2,560 ps  1,024 ps  128 ps
tile_scan_en,         before the chan_clk rise
tile_scan_update
tms, tdi              tck rise                        next tck rise                   20,000 ps 8,000 ps  1,000 ps
tdo, tdo_en           tck fall                        next tck rise                   10,000 ps 4,000 ps  500 ps
===================== =============================== =============================== ========= ========= =========

The minimum delay of ``chan_scan_out`` is the hold of the sample. Its value must
not change until 256 ps after the ``chan_clk`` edge at the port that shifts it,
because the same ``core_clk`` edge that raises ``chan_clk`` takes the sample.

3 Link layer
============

3.1 Blocks and columns
----------------------

Each lane carries 66-bit blocks with the sync header, bit order and
x^58 + x^39 + 1 self-synchronous scrambler of IEEE 802.3 Clause 49. Bit 0 of a
block is sent first. Bits 0 and 1 are the sync header (01 for a data block and 10
for a control block, in transmission order), and bits 2 to 65 are the scrambled
payload. Payload byte k occupies block bits 2 + 8k to 9 + 8k, least significant
bit first. The scrambler runs over the payload bits in transmission order and
never over the sync header.

A block carries two columns. Column 0 is payload bytes 0 to 3 and column 1 is
bytes 4 to 7. Every column has one of the kinds below.

====== =================================================================================
Kind   Meaning
====== =================================================================================
D      four data bytes
S      start of packet: the SOP character 0xFB and the first three bytes after it
T      end of packet, the EOP character 0xFD four times (the draft's "EOP x 4")
P      fill between packets inside a word, four IDLE characters 0xBC
E      error, four ERROR characters 0xFE
====== =================================================================================

3.2 Block table
---------------

A control block is identified by its first payload byte as the table shows. In
the T, P or E positions the block carries one character (0xFD, 0xBC or 0xFE). The
transmitter repeats that character in the unused bytes of the same column and
sends 0xFB in byte 4 of a 0x33 block. The receiver reads only the bytes named in
the table.

====== ============ ============ ============ =========================================================
Sync   First byte   Column 0     Column 1     Layout
====== ============ ============ ============ =========================================================
01     none         D            D            bytes 0-7 data
10     0xFB         S            D            byte 0 is the SOP, bytes 1-3 the S bytes, bytes 4-7 data
10     0x33         T, P or E    S            byte 1 the column-0 character, bytes 5-7 the S bytes
10     0xCC         D            T, P or E    bytes 1-4 data, byte 5 the column-1 character
10     0x1E         T, P or E    T, P or E    byte 1 and byte 5 the characters
10     0xBC         link word    link word    IDLE in all eight bytes
10     0x7C         link word    link word    XOFF in all eight bytes
10     0x1C         link word    link word    XON in all eight bytes
10     0x5C         link word    link word    CLEAR in all eight bytes
====== ============ ============ ============ =========================================================

A block with a 00 or 11 header, a control block with any other first byte, or a
character other than 0xFD, 0xBC or 0xFE in a T, P or E position is a code error.
Such a block decodes as two E columns (a bad character alone makes its own column
E) and increments the code error counter.

A column sequence that the table cannot carry never occurs. Packets are whole
columns and start at least eight columns apart, so a packet is always closed by
T before the next S, and an S column is preceded in its block only by T, P or E.

3.3 Link words and IDLE
-----------------------

IDLE, XOFF, XON and CLEAR occupy whole blocks. In bonded operation a transmitter
sends a link word on every active lane in the same word (a link-word set), and
in every mode it sends link words and BOND sets only at word boundaries, that is
after a whole number of words of column blocks (four blocks per word in x1, two in
x2 and one in x4). Inside a word a hole is filled with P columns, never with an
IDLE block, so that IDLE blocks can be removed lane by lane.

IDLE may appear anywhere, including inside a packet, and the receiver removes
it. The elastic buffer of each lane deletes whole IDLE blocks and inserts IDLE
blocks to absorb up to 100 ppm on each side, and the deskew unit drops every
IDLE block. XOFF, XON and CLEAR must reach the heads of all active lanes together
and then act once.

Every hop may delete up to 200 ppm of the blocks it receives. A transmitter must
therefore send IDLE sets at the minimum rates below, which keep at least the
device rate after three hops.

=================== ===================================================
Transmitter         Minimum IDLE rate on every active lane
=================== ===================================================
ATE                 one IDLE set in every 512 blocks (1,953 ppm)
device              one IDLE set in every 4,096 blocks (244 ppm)
=================== ===================================================

A device has no spare output capacity, so it places its own link words into a
forwarded stream only in the slots left by link words that it received and
removed, and by IDLE blocks that its elastic buffer inserted. A received XOFF or
XON gives its slot to the merged flow word of section 9. Inside its own responses
a device inserts IDLE sets at the ATE rate, because every later hop that deletes
an IDLE block joins two gaps and has no slot to restore it.

A flow word that repeats the state last sent (a re-send of section 9.3) takes the
place of an IDLE set and counts as one for the rates above. Every later device
passes it on in the same slot, so the IDLE sets and re-sent flow words on the
output of the third device still come at 1,353 ppm or more, the ATE rate less
three hops of 200 ppm, and at most 2,048 blocks apart. Only the first device of a
chain re-sends, at most 244 ppm, so the elastic buffer of
every device still receives at least 1,309 ppm of IDLE blocks, more than the 200
ppm that it may delete.

The ATE rate is set by the spacing on the output of the third device, not by
its average. An elastic buffer deletes the first IDLE block after its fill rises
(section 3.6). When its input holds IDLE blocks up to S blocks apart, a deletion
can therefore come up to S blocks late and the next one can follow 5,000 - S
blocks after it, so a hop deletes at most one IDLE set in any span shorter than
5,000 - S blocks. With the ATE at one set in 512 blocks, S is 512 blocks at the
first device, at most 1,536 at the second (one set deleted by the first hop and
one taken by a re-send) and at most 2,048 at the third. Four sets of the ATE in
a row lie within 1,536 blocks, which is shorter than 5,000 - S at every hop even
with the round trip of the fill flag added, so each hop deletes at most one of
them and at most three go. The IDLE sets and re-sent flow words on the output of
the third device are therefore at most four ATE intervals (2,048 blocks) apart.
At one set in 1,024 blocks S reaches 4,096 blocks at the third device, two of its
deletions can fall 2,048 blocks apart, and with one deletion on each earlier hop
four sets of the ATE in a row can go, which leaves 5,115 blocks without an IDLE
set or re-send.

3.4 Lanes and bonding
---------------------

The LINK register enables one, two or four lanes (x1, x2, x4). After core reset
the device runs on lane 0 alone. A word is four blocks, and block k of a word
(columns 2k and 2k + 1) travels on logical lane k mod n as that lane's block
k / n of the word, where n is the number of active lanes. In x1 a word is
therefore four consecutive column blocks of lane 0, in x2 two blocks of each
lane and in x4 one block of each lane. x2 uses lanes 0 and 1 in both
directions, and the transmitter sends IDLE on the lanes it does not use. On TX,
logical lane l is lane l, and its BOND packet carries LANE l.

Bonding uses BOND packets. The ATE sends a BOND set on every enabled lane at
once, each a complete three-column packet (S, CRC, T, sent as two blocks, the
second one T and P) whose LANE field gives the logical number of that lane. Each
lane of the deskew unit recognises its own BOND packet and checks its CRC. A BOND
packet never reaches the framer. Alignment is reached when every enabled lane
holds a good BOND packet at the head of its deskew FIFO, and the LANE fields,
which must be a permutation of 0 to n-1, set the lane map. Up to 64 blocks of
skew between lanes are absorbed. A larger skew can overflow a deskew FIFO, and
the link then does not align. Before alignment, a BOND set with a bad CRC or
with LANE fields that are not a permutation (a repeated or out-of-range number)
is discarded, and the link waits for the next set. A BOND packet whose set
missed a lane waits at the head of its FIFO until the FIFO overflows and is
emptied, so the ATE sends BOND sets at least 256 blocks apart. An IDLE block
between the two blocks of a BOND packet is removed.

Once aligned, the following are a loss of alignment: a BOND set that is not
simultaneous on all active lanes, a split link-word set, a lost block lock on an
active lane, and a deskew FIFO overflow. A BOND set that arrives together on all
lanes but fails its CRC or LANE check counts as not simultaneous, and a link-word
set is split when the active lanes do not all carry the same link word in the same
position. XOFF, XON and CLEAR act only as whole sets. In x1 the link counts as
aligned as soon as lane 0 has block lock, so a lost block lock on lane 0 is a loss
of alignment, the first packet after a reset needs no BOND set, and a BOND packet
on lane 0 realigns the lane at once. Loss of alignment is reported (sticky status
bit, counter, one ERROR word on TX) and held until the next good BOND set, and it
breaks the stream, which section 8.1 gives the outcome of. The ERROR word of the
loss is its own: the entry into error hold that the loss causes sends the ERROR
word of section 8.2 as well, so a selected device outside error hold sends two. A
change of LINK empties the deskew FIFOs and breaks the stream, and x2 or x4 then
waits for a BOND set. A LINK write that leaves LANES unchanged changes nothing. A
link-word set or BOND set that arrives after only half of an x2 word drops that
half word and breaks the stream, as a link word inside a word does in x1. Section
12.2 gives the x1 word framing.

A good BOND set, whether it aligns the link or realigns an aligned one, is passed
downstream as a BOND token in the word stream, and the transmitter sends a BOND
set of its own on its active lanes at the same stream position, so that every
device of a chain bonds.

IDLE deletion and insertion by the elastic buffers can differ between lanes. In
bonded operation the deskew unit removes IDLE as whole sets. Each elastic buffer
marks the IDLE blocks it inserts and the positions where it deleted one, so that
the deskew unit keeps the lanes aligned by position, and a damaged block inside
an IDLE set is removed with its set. A set in which any active lane holds an IDLE
block or a deletion mark is an IDLE set, and the blocks of the other lanes in that
position are dropped with it. A damaged IDLE block therefore costs at most the
packet in progress. The exception is a set in which another lane holds the first
block of a BOND packet or an XOFF, XON or CLEAR block. Only a lane that has
slipped out of place produces such a set, and it is a loss of alignment as a BOND
set that is not simultaneous or a split link-word set. In x1 every IDLE block is
removed on its own and the marks are not used. A damaged IDLE block then counts
as a column block and shifts the x1 word framing by one block. The next link
word or BOND packet drops the part of the word that arrived before it, which
breaks the stream, and the next word starts after it. The dropped columns still
count for the spacing of packet starts (section 8.1).

In x2 and x4 the deskew unit passes a word on two core cycles after its last
block has arrived on the latest lane. Removing an IDLE set costs no cycle. After
a loss of alignment each lane drops the blocks ahead of its BOND packet at two a
cycle, so the words after the realigning BOND set can come later than this until
IDLE sets have made up the difference.

3.5 Packets
-----------

A packet is one S column, its remaining header and payload columns, one CRC
column and one T column, so it starts and ends on a column boundary. The S
column holds the SOP byte and bytes 1 to 3 of the packet. Byte 1 is the command
or response code. Multi-byte fields are sent most significant byte first. The
shortest packet is three columns (S, CRC, T).

The CRC is the CRC-32 of zlib's ``crc32`` (IEEE 802.3 polynomial, reflected,
initial value 0xFFFFFFFF, final inversion) over every byte from the SOP through
the last payload byte, in transmission order. The CRC column carries the
resulting 32-bit value least significant byte first.

Transmitters start packets at least eight columns apart. A word therefore holds
at most one packet start and at most two packet ends. A packet is at most 1,032
columns long from S to T.

3.6 Elastic buffers
-------------------

Each lane enters the core clock through an elastic buffer of 16 blocks. The
buffer carries every block once, descrambled and with its sync header, together
with its class from the block table (the kind of each column, the link word and
the code error). The core side takes the column data from the descrambled block
after the buffer, and the RAW loop of section 6.3 sends the same block.

The core side reads one block a cycle while the fill is at its target of two
blocks or above, and inserts an IDLE block while the fill is below it. When the
fill is above the target, the lane side deletes the next IDLE block it receives
and then deletes none for 16 blocks. The hold-off is longer than the round trip
of the fill flag through the synchronizers (about seven blocks), so one
excursion costs exactly one block.

The depth follows from the largest fill that the lane side can count, which is
made up as follows.

=================================================== ======
Contribution                                        Blocks
=================================================== ======
fill target                                         2
excursion above the target until an IDLE is deleted 1
blocks written and not yet seen by the core side    3
blocks read and not yet seen by the lane side       3
largest fill counted by the lane side               9
=================================================== ======

With 100 ppm on each side, one block of drift takes 5,000 blocks. That is longer
than the hold-off and than the spacing of IDLE blocks required by section 3.3
(at most 4,096 blocks), so the fill never rises two blocks above the target.
Each pointer crosses through its own register and two synchronizer flops, which
with the clock phase leaves up to three blocks in flight each way. A buffer of 8
blocks would therefore refuse writes, and the gray-coded pointers need a power
of two, which gives 16.

4 Commands and responses
========================

4.1 Formats
-----------

The formats are given by column, bytes in transmission order. Every packet ends
with its CRC column and its T column, which the table leaves out.

========== ====== ======================================= ==================================================
Packet     Code   Column 0 (S)                            Following columns
========== ====== ======================================= ==================================================
CONFIG     0x01   FB 01 ID[15:8] ID[7:0]                  none
TARGET     0x02   FB 02 ID[15:8] ID[7:0]                  none
RESET      0x03   FB 03 TYPE[15:8] TYPE[7:0]              none
RAW        0x04   FB 04 00 00                             COUNT[31:0]
CH-SELECT  0x05   FB 05 GROUP[15:8] GROUP[7:0]            N[15:8] N[7:0] SEL0[15:8] SEL0[7:0], SEL1, ..., pad
SCAN       0x06   FB 06 ID[7:0] {0000, I, C, S, U}        FRAMES[31:0], CYCLES[31:0], payload frames
BOND       0x07   FB 07 00 LANE[7:0]                      none
CONFIGR    0x81   FB 81 ID[15:8] ID[7:0]                  none
TARGETR    0x82   FB 82 ID[15:8] ID[7:0]                  none
RESETR     0x83   FB 83 TYPE[15:8] TYPE[7:0]              none
RAWR       0x84   FB 84 00 00                             COUNT[31:0]
CH-SELECTR 0x85   FB 85 GROUP[15:8] GROUP[7:0]            as CH-SELECT
SCANR      0x86   FB 86 ID[7:0] {0000, I, C, S, U}        FRAMES[31:0], CYCLES[31:0], payload frames
BONDR      0x87   FB 87 00 LANE[7:0]                      none
========== ====== ======================================= ==================================================

The fields are defined below.

============ =====================================================================================
Field        Definition
============ =====================================================================================
ID (16 bit)  TARGET_ID. 0x0000 is the unconfigured ID. CONFIGR and TARGETR return the device's ID.
TYPE         0x0000 TMS (the bridge controller goes to Test-Logic-Reset), 0x0001 TRST (TAP reset).
COUNT        RAW loop length in non-IDLE blocks, 0 meaning until CLEAR or a TAP reset.
GROUP        Scan_Group: 0 the bridge, 1 to 32 a tile group, 0x00FE the broadcast entry.
N            #Ch-Select, the number of 16-bit Channel-Select entries that follow.
SELk         entry for group GROUP + k; bit c selects channel c of that group.
pad          0x0000 when N is even, absent when N is odd, so the packet is whole columns.
ID (8 bit)   SCAN target: 0 the bridge, 1 to 32 one group, 0xFF every group, 0xFE broadcast.
I, C, S, U   IR scan (bridge), capture, shift, update.
FRAMES       #Payload-Frames, the number of 32-bit payload columns, at most 1,024.
CYCLES       Cycle-Count, the number of shift cycles.
LANE         logical lane number of a BOND packet.
============ =====================================================================================

4.2 Field checks
----------------

The ingress side checks every acted-on packet for framing, field ranges and its
own length. A packet that fails is a format error (section 8).

========== ==========================================================================================
Packet     The packet is a format error unless
========== ==========================================================================================
CONFIG     it has no column after S, and ID is not 0x0000
TARGET     it has no column after S
RESET      it has no column after S, and TYPE is 0x0000 or 0x0001
RAW        it has exactly one column after S, and RAW is built
CH-SELECT  N >= 1, the length matches N and the pad rule, and GROUP is 1 to 32 with GROUP + N - 1 <= 32,
           or GROUP is 0 or 0x00FE with N = 1 (for GROUP 0 the entry is 0x0000 or 0x0001, and 0x00FE
           needs on-chip compare to be built)
SCAN       ID is 0 to 32, 0xFE (with compare built) or 0xFF, the high nibble of byte 3 is 0,
           FRAMES <= 1,024, the length is 2 + FRAMES columns after S, and either S = 1 and
           CYCLES >= 1, or S = 0 and CYCLES = 0 and FRAMES = 0
other      never: any other code from a selected device's stream is a format error
========== ==========================================================================================

Whether FRAMES matches the scan layout is checked by the executor when the SCAN
executes (section 7.2), never at ingress, because a CH-SELECT or register write
that precedes the SCAN may not have been applied yet.

5 Selection and forwarding
==========================

5.1 Selection
-------------

A device holds a 16-bit TARGET_ID, reset to 0x0000, and a match flag, reset to 0.
It is selected while TARGET_ID is 0x0000 or the match flag is set. The state
changes only at the CRC result of a good packet:

* CONFIG acted on (TARGET_ID is 0x0000): TARGET_ID takes the packet's ID and the
  match flag is cleared, so the device is deselected and the next CONFIG reaches
  the next device of the chain.
* TARGET: the match flag is set when the packet's ID equals TARGET_ID and cleared
  otherwise. A TARGET naming 0x0000 therefore deselects every configured device.

The state changes in error hold too, so that the addressing of the chain stays
consistent, but no response is sent for a packet received in error hold.

5.2 Act and forward
-------------------

Each packet is acted on, forwarded, or both, by the rule below. The decision uses
the code in the S column and the selection state left by every earlier packet,
including a TARGET or CONFIG that ended in the same word as this packet starts.

=========================== =============================== ===============================
Packet                      Selected device                 Deselected device
=========================== =============================== ===============================
TARGET                      acted on and forwarded          acted on and forwarded
CONFIG, TARGET_ID 0x0000    acted on                        (cannot occur)
CONFIG, TARGET_ID not 0     forwarded                       forwarded
RESET, RAW, CH-SELECT, SCAN acted on                        forwarded
response 0x81 to 0x87       forwarded                       forwarded
any other code              acted on (format error)         forwarded
=========================== =============================== ===============================

Acting on a TARGET means applying its selection change, and, when it names the
device's own ID, writing a record so that TARGETR is returned in command order.
A forwarded packet passes unchanged, with a bad CRC or an E column if it has one.
The length limit of section 8.1 applies only to a packet that the device acts
on. A forwarded packet passes whole up to its T whatever its length, so the next
device and the ATE receive every column that was sent, and the device counts the
framing error once in FORMAT_ERRORS. An over-length TARGET is forwarded whole,
and its act fails at the 1,033rd column, so it changes no selection state.
An S that the framer rejects inside a forwarded packet is one of that packet's
columns and passes unchanged in its place.

A forwarded packet that ends without a T is closed on TX with an E column and a
T column where the two columns can replace the last two columns of the packet
ahead of the cut. The end can be an accepted S, a CLEAR set or a break of the
device's own word stream (a loss of alignment or block lock, a split word or a
change of LINK). The transmitter has no spare capacity for added columns, so the
forwarded stream keeps its length, and the columns before the close pass
unchanged. A cut in column 0 or 1 of a word places one or both columns in the
word before the cut, and so does a cut between words. That word takes them while
it is in the forwarder and has not yet waited for the transmitter, or while it
is in the transmit slot ahead of its last block.

When the close cannot take the place of packet columns, because that word has
left or one of the two columns is an S, a packet ended by a CLEAR set or by an
accepted S that starts a forwarded packet is not closed, except in a word that
the RX buffer's XOFF splits (section 9.3). The S or the CLEAR set
passes in the same place of the stream, so every receiver downstream ends the
packet by section 8.1 as this device did, and no word is added. The transmitter
still treats the packet as ended there, so own responses wait only inside a
forwarded packet that is still open. A break of the word stream instead sends
the close as a word of its own ahead of the cut, because the stream downstream
would otherwise continue the packet. A break needs none when the word after it
starts with such an S in column 0. When a CLEAR set or a break lets the next
forwarded S come less than eight columns after the last S sent, a word of P
columns is sent ahead of that S and behind the CLEAR set, so that the starts sent
stay eight columns apart. The words behind a close word or such a P word leave
one word time later until removed IDLE blocks give the slot back.

A build without forwarding discards every packet that the table forwards and
counts it in the STATUS register. It discards a forwarded packet over the length
limit whole, and counts it once in DISCARDS and once in FORMAT_ERRORS.

5.3 The TARGET rule
-------------------

Responses carry no device identity. The ATE must therefore send a TARGET naming
another device only after every response of the current target has arrived, and
send the next CONFIG only after the CONFIGR of the previous one has arrived.
Otherwise the CONFIGRs of two devices can reach the ATE out of command order.

A device deselected with responses still pending keeps them in order and holds
its flow state at XOFF until they are sent. It starts each of them only at a
packet boundary of the forwarded stream and only when the forward FIFO has room
for the forwarded words that can arrive meanwhile, so nothing is lost even when
the ATE breaks the rule. When the forward FIFO has drained while a forwarded
packet is still open, this XOFF is released so that the ATE can complete that
packet, and the pending response is sent first at its end while the forward FIFO
absorbs the words that follow. The forwarding latency target of section 10
applies to a device with no response pending, which is every non-targeted device
of an ATE that keeps the rule. Only queued records that produce a response count
as pending. FAIL and CLEAR markers (section 6.1) never hold XOFF, and a device
that a TARGET deselects after it has sent every earlier response sends no XOFF
of its own.

6 Records and execution
=======================

6.1 Records
-----------

The ingress side writes every acted-on packet as a record into the RX buffer. A
record holds the packet's columns from S to the last payload column, without the
CRC and T columns. Records are packed back to back at column granularity, and
the reader takes each record's length from its own header, so a record never
takes more space than its packet took on the link.

A record gets its verdict at its CRC result. A good record is committed. A failed
record is never acted on. Its space is reclaimed without disturbing the record
written after it, and it leaves a FAIL marker of one column in the record stream
(none when the marker before it is already a FAIL). A CLEAR leaves a CLEAR marker
in stream order, and a packet in progress when CLEAR arrives is dropped without a
marker.

6.2 Execution order
-------------------

The executor takes committed records and markers in order.

* Every response is issued in record order, so responses leave in command order.
* A SCAN's FRAMES field is checked against the layout in force when it executes
  (section 7.2). A mismatch discards it with no response and enters error hold.
* CH-SELECT, RESET, RAW, a SCAN to the bridge, and every register write that
  changes the scan layout, the link or the capture settings (from the pin TAP or
  the bridge) take effect only when every earlier SCAN has left the scan engine
  and the collector. The tables and modes therefore never change under a SCAN in
  flight.
* A RESET of type TRST returns the test registers other than LINK to their
  reset values at the record boundary right after it, so every later record
  runs with them reset.
* A SCAN acts on the chains only after its whole packet has passed CRC.
* In a build with capture controllers the records after a SCAN with C start once
  its capture has been acknowledged at every participating tile (section 7.3).
* A FAIL marker starts error hold and a CLEAR marker ends it. Every record between
  them is discarded with no response.

6.3 RAW mode
------------

RAW mode loops each receive lane back to its transmit lane for a bit error test
of the link. It is built in the default build, and the lean build treats RAW as
a format error.

A RAW executes in record order like RESET and returns RAWR with the same COUNT.
Bytes 2 and 3 of its S column are not checked and are echoed in RAWR. The
executor starts no further record until RAW mode has ended. The device switches
to the loop at the first word boundary after the last block of RAWR has left on
TX. The ATE sends only IDLE until RAWR has arrived, and then its raw pattern.

In the loop, every transmit lane that was active at the switch sends the blocks
of the same receive lane as they leave the elastic buffer. The looped block is
the received 66-bit block after descrambling, sync header included (a 00 or 11
header too), scrambled again by the transmit scrambler of that lane. One block
per lane leaves in every core cycle, so a lane without block lock sends IDLE
until it delivers blocks again. Lanes that were not active send IDLE.

A block is IDLE when it is a control block whose first payload byte is 0xBC. Each
lane counts the blocks that are not IDLE from the first one after the switch,
and stops looping after the COUNT-th of them. With COUNT 0 the lane stops after
a CLEAR block. The block that ends the loop is looped itself, and the lane sends
IDLE after it. RAW mode ends when every looped lane has stopped, or at once on a
TAP reset (``trst_n`` low or a RESET of type TRST reaching the pin TAP).

A packet that reaches the device behind RAW before the switch is a record like
any other and waits until RAW mode has ended. A RESET of type TRST sent that way
therefore cannot end the loop, and only ``trst_n`` ends it early. In x2 and x4 the
response of such a record can leave before the BOND set that follows the loop,
and the ATE then cannot deskew it.

The elastic buffers delete and insert IDLE blocks, so the IDLE blocks of the
looped stream can differ from those the ATE sent. The ATE compares the blocks
that are not IDLE, bit for bit and in order, with those it sent on the same
lane. With COUNT n the looped stream of a lane holds exactly n of them.

The device behaves as follows while it loops.

=========================== =============================================================
Item                        Behaviour in RAW mode
=========================== =============================================================
alignment                   dropped at the switch, without a loss of alignment or ERROR
                            word
received blocks             looped only, never framed or forwarded, code errors counted
own responses, ERROR words  none, records wait in the RX buffer
link words                  none of its own, no IDLE set, XOFF, XON or BOND set
IDLE rate                   that of the raw pattern, so the ATE keeps its rate of
                            section 3.3 on every lane inside the pattern
pin TAP and registers       accessible, a TAP reset ends the mode
=========================== =============================================================

After RAW mode the receive side restarts as after a change of LINK. x1 is aligned
again once lane 0 has block lock, and x2 and x4 wait for a BOND set. The merged
flow state is sent again at the first gap.

A device that is not in RAW mode treats a raw pattern as its link input under
sections 3 and 8. Blocks outside a packet are dropped, except a word of E
columns, which passes as an ERROR word (section 8.2). Errors are counted, and
only packets that the device forwards by section 5.2 reach the next device. A raw
pattern therefore reaches a device unchanged only from the ATE directly or
through devices that loop it in RAW mode themselves, and the same holds for the
looped pattern on its way back to the ATE. A deselected device does not enter
error hold from a raw pattern. After the loop the ATE sends a CLEAR set and a
BOND set, which end any error hold and realign every device of the chain.

7 Scan engine
=============

7.1 Addressing
--------------

Groups 1 to 32 are the tiles, and group 0 is the bridge. A CH-SELECT with
Scan_Group g writes the 16-bit entries of groups g to g + N - 1, Scan_Group 0x00FE
writes the broadcast entry, and Scan_Group 0 writes the bridge entry. All entries
reset to 0 at core reset, and a TAP reset keeps them. The SCAN ID byte selects
the target of a SCAN.

============= ===================================================================================
SCAN ID       Selected channels, in ascending order
============= ===================================================================================
0             the bridge (one channel, the internal TDI and TDO)
1 to 32       the channels selected by that group's entry
0xFF          the channels selected in every group with a non-zero entry, by global index
0xFE          the channels selected by the broadcast entry, applied to every tile in the GROUP register
============= ===================================================================================

A tile takes part in a SCAN when at least one of its channels is selected.

7.2 Payload layout
------------------

Let N be the number of selected channels (for 0xFE the popcount of the broadcast
entry, for 0 one channel when the bridge entry is 0x0001 and none when it is 0x0000), I the interleave (1, 2, 4 or 8 from the SCAN register) and R the round
size (SCAN register, 0 meaning R = N x I). The payload is a stream of bits, read
least significant bit first from bytes in transmission order, starting with the
first byte after CYCLES.

* The payload is a sequence of ceil(CYCLES / I) rounds of R bits each.
* In each round, slot j of I bits belongs to the j-th selected channel and takes
  bits j x I to j x I + I - 1 of the round.
* Bit t of slot j in round k is shifted into that channel at shift k x I + t,
  counting from 0, so bit 0 of each slot is shifted first.
* Bits N x I to R - 1 of every round are padding. The last round uses only the low
  CYCLES - k x I bits of each slot, and its remaining slot bits are padding.
* FRAMES must equal ceil(rounds x R / 32). Bits beyond the last round are padding.
* Padding is sent as zero and ignored by the device.

In a broadcast SCAN with expected-and-mask compare, each round holds three
sub-rounds of R bits: stimulus, expected response and mask, in that order, and
FRAMES must equal ceil(rounds x 3R / 32). A mask bit of 1 means compare.

A layout is invalid, and a SCAN in it a layout error, when N is 0, R is below
N x I, or R is above 4,096. For SCAN ID 0xFE the GROUP register must name at
least one tile.

7.3 Execution of a SCAN
-----------------------

A SCAN runs capture (C), then exactly CYCLES shifts (S), then update (U), each
only if its bit is set, and all after its record committed.

Shift. The scan clock period is D core cycles (SCAN register, D from 2 to 15).
In a shift cycle every selected channel gets exactly one rising edge on its
``chan_clk``, and unselected channels get none. ``chan_clk`` rises with a rising
edge of ``core_clk`` and stays high for half a core cycle. ``chan_scan_in`` changes
only while ``chan_clk`` is low and is stable for at least one core cycle on each
side of the rising edge. When payload data runs short the scan clock pauses for
whole scan cycles. Consecutive SCANs without C or U shift with no gap between
them.

Sampling. The bit returned for shift k is taken from ``chan_scan_out`` at the
``core_clk`` edge that raises ``chan_clk`` for shift k, so it is the value that
the chain presented before shift k. The chain changes its output only after
that edge has reached it, which holds the sampled bit, and the bit was launched
by the previous shift edge at least D core cycles before, which gives it a whole
scan period to arrive (section 2.3). A pause between two shifts only lengthens
that time, because the chain holds its output while its clock is stopped. The
first shift after a capture therefore returns the captured value, and the
value sampled at the last shift of a SCAN is the one the chain presented before
that shift. A capture pulse takes no sample.

Capture. ``tile_scan_en`` of every participating tile goes low after the last
shift edge of the previous SCAN and at least SE settle scan cycles (CAPTURE
register) before the capture edge. In a build without capture controllers the
capture is one ``chan_clk`` pulse on every selected channel of the participating
tiles while ``tile_scan_en`` is low. With capture controllers each participating
controller runs its train of one to four pulses in its functional clock at the
programmed spacing and acknowledges. ``tile_scan_en`` then returns high at least SE
settle scan cycles before the first shift edge. The change of ``tile_scan_en`` is
started under the last shift of the previous SCAN where possible.

A capture train is PULSES + 1 whole high phases of the tile's functional clock on
every selected channel of the tile, with rising edges SPACING functional periods
apart. The channel clocks of the tile switch from the scan clock to the
functional clock before the first pulse and back after the last one, and neither
switch shortens a high or low phase. A controller acknowledges only after its
tile has switched back. A request not acknowledged within TIMEOUT scan cycles of
its issue times out (section 8.1), and TIMEOUT 0 acts as 1. When several tiles of
one SCAN time out, TIMEOUT_TILE names the lowest of them. The return to the scan
clock after a timeout needs no functional clock edge, and it can cut short a pulse
of a functional clock that still runs but is too slow for the timeout. The
controller drops the train that timed out, also when its functional clock has
stopped, so it gives no further pulse of that train and the next request of the
tile gets exactly one whole train of its own.

Update. ``tile_scan_update`` of every participating tile is high for exactly one
scan cycle after the last shift edge of the SCAN. The update of one SCAN may
overlap the capture of the next.

In a build with capture controllers a capture can time out after its SCAN has
been handed to the engine. The engine reports one outcome for every SCAN with C,
in SCAN order. Either every participating controller has acknowledged, or the
SCAN is abandoned (section 8.1). An acknowledged capture can no longer be
abandoned. The executor holds back the SCANR of a SCAN with C, and every record
after it, until that outcome is reported, and then proceeds as follows.

=========================== =====================================================================
Outcome                     Executor action
=========================== =====================================================================
acknowledged by every       the SCANR is released and the following records start while the SCAN
participating tile          still shifts, so the next SCAN can be handed to the engine before this
                            one has left it
timed out                   no SCANR, the following records are discarded up to the next CLEAR
                            marker, and the responses of earlier records are sent
=========================== =====================================================================

Responses leave in record order in both cases. CH-SELECT, RESET, RAW, a SCAN to
the bridge and a register write still wait until every earlier SCAN has left the
engine and the collector (section 6.2).

A SCAN to the bridge starts when every earlier SCAN has left the engine and the
collector, and the records behind it wait until the bridge has written its SCANR
payload.

``tile_scan_en`` is high after reset and outside captures. ``tile_scan_update`` is
low after reset.

7.4 SCANR
---------

Every executed SCAN returns one SCANR with the same ID, ICSU, FRAMES and CYCLES
fields, except that a broadcast SCAN with expected-and-mask compare returns
FRAMES = ceil(rounds x R / 32). The SCANR payload uses the layout of its SCAN:
bit t of slot j in round k is the scan-out sample of the j-th selected channel at
shift k x I + t, and padding bits are zero. A broadcast SCAN returns the scan-out
of the lowest tile of the set (the reference tile).

7.5 Broadcast compare
---------------------

A broadcast SCAN compares according to the COMPARE register: tile against tile
(every tile of the set against the reference tile) or against the expected data
under mask. A mismatch sets the sticky fail flag of that channel and records the
first failing shift of the tile. Compare is off after reset.

Every selected channel of every tile in the set is compared at every shift,
using the scan-out sample that the SCANR returns for that shift (section 7.4).
In tile-against-tile compare (MODE 1) a channel is compared with the same
channel of the reference tile, so the reference tile itself never fails, and a
fault in the reference tile fails that channel in every other tile. In
expected-and-mask compare (MODE 2) every tile, the reference tile included, is
compared with the expected bit of the same slot and shift wherever the mask bit
is 1. Only the stimulus sub-round is shifted into the chains. MODE 3 acts as 0,
and a SCAN to any other ID is never compared.

The results are kept as described below.

=========================== ===================================================================
Result                      Rule
=========================== ===================================================================
FAIL bit of a channel       set by a mismatch on that channel and kept until the fields are
                            cleared (section 11.3), a TAP reset or a core reset
FIRST_FAIL of a tile        shift of the tile's first mismatch since the last clear, counted
                            from 0 at the first shift of the SCAN in which it occurred, and
                            kept unchanged by later SCANs, all ones while the tile has none
=========================== ===================================================================

The results of a SCAN are recorded before the last column of its SCANR payload
reaches the response buffer. Compare itself never pauses the scan clock. The
scan engine takes a round of expected-and-mask compare in one core cycle when 3R
is at most 256 bits, and otherwise in at least three, one for each sub-round.
With I = 1 and 3R above 256 bits the scan clock therefore pauses at D = 2, as it
does for any layout whose payload runs short.

8 Errors
========

8.1 Error table
---------------

The action for each error is given below. Every counter saturates and is readable
in the STATUS register.

================================================== ==============================================================
Condition                                          Action
================================================== ==============================================================
00 or 11 header, unknown block type or character    both columns (or the bad column) become E, code error counter
packet with an E column, CRC mismatch, framing      record discarded, no response, a selected device enters error
error inside a packet, format error, RX buffer      hold, a forwarded packet passes unchanged, counter
overflow
framing error outside a packet                      the run dropped (below), a selected device enters error hold,
                                                    counter
break of the word stream                            the packet in progress ends (below)
loss of alignment                                   a break of the word stream, error hold, section 3.4
SCAN whose FRAMES does not match the layout         discarded by the executor, no response, error hold
in force when it executes
capture handshake not answered within the           SCAN abandoned with no shift and no update, error hold,
CAPTURE timeout                                     sticky status naming the tile, request cancelled, tile clock
                                                    returned to the scan clock, late acknowledge discarded by tag
================================================== ==============================================================

Framing errors are found by the framer, and each counts once. An E or a P
column inside a packet counts in CRC_ERRORS, because it stands in place of
payload, and every other framing error counts in FORMAT_ERRORS. Each S rejected
inside a packet or ending one counts once in FORMAT_ERRORS, and a packet with
such an S is not counted in CRC_ERRORS. A packet that a CLEAR ends is dropped
and not counted. A packet that another break of the word stream fails counts in
neither CRC_ERRORS nor FORMAT_ERRORS, because the cause of the break is counted
(CODE_ERRORS for the damaged block of a split x1 or x2 word, ALIGN_LOSSES for a
loss of alignment).

* An S column at least eight columns after the previous accepted S is accepted.
  If a packet is still open, that packet ends there as failed, without a T.
* An S column less than eight columns after the previous accepted S (which
  includes a second S in one word) is rejected. Inside an open packet it fails
  that packet, which runs on to its T. Outside a packet it is a framing error
  outside a packet.
* A D or T column outside a packet is a framing error outside a packet, unless
  it lies in a run that is dropped already: the rest of a packet that a break
  of the word stream has ended, or the columns behind an earlier framing error
  outside a packet. E and P columns outside a packet are ignored.
* A framing error outside a packet is dropped with the columns behind it up to
  and including the next T, and the run counts once.
* An E or P column inside a packet fails it.
* A packet longer than 1,032 columns that the device acts on ends as failed at
  its 1,033rd column, and the rest up to its T is dropped. A forwarded packet
  over the limit passes whole (section 5.2).
* A break of the word stream ends an open packet ahead of the next word, without
  a T, and drops the rest of it up to its T. The breaks are a CLEAR set, a loss
  of alignment (in x1 a lost block lock on lane 0), a link word or BOND packet
  that splits a word in x1 or x2 (section 3.4) and a change of LINK. A CLEAR set
  drops the packet (section 8.2), and every other break fails it. A packet that
  lies wholly in the dropped part of a split word is lost without a framing
  error. That takes at least four dropped columns: in x1 two damaged IDLE blocks
  between two link words, and in x2 an IDLE set damaged on both lanes.

8.2 Error hold and CLEAR
------------------------

A selected device enters error hold at the point of its received stream where it
discards an acted-on packet, finds a framing error outside a packet, or meets a
loss of alignment, whether a packet is in progress or not (section 8.1). It
leaves a FAIL marker at that point in stream order (section 6.1), so a packet
that closed before it is acted on and every record after it is discarded up to
the next CLEAR marker. A deselected device does not enter error hold: a failed
packet that it acts on (a TARGET naming its own ID) is dropped, and a framing
error outside a packet or a loss of alignment is only counted, so a raw pattern
that passes it (section 6.3) causes none. On entry a device sends one ERROR word
(E in every column of one word) at the next packet boundary of its TX stream.
Forwarded words and link words that wait at that boundary go first, so a CLEAR
set that closely follows the failed packet on the received stream can be
regenerated ahead of the ERROR word. The position of an ERROR word among the
CLEAR sets on TX therefore does not name the CLEAR interval that held the error.
Further errors in error hold send no further ERROR word.

Error hold is counted per CLEAR interval of the received stream, so at most one
ERROR word of error hold is sent for the records between two CLEAR sets (a loss
of alignment sends one of its own besides, section 3.4). A failed packet, a
framing error outside a packet, a loss of alignment, a format error and an RX
buffer overflow are found at ingress and send their word at once. A layout error
and a capture timeout are found by the executor, which can lag ingress by
several CLEAR intervals. When the executor is still in the interval that ingress
is in, the word is sent at once. Otherwise it is sent when the executor reaches
the CLEAR marker that ends the interval, and not at all when an error found at
ingress later in the same interval has already sent one.

A CLEAR set drops the packet in progress at ingress, ends error hold, and is
regenerated on TX in stream order. A forwarded packet in progress is closed ahead
of it only where the E and T columns can replace columns of that packet (section
5.2). Otherwise the packet passes without a close and is dropped by every
receiver downstream at the same CLEAR set.

An ERROR word travels down a chain in the forwarded stream. A word of eight E
columns that arrives outside a packet is forwarded in its slot like the columns
of a forwarded packet, by a selected or deselected device, so the ATE at the end
of the chain learns that an earlier device entered error hold. A device that
owes an ERROR word of its own sends it as well, at its next packet boundary, so
the ATE receives one ERROR word for each entry into error hold along the chain.
A build without forwarding drops a received ERROR word.

9 Flow control
==============

9.1 Levels
----------

The RX buffer holds 32 KiB (1,024 words, 8,192 columns). Free space is counted in
words. XOFF is sent when the free space falls below 842 words and XON when it has
climbed back to 874 words or more.

The XOFF level is 16 KiB (512 words) plus 330 words. The 16 KiB covers the
ATE's reaction of 1.2 us at full rate (469 words) with 43 words to spare. The
330 words and two of the spare words cover a loop allowance L of 332 words, the
words that still arrive after the ATE has stopped in a ring of the ATE and three
devices, computed as follows.

=============================================== ==========
Contribution                                    Words
=============================================== ==========
64 blocks of lane skew on each of four links    256
two forwarding or flow-word hops of 24 cycles   48
own receive pipeline and XOFF insertion         28
L                                               332
=============================================== ==========

The hysteresis is 32 words. The XON level of 874 words stays below 32 KiB less
one maximum record (1,024 - 129 = 895 words), so once older records drain the
free space always climbs back above the XON level and a partial record cannot
deadlock the buffer.

9.2 Prefetch
------------

Committed records move in order from the RX buffer into a prefetch FIFO of 16
KiB (512 words) in front of the executor. At XON the RX buffer may hold little
data, and the ATE and the loop need about 930 core cycles to deliver and commit
the next packet. The prefetch FIFO covers that time at 256 channels, where the
engine consumes half a word per cycle, so the scan clock never stalls.

With the RX buffer and the prefetch FIFO empty, a record reaches the executor
nine core cycles after the verdict of its packet enters the RX buffer.

9.3 Merging
-----------

XOFF and XON sets can be inserted between any two words, inside a packet too. A
device keeps the flow state it last received, and sends XOFF while its own RX
buffer state, the received state or a pending response of a deselected device
(section 5.3) says off, so the ATE sees one state for the whole chain. The merged
state is sent when it changes. It is re-sent in a gap once 4,096 words and link words have been sent since
the last flow word that the device sent, or 8,192 when that word went out in the
slot of a received one. The devices behind the first of a
chain therefore pass its re-sends on and add none of their own while those
arrive.

The received state decides the start of own responses from the moment a received
XOFF or XON reaches the forwarder, ahead of forwarded words that still wait in
the forward FIFO: a received XOFF stops the device from starting another
response of its own, and a received XON lets it start one before that XON has
left on TX. The merged word in the slot of a received XOFF or XON waits, with the
forwarded stream, behind an own response in progress, and the merged state sent
takes the received state in that slot. A
response already started runs to its end, because forwarded words may only wait
for it at a packet boundary. Forwarded words have priority at packet boundaries,
except under the RX buffer's XOFF as described below, and an own response starts
only when it is complete in the response buffer and the forward FIFO has room
for the words that can arrive during it.

The ATE may stop inside a forwarded packet, and no response can start inside
one, so the RX buffer's XOFF must not depend on the ATE finishing that packet.
While the RX buffer asks for XOFF, a device that is selected, or deselected with
responses pending, therefore gives its own responses priority over every
forwarded packet that has not yet started on TX, whatever the received state.
A waiting packet never blocks a received XON, because the received state is
taken where it arrives.

* At a packet boundary a complete response with room starts first.
* A forwarded packet that would still be open after its first word waits in the
  forward FIFO. A word that ends one forwarded packet and starts the next is
  sent as two words, the columns ahead of the S in the first, and the second
  waits in the same way. When the S ends a packet that is still open at it
  (no T and no close of section 5.2 ahead of it in the word), the first word
  closes that packet with E in the column of the S and T in the next, and when
  the S is in column 7, with E there and T in column 0 of the second word. The
  rest of both words is P. Every receiver downstream ends the packet at that E
  and T as this device ended it at the S. Where the close of section 5.2 has
  already replaced the packet's last two columns, the first word holds no E and
  T of its own. Only an accepted S splits a word. An S less than eight columns
  after the S of the packet open on TX is rejected (section 8.1), so its word
  passes whole as part of that packet.
* A waiting packet starts when a complete response lacks room or when fewer
  than 16 words of the forward FIFO are free, so the forward FIFO cannot
  overflow.

Link words and forwarded packets that end in their first word do not wait. A
forwarded packet that is already open on TX continues. When the forward path
has drained while such a packet is open, the RX buffer's XOFF is released until
the packet ends on TX, provided the packet started on TX while that XOFF was
off. The ATE then finishes the packet, and the XOFF is sent again at its end.
From the start of the packet on TX to that point the received stream stays
inside the packet. The RX buffer takes no record in that time but that of a
TARGET, which is one column or fails and is reclaimed by the packet's end, so
the XOFF that follows has the whole allowance of section 9.1 behind it and the
RX buffer cannot overflow. The forwarding latency of section 10 is unchanged
for a device that is not selected and has no response pending.

The rule has one limit. A forwarded packet that starts on TX while the RX buffer
asks for XOFF does not release that XOFF, because the RX buffer may already be
too full for the words that would follow it. Such a packet starts only when a
complete response lacks room or the forward FIFO runs low, and a waiting packet
that is not complete fills the forward FIFO with nothing but its own words and
the link words received inside it. Both therefore need a packet of more than 121
words, counting those link words, that has not ended when its first word reaches
the head of the forward FIFO. Its first two words wait in the two output places
ahead of the 256 words of the FIFO, and a complete response of at most 129 words
needs 137 of the 256 free, so the FIFO must hold 120 words of the packet. The
ATE can stop only inside a packet of its own, because every device sends each
response whole. A device that holds responses therefore meets the limit only
when the ATE itself sends a packet that long for it to forward: an over-length
TARGET or CONFIG, a packet with a response code, or a command to another device
while a deselected device still has responses pending, which breaks the TARGET
rule of section 5.3. If the ATE then stops inside that packet while the
response buffer is full, the device keeps XOFF until the ATE sends the rest of
the packet.

10 Performance
==============

The targets below are the block's requirements.

=================================================== ====================================================
Quantity                                            Target
=================================================== ====================================================
forwarding latency, non-targeted device             at most 24 core cycles, varying by at most one cycle
scan-clock duty, 512 channels, D = 2, 1,024-frame    at least 97%
SCAN packets on four lanes
scan clock at 256 channels                          never stalls once the first record has committed
RX buffer                                           never overflows while the ATE obeys XOFF within 1.2 us
=================================================== ====================================================

Forwarding latency is counted from a block's arrival on its latest lane at the
lane receive input to its departure at the TX output. The block forwards in 19
or 20 core cycles in x4 and in 22 or 23 core cycles in x1, the step of one cycle
coming from the elastic buffers.

11 TAP and registers
====================

11.1 Pin TAP
------------

The pin TAP runs the IEEE 1149.1 state machine in ``tck``. Inputs are sampled on the
rising edge of ``tck`` and ``tdo`` changes on the falling edge. ``tdo_en`` is high in
Shift-IR and Shift-DR only. ``trst_n`` resets the controller asynchronously and
directly, with no release synchronizer, so the controller follows TMS from the
first rising edge of ``tck`` after release. The instruction register is 4 bits,
captures 0001 in Capture-IR and resets to IDCODE. IDCODE, BYPASS and the TAP work
without ``core_clk``. While ``core_clk`` is stopped, ``rx_rst_n`` holds every lane in
reset.

11.2 Instructions
-----------------

The instruction codes are listed below. Every code not listed selects BYPASS.

====== ========== ====== ================================================================
Code   Register   Bits   Access
====== ========== ====== ================================================================
0x1    IDCODE     32     read, the configured IDCODE (bit 0 is 1)
0x2    LINK       16     read and write
0x3    SCAN       32     read and write
0x4    GROUP      32     read and write
0x5    CAPTURE    32     read and write
0x6    STATUS     64     read only, snapshot
0x7    COMPARE    1,568  bits 1:0 read and write, the rest read only, snapshot
0xF    BYPASS     1      captures 0
====== ========== ====== ================================================================

A data register shifts least significant bit first. Capture-DR loads the current
value, and Update-DR writes the writable fields. Every Update-DR writes, so a read
must shift in the value that the register is to keep. Test-Logic-Reset reached
through TMS resets the controller and sets the IR to IDCODE, and leaves every
register unchanged.

11.3 Register fields
--------------------

The fields and reset values of the writable registers are given below.

========= ======= ================ ======= ==================================================================
Register  Bits    Field            Reset   Description
========= ======= ================ ======= ==================================================================
LINK      1:0     LANES            0       0 x1, 1 x2, 2 x4 (3 acts as x1)
LINK      15:2    reserved         0       read as 0
SCAN      3:0     DIVIDER          2       scan clock divider D, 0 and 1 act as 2
SCAN      5:4     INTERLEAVE       0       I = 1, 2, 4, 8 for 0, 1, 2, 3
SCAN      18:6    ROUND            0       round size R in bits, 0 meaning N x I
SCAN      31:19   reserved         0       read as 0
GROUP     31:0    TILES            0       bit g-1 puts tile g in the broadcast set
CAPTURE   1:0     PULSES           0       pulses per capture train, minus one
CAPTURE   7:2     SPACING          1       functional clock cycles between pulses, 0 acts as 1
CAPTURE   11:8    SE_SETTLE        2       scan cycles between a scan enable change and the next edge
CAPTURE   23:12   TIMEOUT          1024    scan cycles to wait for a capture acknowledge
CAPTURE   31:24   reserved         0       read as 0
COMPARE   1:0     MODE             0       0 off, 1 tile against tile, 2 expected and mask (3 acts as 0)
========= ======= ================ ======= ==================================================================

The read-only fields are given below. Counters saturate at 255 and clear at
core reset.

========= =========== ================= ======================================================
Register  Bits        Field             Description
========= =========== ================= ======================================================
STATUS    7:0         CODE_ERRORS       code errors on the active lanes
STATUS    15:8        CRC_ERRORS        packets failed by CRC or by an E or P column
STATUS    23:16       FORMAT_ERRORS     framing and format errors, layout errors
STATUS    31:24       DISCARDS          packets discarded by a build without forwarding
STATUS    39:32       ALIGN_LOSSES      losses of alignment
STATUS    47:40       OVERFLOWS         RX buffer overflows
STATUS    48          ERROR_HOLD        the device is in error hold
STATUS    49          ALIGNED           the link is aligned
STATUS    50          XOFF              the merged flow state is off
STATUS    51          CAPTURE_TIMEOUT   sticky, a capture handshake timed out
STATUS    56:52       TIMEOUT_TILE      tile of the last capture timeout, minus one
STATUS    60:57       LOCKED            block lock of each lane
STATUS    63:61       reserved          read as 0
COMPARE   2           reserved          read as 0
COMPARE   31:3        reserved          read as 0
COMPARE   543:32      FAIL              sticky fail flag of each channel
COMPARE   1567:544    FIRST_FAIL        first failing shift of each tile, 32 bits each, all ones for none
========= =========== ================= ======================================================

STATUS and COMPARE are read from a snapshot that the core refreshes every 16 core
cycles. After a core reset the first refresh is made in the first core cycle after
the release, so the snapshot holds the source values of that cycle until the next
refresh. The snapshot seen at Capture-DR is at most 16 core cycles plus the
synchronizer delay (three TCK cycles) old. The core skips the refresh while the
pin TAP is in Select-DR-Scan or Capture-DR, so that Capture-DR sees a stable
snapshot, and makes a skipped refresh up when the hold ends. Every write of
COMPARE clears the FAIL and FIRST_FAIL fields, even one that leaves MODE
unchanged. Every writable field reads back as written.

11.4 Register access and the bridge
-----------------------------------

The registers are stored in the core domain, which holds the master copy. The
``tck`` side keeps a mirror of every writable register. A pin write updates the
mirror at Update-DR and is sent to the core through a queue. Every write applied
in the core, from either master, is copied back to the mirror through a second
queue. The mirror ignores the copied value of a register while a pin write of
that register is still on its way to the core, so a pin read after a pin write
returns the new value.

A pin write enters its queue on the Update-DR edge itself, so it reaches the
core even when the host stops TCK in Run-Test/Idle right after it. The queue
holds four writes. A pin write that finds it full is held in the ``tck`` domain
and enters on the third rising edge of TCK after the core has applied one of the
queued writes, so it reaches the core only once TCK runs again. A later pin write of the same register replaces the held one, and held writes of
several registers enter in the order LINK, SCAN, GROUP, CAPTURE, COMPARE.

The copy queue holds two copies of all registers, and the mirror takes one copy
per rising edge of TCK. A write reaches the mirror on the third rising edge of
TCK after the core has applied it. Older copies still in the queue are taken
first, so a write can need up to six rising edges, as when several writes are
made with TCK stopped.

The bridge is a second TAP controller in the core domain with its own instruction
register of the same encoding. It runs for SCAN packets to ID 0: C, S and U map
to Capture, Shift and Update of the IR (I = 1) or the DR (I = 0), a shift that
continues in the next packet is parked in Pause, and TDO returns as SCANR
payload. A RESET of type TMS puts the bridge controller in
Test-Logic-Reset at once, without passing Update, so a parked scan writes
nothing. A RESET of type TRST resets the pin TAP as ``trst_n`` does and leaves the
bridge controller as it is. A TAP reset returns
the test registers other than LINK to their reset values at a record boundary,
never during a SCAN.

A pin write and a reset by ``trst_n`` wait for the next record boundary with the
scan engine and the collector empty, and a RESET of type TRST follows section
6.2. Applied in one cycle, a TAP reset acts first, then the pin write, then the
bridge write. The reset of a RESET of type TRST is driven from a core flop and,
like ``trst_n``, is released with no synchronizer, so it acts without TCK and
costs no TCK edge. The test registers are reset once for each assertion of
``trst_n`` and once for each RESET of type TRST, also where the two overlap.
A pin write whose Update-DR meets a TAP reset is either applied whole or
dropped. A TAP reset drops the pin writes held for a full queue, apart from one
that the queue takes on the first rising edge of TCK after the reset asserts,
which is applied whole.

11.5 Bridge moves
-----------------

The bridge steps its controller once per core cycle and shifts one bit per core
cycle. The moves for the ICSU bits of a SCAN to ID 0 are given below, where xR is
the IR when I = 1 and the DR when I = 0.

============================================= ==========================================================
Case                                          Moves
============================================= ==========================================================
C = 1, or the controller is not parked in     through Update of any open scan, to Capture-xR
Pause-xR
S = 1                                         to Shift-xR (from Pause-xR through Exit2-xR), then exactly
                                              CYCLES shifts, TMS high with the last
U = 1                                         through Update-xR to Run-Test/Idle
U = 0                                         to Pause-xR, where the scan stays parked
C = S = U = 0                                 none, and no SCANR payload
============================================= ==========================================================

A SCAN with S or U but without C passes Capture-xR unless it continues a scan
parked in Pause-xR, because the controller has no other way in. A SCAN on the
other register than the parked one first passes Update of the parked one. The
SCANR payload uses the layout of section 7.2 with N = 1, the interleave and round
size of the SCAN register, and the bit of shift k is the TDO before that shift.

12 Resets
=========

12.1 Domains
------------

Each reset acts on its own domain alone. No port accepts a transfer while the
logic behind it is in reset.

=============== ==================================================================================
Reset           Effect
=============== ==================================================================================
core_rst_n      Every core-domain state: selection (TARGET_ID 0, deselected match flag), link state
                (LINK x1, not aligned), buffers empty, scan engine idle, registers to reset values,
                counters cleared. The lanes keep block lock, and their elastic buffers discard the
                blocks that arrive while it is low (section 12.2). tx_data is all zero while it is
                low. After release the TX sends IDLE blocks until there is something to send. The
                channel clocks stay on the
                scan clock through the reset and take no partial pulse, except that a capture
                train in progress is cut and its tile returns to the scan clock at once. The
                controller drops the cut train as after a timeout (section 7.3). In the
                first three core cycles after the release every controller resets its
                functional side and the functional clock side of its clock switch once more,
                which needs no functional clock edge and leaves the scan clock running. A
                controller then holds no train, whatever its state at power-up.
rx_rst_n[l]     Lane l loses block lock and its elastic buffer is emptied on both sides. The core
                side treats the lane as unlocked (loss of alignment when the lane is active, with
                the outcome of section 8.1). Other lanes are not affected.
func_rst_n[g]   The capture controller of tile g+1. A train in progress stops at once. A request
                still pending at the release is served with a whole train, and a capture
                waiting on a controller held in reset times out (section 8).
trst_n          The pin TAP controller (Test-Logic-Reset, IR = IDCODE) and, at the next record
                boundary, the test registers other than LINK. The link stays up, and RAW mode
                ends (section 6.3). trst_n stays low for at least 20 ns.
=============== ==================================================================================

12.2 Access after reset
-----------------------

In x1 the word framing starts at the first column block after block lock or
after a core reset, and follows the sender's from the next XOFF, XON, CLEAR or
BOND set, so after a relock the ATE sends a CLEAR set before its next packet. A
receiver locks after 64 good sync headers, and the elastic buffer then needs a
few core cycles to prime. The pin TAP follows TMS from the first rising
edge of TCK after ``trst_n`` rises.

A core reset leaves block lock in place and needs no wait after it. A block
arrives when its last bit is sampled by ``rx_clk``. Every block that arrives
after ``core_rst_n`` rises is delivered to the core in order. Blocks that arrive
while ``core_rst_n`` is low are discarded, except that a block arriving in the
last ``rx_clk`` cycle before the rise (one core cycle within the clock
tolerance) can be delivered too. The lane side sees the rise through a two-flop
synchronizer, so a rise within the recovery time of an ``rx_clk`` edge can count
at the next edge, and the block that arrives at that edge can then be discarded.
A word that the sender starts after the rise, behind IDLE blocks only, is
therefore framed at the sender's boundary, and a packet may start in it. When
the rise falls inside a word of column blocks, the framing follows the sender's
from the next XOFF, XON, CLEAR or BOND set.

Unlike the controller, the register mirror of section 11.4 leaves a TAP reset
through a synchronizer, on the second rising edge of TCK after the reset ends.
No Update-DR can come that early, so no pin write is lost. Copies that reach the
mirror while it is held in reset are dropped, and the core copies every register
again when the reset ends, once it has applied the reset.

After a core reset the ``tck`` side of the register access (the mirror and the
``tck`` side of both queues of section 11.4) stays in reset until TCK runs. The
core keeps it in reset until it has sampled it in reset, so that it is cleared
even when TCK first runs after ``core_rst_n`` has risen. The mirror leaves reset
on the second rising edge of TCK after that. The core sends a register copy only
once it has seen the ``tck`` side leave reset, and pin writes enter their queue
only once the core side of it has left reset, a few rising edges of TCK later.
Until then a pin write is held as when the queue is full.

13 Outcomes of meeting requests
===============================

The outcome wherever two requests meet on one resource is given below.

======================================================= ==========================================================
Requests                                                Outcome
======================================================= ==========================================================
pin TAP and bridge write one register in one cycle      both apply in order, pin first, so the bridge value stays
register write against a SCAN in flight                 applied at the first record boundary with the engine empty
records behind a SCAN with C                            start once every participating tile has acknowledged the
                                                        capture, discarded up to CLEAR after a timeout, section 7.3
TARGET against records already queued                   queued records execute and respond in order, section 5.3
TARGET ending and a packet starting in one word         the new packet uses the state after the TARGET
CLEAR against a forwarded packet in progress            CLEAR is sent in stream order and every receiver drops the
                                                        packet, which is closed in place when it can be, section 5.2
CLEAR against a record in progress at ingress           the record is dropped without a marker
other break of the word stream against a record in      the record fails, and a selected device enters error hold,
progress at ingress                                     section 8.1
loss of alignment and the entry into error hold that    each sends its ERROR word, section 3.4
it causes
framing error outside a packet and packets in one word  stream order: a packet that closed before the error is
                                                        acted on, the records after it are discarded up to CLEAR
framing error outside a packet or loss of alignment     counted, no error hold, section 8.2
on a deselected device
CLEAR against queued records after a failure            discarded up to the CLEAR marker, section 8.2
XOFF received against an own response in progress       the response runs to its end, no new one starts
XOFF received mid-packet                                acts at once, the packet continues
two packet ends in one word                             verdicts in stream order
own response against forwarded words                    forwarded words first at packet boundaries
deselected device with responses pending                section 5.3
======================================================= ==========================================================

14 Readings of the draft
========================

The draft presentation is an unvoted proposal and contradicts itself in places.
The readings fixed here are listed below.

1. Control characters travel in the 64b/66b control blocks of section 3.2, and a
   packet is a whole number of 4-byte columns.
2. "EOP x 4" is one T column of four EOP characters. In 64b/66b the block carries
   the character once.
3. The SCAN and SCANR header is SOP, code, an 8-bit ID and a byte holding
   0000 and the ICSU bits (I bit 3 to U bit 0). The draft shows both this and a
   4-bit ID field.
4. #Ch-Select counts 16-bit Channel-Select entries, which cover consecutive groups
   from Scan_Group. The values 0x0009 and 0x0008 in the examples are channel
   masks, read as entries, and the 0x0000 field is the pad of an even count.
5. The interleave is a register setting and is not sent in the packet, as the
   draft allows.
6. The draft's "data size" is the round size R. A round gives every selected
   channel one slot, in ascending channel order, and is padded with zeros to R.
   With channel select 0b1111, data size 4, interleave 1 and cycle count 3,
   channel 1 gets bits 0, 4 and 8 of the payload. With 0b0111 and data size 4,
   channel 1 gets bits 0, 4 and 8, channel 2 bits 1, 5 and 9, channel 3 bits 2,
   6 and 10, and bits 3, 7 and 11 are padding. The draft's labels for the second
   example contradict its first and are not followed.
7. In the example with CH0 of 32 bits and CH3 of 33 bits, both channels shift 32
   cycles in one SCAN and channel 3 alone shifts its last bit in a second SCAN,
   whose only slot uses its low bit.
8. Multi-byte header fields are sent most significant byte first. Payload bits
   are taken least significant bit first from bytes in transmission order.
9. The CRC covers the SOP through the last payload byte and is sent least
   significant byte first.
10. TARGET_ID is 16 bits and 0x0000 is the unconfigured ID. CONFIGR and TARGETR
    return the device's ID, where the draft shows 0x0000.
11. RESET TYPE is 16 bits, 0x0000 TMS and 0x0001 TRST.
12. A SCAN acts on the chains only after its whole packet has passed CRC.
13. The SCAN ID addresses a group, all groups or the broadcast set, and Scan_Group
    0 is the bridge.
14. XOFF and XON describe the whole chain and are merged hop by hop.
15. BOND sets are link-level, acted on by every device and regenerated by each
    transmitter. A device never sends BONDR, and a received BONDR is forwarded as
    any response.
16. A RAW packet is executed in order and answered with RAWR. The ATE sends only
    IDLE until RAWR arrives, and then its raw pattern. The device then loops each
    lane's blocks after the elastic buffer back to the same TX lane, descrambled
    and re-scrambled, counting COUNT non-IDLE blocks from the first one after the
    switch. COUNT 0 loops until a CLEAR block or a TAP reset. Alignment is dropped
    on entry and a BOND set is needed after exit (section 6.3).
17. The proposed outbound "IDLE <n>" packet is not used.
