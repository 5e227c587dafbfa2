# Pipirima-HSTAP

Pipirima-HSTAP is a packet-driven high-speed test access block in
SystemVerilog. Test packets arrive on one, two or four bonded 64b/66b lanes,
their scan stimulus is shifted into 512 scan channels in 32 tile groups, and the
scan response returns as packets on the transmit lanes. A device that is not the
target of a packet forwards it to the next device of a daisy chain. An IEEE
1149.1 TAP and a packet bridge give access to the configuration registers. The
interface is specified in [doc/interface.rst](doc/interface.rst). This is
release 1.0 of the block with the corrections listed under Changes since
release 1.0.

## Block diagram

```
 rx_data[0..3] -> lane_rx x4 -> deskew -> framer/crc32 -> cmd ingress -> rx_buffer -> cmd executor -> scan_dist -> chan_clk, chan_scan_in
       |                           |                         |                            |   |     capture x32 <- func_clk[0..31]
       |                           +-> forward --> tx <------+-- response headers --------+   |        |
       |                                           ^  ^                                       |        v
       +---------------- RAW loop -----------------+  +-- resp_buffer <-- resp_mux <-- scan_collect (compare) <- chan_scan_out
 tx_data[0..3] <-------------------------------------+                        ^
                                                                             bridge <-- SCAN to ID 0
 tck, tms, tdi, trst_n -> pin TAP -> regs (tck mirror, core master copy, STATUS) -> every unit
```

## Features

The features below are built and exercised by the tests that `make test` runs.

* Lane receive on four lanes: block lock with bit slip, the x^58 + x^39 + 1
  descrambler, block decode with code errors, and an elastic buffer into the core
  clock that deletes and inserts IDLE blocks only and marks each deletion and
  insertion. The buffer carries one form of each block, the descrambled block
  with its class, and the columns are picked after it. It takes the core reset
  from the pin, so every block that arrives after the reset rises reaches the
  core.
* Deskew in x1, x2 and x4: alignment on BOND sets with up to 64 blocks of skew
  and a lane map from their LANE fields, IDLE removed as whole sets by the
  elastic buffers' marks, XOFF, XON and CLEAR taken as all-lane sets, loss of
  alignment with an ERROR word on TX, BOND sets passed on as BOND tokens. The
  lane FIFOs sit on the PDK's register file macros behind the RAM wrapper.
* Framer with two parallel CRC-32 engines (a word can close two packets) and
  every framing error of the specification. The length limit of 1,032 columns
  cuts only a packet that the device acts on, and a forwarded packet of any
  length passes whole.
* Command control: CONFIG enumeration, TARGET selection honoured for a packet
  that starts in the word where a TARGET ends, forward decisions, field and
  length checks, in-order execution with a queue of response headers, FRAMES
  checked against the layout in force at execution, error hold with FAIL and
  CLEAR markers, one ERROR word per entry into error hold (RX buffer overflow
  included), error hold at a framing error outside a packet (a packet whose
  S was lost), at a loss of alignment (in x1 a lost lock on lane 0) and at
  every break of the word stream other than a CLEAR, which fails the packet
  that it cuts, RESET of type TMS and TRST, RAW, and the register apply grant at
  record boundaries with the scan engine empty. A RESET of type TRST resets the
  test registers before the record behind it starts. A deselected device holds XOFF
  only for records that still owe a response, so the TARGET that deselects it
  sends no XOFF of its own.
* RX buffer of 32 KiB with records packed at column granularity, reclaim of
  failed records, XOFF at 842 and XON at 874 free words, and a 16 KiB prefetch
  FIFO of committed records.
* Scan distribution for the bridge, groups 1 to 32, all groups (0xFF) and
  broadcast (0xFE): round extraction, interleave 1, 2, 4 and 8, round size
  padding, a butterfly expand network, shift FIFOs, exact Cycle-Count shifts
  with gated channel clocks, capture and update. The clock gates are the PDK's
  integrated clock gate cell behind the clock gate wrapper.
* Capture controllers (default build), one per tile in its functional clock:
  a glitch-free switch of the tile's channel clocks to the functional clock,
  trains of one to four pulses at the programmed spacing, a four-phase handshake
  with a tag, a timeout that abandons the SCAN and returns the tile clock without
  a functional edge, and `func_rst_n` per tile. The SCANR of a capturing SCAN
  and the records behind it are released once every tile has acknowledged, so
  the next SCAN can enter the engine while this one shifts. The lean build
  captures with one scan-clock pulse.
* Response collection into SCANR in the layout of its SCAN, and broadcast
  compare (default build), tile against tile and against expected data under
  mask, with a sticky fail flag per channel and the first failing shift of each
  tile. The scan outputs are sampled at the core edge that raises the channel
  clock of the next shift, a whole scan period after the edge that launched
  them.
* Forwarding with a fixed-latency pass-through and a forward FIFO that passes
  the stream unchanged, an S rejected inside a forwarded packet and the ERROR
  words of upstream devices included, and closes a forwarded packet that a
  break of the device's own stream ends. TX arbitration at packet boundaries,
  with own responses ahead of forwarded packets that have not started while
  the RX buffer asks for XOFF, own responses with CRC, merged XOFF and XON,
  ERROR words, CLEAR and BOND regeneration, IDLE at the device rate, 64b/66b
  encoding, scrambling and striping over one, two or four lanes. The flow state
  is re-sent by the first device of a chain in place of an IDLE set and passed
  on by the others, which add no re-sends of their own.
* RAW mode (default build): RAWR, then each lane's blocks looped back to the
  same TX lane for COUNT non-IDLE blocks, or until CLEAR or a TAP reset, and
  the merged flow state at the first gap after the loop.
* Pin TAP with the IEEE 1149.1 state machine, IDCODE and BYPASS without the core
  clock, and `trst_n` acting directly. A register file with a core master copy
  and a TCK mirror, STATUS counters and flags and the COMPARE register. A pin
  write that meets a TAP reset at any instant is applied whole or dropped. The
  packet bridge, a second TAP controller run by SCAN packets to ID 0.
* The lean build (no compare, capture controllers, RAW or forwarding), which
  discards and counts the packets that it would forward.
* Concurrent assertions at the ports of `ppr_hstap`: `tx_data` zero in core
  reset, known, and framed with a 01 or 10 sync header outside RAW mode,
  `tdo_en` high exactly in Shift-IR and Shift-DR of a TAP state machine followed
  from TMS, no rising edge of any `chan_clk` while the core is in reset, and
  `tile_scan_en` high and `tile_scan_update` low in core reset.

## Changes since release 1.0

The corrections below change what is seen at the ports. The specification
states each rule.

* A packet whose S column is lost to a line error, a framing error outside a
  packet and a loss of alignment (in x1 a lost lock on lane 0) put a selected
  device into error hold, so no later Update or Capture fires over chains
  that a lost packet loaded in part (sections 3.4, 8.1 and 8.2).
* A packet cut by a break of the word stream right after its S column fails
  with error hold. Before, the S column waiting at the word boundary took the
  verdict of the next packet and could stop the device for good.
* A selected device whose ATE stops on XOFF inside a packet that the device
  forwards keeps sending its responses, or releases its XOFF until the packet
  ends (section 9.3). The received flow state decides the start of own
  responses where it arrives, so a packet that waits behind them never blocks
  a received XON. The one limit of the rule is under Limits.
* A forwarded packet passes unchanged: a rejected S stays one of its columns,
  a word of P columns inside it passes like any other word, an accepted S or a
  CLEAR that ends it adds no word, and the ERROR word of an upstream device
  passes on in its slot (sections 5.2, 6.3 and 8.2).
* A word split under the RX buffer's XOFF splits only at an accepted S, and
  closes with E and T a packet that its S cuts, so no P column is sent inside
  an open packet. A CLEAR set passes ahead of the P word that spaces the next
  start (sections 5.2 and 9.3).
* The first packet after a core reset is received (section 12.2), and the
  flow state is sent at the first gap after RAW mode (section 6.3).
* A TAP reset at any instant leaves the pin-write queue consistent (section
  11.4).
* Every scan port is timed against the clock of its own channel, with clock
  uncertainty, port loads and input transitions in the constraints.

## Measured results

The figures below come from the make targets named with them. "Unit" marks a
figure measured by a unit testbench and "top" one measured at the ports of
`ppr_hstap`.

| Quantity | Target | Measured | Make target (test) |
|----------|--------|----------|--------------------|
| Forwarding latency, three-device ring, x4, 64 blocks of skew, ATE lanes at opposite 100 ppm | at most 24 core cycles, varying by at most one | 19 to 20 cycles on every device, spread at most 1 | `make test` (top: forward_latency seed 2) |
| Forwarding latency, three-device ring, x1, opposite 100 ppm offsets | at most 24 core cycles, varying by at most one | 22 to 23 cycles, spread 1 on each device (6,180 blocks per device) | `make test` (top: forward_latency seed 1) |
| Scan-clock duty, 512 channels, D = 2, shift-only 1,024-frame SCANs on four lanes, 18 SCANs | at least 97% | 99.22% (9 gaps, the longest 2 scan cycles), both builds | `make test` (top: scan_duty) |
| Scan-clock duty with C, S and U in every SCAN, same stream | reported against 97% | 84.95% default build (capture controller trains, tile clocks of 300 to 600 MHz), 93.12% lean build (one-pulse capture) | `make test` (top: scan_duty) |
| Scan-clock duty with C, S and U in every 64-shift SCAN, capture controllers | reported against 97% | 89.04% on each of three seeds | `make test` (unit: scan_dist) |
| Scan-clock duty with C, S and U in every 64-shift SCAN, 512 channels, four lanes, capture trains checked on every tile | reported against 97% | 86.49% | `make test` (top: scan_duty_csu) |
| Scan clock at 256 channels, 40 SCANs, ATE obeying XOFF and XON at 1.2 us | never stalls | no stall, no gap over 1 scan cycle, both builds | `make test` (top: scan_no_stall), `make regress` (lean build) |
| RX buffer peak, three-device ring, x4, 64 blocks of skew per hop, each device targeted | no overflow | 356 words from the XOFF level (523 by the balance of words in and out), OVERFLOWS 0 | `make test` (top: xoff_level_ring seed 2) |
| RX buffer peak, x1, single device and ring | no overflow | 315 (single) and 359 (ring) words from the XOFF level, OVERFLOWS 0 | `make test` (top: xoff_level_single), `make regress` (top: xoff_level_ring seed 1) |
| Largest gap between IDLE sets or re-sent flow words on a device's output, ring, x1 | fewer than 4,096 blocks (one IDLE set in every 4,096) | 1,016 blocks | `make test` (top: forward_latency) |
| The same, three-device ring, x4, 64 blocks of skew, every device targeted in turn at full load | fewer than 4,096 blocks | 1,023, 1,023 and 1,534 blocks on the outputs of the three devices | `make regress` (top: idle_gap_ring) |
| Largest gap between IDLE sets or re-sent flow words on each device's output, three-device ring, x4, forwarding at full load, clocks alternating at +100 and -100 ppm | fewer than 4,096 blocks | 1,022, 1,022 and 1,533 blocks (IDLE sets alone 1,534, 1,534 and 2,045), re-sends 205 ppm from the first device alone | `make regress` (top: idle_rate seed 1) |
| The same with every device 200 ppm slower than the one before it | fewer than 4,096 blocks | 1,022, 1,022 and 1,533 blocks, IDLE sets and re-sends 1,757, 1,558 and 1,358 ppm | `make regress` (top: idle_rate seed 2) |
| Scan-clock duty with broadcast compare, 32 tiles x 16 channels, D = 2 | no loss | 100%, tile against tile at I = 1 and 8, expected and mask at I = 1, 2, 4 and 8 | `make test` (unit: scan) |
| Scan cycles without a shift between back-to-back SCANs with padded rounds and short last rounds | none | none | `make test` (unit: scan_collect, scan) |
| Core clock at the ASAP7 slow corner, default build | 2.56 ns (and 1.667 ns for the functional clocks), 5% to spare | met. Every clock has positive slack before repair (core_clk +40.0 ps, 1.6% of the period), and the layout estimate, timed against 80% of each period, meets every clock with 339 ps to spare at that aim. 363,398 cells, 91,432 registers, 82,057 um2 | `make synth` |
| Core clock at the ASAP7 slow corner, lean build | 2.56 ns, 5% to spare | met. core_clk +235.3 ps before repair (9.2% of the period), and the layout estimate meets every clock with 665 ps to spare at the aim of 80% of the period. 343,196 cells, 87,129 registers, 76,461 um2 | `make synth` |
| Worst slack of each clock before repair, default build | not negative | met. core_clk +40.0 ps, scan_clk +1,288.7 ps, rx_clk +479.6 to +723.4 ps, func_clk +356.8 to +356.9 ps, tile clocks +333.6 ps and more, tck +5,767.0 ps. Total negative slack 0 (release 1.0: -388.0 ps and -19.8 ns) | `make synth` |
| Worst slack of each clock before repair, lean build | not negative | met. core_clk +235.3 ps, scan_clk +1,285.0 ps, rx_clk +114.7 to +575.9 ps, tck +5,763.0 ps. Total negative slack 0 (release 1.0: -259.5 ps and -37.4 ns) | `make synth` |
| Layout of the default build, ASAP7, WC setup and BC hold | every net routed, no DRC violation, no negative slack | met. GDS with 0 routing DRC violations, setup at WC +377.1 ps (core_clk, a recovery check) and +674.3 ps on the functional clocks, TNS 0, hold at BC +7.5 ps (core_clk) and +18.4 ps on the functional clocks, with 20 ps of hold uncertainty in each figure. Recovery +377.1 and +1,107.0 ps and removal +68.8 and +19.6 ps at WC and BC. 473,724 cells, 60,893 um2 of cells and 31,145 um2 of 42 macros, 44.7% of the core. 311 s of synthesis and 656 s of layout on 8 cores, peak 5,527 MB | `make pnr` |
| Layout of the lean build, ASAP7, WC setup and BC hold | every net routed, no DRC violation, no negative slack | met. GDS with 0 routing DRC violations, setup at WC +812.6 ps, TNS 0, hold at BC +14.8 ps, recovery +1,145.7 and +1,834.6 ps and removal +70.8 and +19.6 ps at WC and BC. 437,675 cells, 56,382 um2 of cells and 28,336 um2 of 32 macros, 44.6% of the core. 133 s of synthesis and 714 s of layout on 8 cores, peak 5,516 MB | `make pnr` |
| Scan ports, each against the clock of its own channel, WC and BC | no negative setup or hold slack | met in both builds on all ports. Worst of the default build: `chan_scan_in` setup +1,364.8 ps, `chan_scan_out` hold +326.4 ps at BC and setup +2,171.5 ps, `tile_scan_en` setup +1,404.0 ps, `tile_scan_update` setup +1,374.5 ps. Lean build: `chan_scan_in` +1,525.6 ps, `chan_scan_out` +351.8 and +2,159.7 ps | `make pnr` |
| Equivalence of the routed netlists with the RTL | every step proved | proved in both builds by one call of `make eqcheck`, 47 proofs in 24 minutes beside coverage and gate-level runs: every unit module against its unit, the command unit from its core reset, the top module with the units as black boxes, and each routed netlist against the netlist that its layout started from (19 s and 18 s, at most 1.43 GB) | `make eqcheck` |
| Gate-level runs on the synthesized and routed netlists from unknown values | pass, every control flop known after reset | met. Default one_lane_e2e and raw_clear (x4) pass on the synthesized netlist with all 21,785 control flops known at each of 12 and 32 checks, and on the routed netlist with all 21,701. Lean one_lane_e2e and random_traffic seed 5 (x4) pass on the synthesized netlist with all 18,985 control flops known at each of 12 and 110 checks, and on the routed netlist with all 18,525 | `make gls`, `make gls GLS_BUILD=lean` |
| Gate-level reset check against a planted fault | fails | a copy of each default netlist of the release 1.0 revision with the reset of one counter flop tied off fails one_lane_e2e with 1,020 to 1,023 control flops unknown, not repeated on this revision | `make gls GLS_TESTS=one_lane_e2e/1` on the copies |
| Formal proofs | proved, or bounded with the depth stated | proved: async FIFO, clock mux, TAP controller, forwarder count and no-drop, deskew lane FIFO occupancy and order, shift sequencer whole-cycle pauses. Bounded: forwarder order (12), sequencer order (27), failed records never released (11) and never firing Update or Capture behind a FAIL marker (20), and a TAP reset at any instant leaving the pin-write queue consistent (40 solver steps, about three TCK cycles with the queue open). Failed: the clock mux with flops that may take either value of a changing input (see Known issues) | `make formal`, `make formal-long` |
| Line and branch coverage | 90% of lines and branches of each build | met by the figures, but the run fails: default 99.0% of lines and 96.9% of branches after exclusions (90.6% and 96.1% before), lean 98.5% and 95.1% (87.0% and 92.4% before), over the 188 runs of the lists that passed, and `make coverage` fails because the three seeds of the forward unit testbench fail under its simulator and are not counted (see Known issues) | `make coverage` |
| Functional coverage bins | every bin hit or listed with its reason | met: 144 of 144 bins hit over 33 default and 50 lean top-level runs, one bin left out as impossible (verification plan, section 8.2) | `make coverage` |
| Mutants of every unit (101 rows) | every one killed, proved equivalent or waived (at most two) | met: 82 killed, 15 proved equivalent, 2 waived (m040, m055) | `make mutants` |

The figures of `make test`, `make mutants`, `make synth`, `make pnr`, `make
eqcheck` and `make gls` are of this revision, and `make regress` passed on
it (see Running). `make coverage` and
the clock_mux_race job of `make formal-long` were run on this revision. The
other formal-long jobs are of a revision before the changes to the tile
clock switch and the capture controller, and were not run again. They read
neither of those two files. That of the
planted gate-level fault is of the release 1.0 revision and was not measured
again. The synthesis and equivalence
figures are of the netlist that keeps the 17 units as modules, which `make
synth` and `make pnr` write. Both layouts start from that netlist, and `make
eqcheck` proves each routed netlist against it. The test and mutant figures
come from the run of `.ci/run` described under Running. The RX buffer
level is not visible at the ports and is inferred by the testbench. Each
figure comes from one run (see section 7 of the
[verification plan](doc/verification.rst)).

## Not built

The features and checks below are not built or not run.

* A proof of the whole netlist in one run. The chain from the RTL to each
  routed netlist is proved in the steps of the table. The proof of the whole
  netlist against the whole RTL (`make eqcheck EQ_WHOLE=1`) gave no answer
  within 1,800 s on an earlier revision of the RTL and was not run on this
  one.
* DRC and LVS of the GDS outside the router, and the last repair pass of the
  layout flow (`SKIP_LAST_GASP`), which is left out for run time.
* Gate-level runs of the ring. The netlist runs as one device, because three
  copies of it do not fit in the memory of the machine.
* Unbounded proofs of the forwarder's and the shift sequencer's order, of
  the two checks that a failed record fires no Update or Capture, and of the
  pin-write queue against a TAP reset. These are bounded (depths 11 to 27,
  and 40 solver steps for the queue, `make formal-long`). The deskew lane FIFO's order
  and occupancy, the forwarder's count and no-drop and the shift sequencer's
  whole-cycle pauses are proved.
* An 8b/10b front end, a 128b/130b lane option, a PRBS31 checker for RAW mode,
  an IEEE 1687 network behind the bridge and packet injection from a host port.

## Known issues

The issues below are open. No test of `make test` fails, and `dv/known_failures` lists none.

* The tile clock switch samples its asynchronous select in flops of both
  clocks. If the select falls during a switch to the functional clock just as
  a core clock edge and a functional clock edge meet it, within about a flop's
  setup and clock to output time, both sides can take their request and both
  gates pass for a cycle. A request flop and a busy flop of one side can also
  take such a select differently, which opens the same window. The clock_mux
  proof and the clock bench let every flop settle to its input, so they do
  not reach this case. The clock_mux_race job, the same proof with each flop
  of the switch free to take the old or the new value of a changing input,
  fails on it, so `make formal-long` fails. In the block the select
  falls during that switch only when the capture times out or the tile's
  `func_rst_n` is asserted. The tile gate behind the switch is closed in both
  cases, and the switch settles with the next edges of both clocks, or is
  reset by the timeout, before that gate opens again. That is shown by
  reading the capture controller, not by a test.
* The forward unit testbench fails its directed checks of the close placed in
  the transmitter slot under the coverage simulator (Verilator), on all three
  seeds, so `make coverage` fails and counts none of their points. The same
  seeds pass in `make test`. This was seen again in the coverage run of this revision, where
  the first failing check is a close offered for a slot that cannot take
  it. The cause is taken to be the order in which that testbench
  and the Verilator model see the transmitter slot at a clock edge, and it was
  not traced (verification plan, section 8.3).

## Limits

The block and its checks have the limits below. None of them is a known data
corruption, and the one hang needs an ATE that breaks the rules of the
specification.

* A device that holds responses under its RX buffer's XOFF keeps that XOFF for
  good if the ATE stops inside a packet of more than 121 words that the device
  forwards, and the response buffer is full. Only an over-length TARGET or
  CONFIG, a packet with a response code, or a command to another device while
  a deselected device still has responses pending (against the TARGET rule)
  can be that long (interface specification, sections 5.3 and 9.3). No test
  reaches this case.

* A forwarded packet that a break of the device's own word stream ends (a
  loss of alignment or a split word) is closed with an E column and a T
  column. Where the close cannot take the place of the packet's last columns,
  it is a word of its own, and the forwarding latency then grows by a word
  until removed IDLE blocks give the slot back (interface specification,
  section 5.2).
* Forwarded words and link words that wait at a packet boundary go ahead of
  a device's ERROR word, so a CLEAR set that closely follows a failed packet
  can be regenerated on TX before the ERROR word of that packet (interface
  specification, section 8.2). The ATE cannot tell from the position of an
  ERROR word which CLEAR interval held the error.
* `trst_n` has no input delay on TCK, so that the estimate of synthesis does
  not time its asynchronous path to `tdo_en`. Its release is therefore not
  timed against TCK in the layout either.
* Every scan port is timed against the clock of its own channel from the
  clock tree on. Before the tree the channel clocks are ideal, so synthesis
  times them as one scan clock. The clock uncertainty, port loads and input
  transitions of the constraints are assumed values, each with its reason in
  the layout flow document (section 2.1), and not figures of a receiver or a
  board.
* A packet that lies wholly in the dropped part of a split x1 or x2 word is
  lost without a framing error (interface specification, section 8.1). That
  takes two damaged IDLE blocks between two link words in x1, or an IDLE set
  damaged on both lanes in x2.
* A word of E columns outside a packet passes a device as an ERROR word, so
  damaged blocks that fill a whole word also reach the ATE as one.
* The gate-level reset check counts the registers of `dv/gls/data_registers`
  as data, each with its reason (verification plan, section 7.2). The layout
  removes control flops that drive no load (84 of the default netlist and 460
  of the lean one), and the runs on the routed netlists cannot check those.
* Two mutants are waived (m040 and m055), because no port can see either
  fault and the reset-started proof of each ends without an answer. m055 sets
  the collector's setup bank valid at the start of a setup, where the design
  clears it. The flag is read only outside a setup, and the end of every setup
  sets it in the design as well, so the two differ only while nothing reads the
  flag.
* Only the capture tests and random_traffic run the tile functional clocks
  free. The other tests start a tile clock at its capture, so only those tests
  meet the clock switch at arbitrary phases.
* With C, S and U in every SCAN, the sequencer waits for the acknowledge of
  every tile, so the slowest tile clock sets the length of the capture. The
  testbench gives each tile a clock of its own between 300 and 600 MHz, and
  the capture then takes 8 scan cycles from the request to the last
  acknowledge, against 6 with every tile at 600 MHz.

## Running

| Command             | What it does |
|---------------------|--------------|
| `make lint`         | Verilator -Wall and slang on the default and lean builds |
| `make test`         | every unit testbench, the top-level tests on both builds and the OpenOCD walk, on fixed seeds |
| `make top-NAME`     | one top-level test (`SEED=n`, `LEAN=1`, `ARGS="+RING=1 ..."`) |
| `make elab`         | synthesis front end reads both builds and refuses latches, loops, undriven and multiply driven nets, reads past an array end and functions that read module signals |
| `make mutants`      | the planted one-line RTL faults of the enabled units, each against its test |
| `make mutant-proofs` | every equivalence proof of a surviving mutant run afresh, recorded in `dv/mutants/proved` (outside CI) |
| `make synth`        | synthesis of both builds at the ASAP7 slow corner with the constraints in `syn/`, aimed at 80% of each period, and a check that no clock has negative slack before repair (outside CI) |
| `make model`        | the two protocol models (outside CI) |
| `make regress`      | the long seeds kept out of `make test` and the random_traffic runs of `dv/top/regress_seeds`, over more seeds and settings (outside CI, `JOBS=n`) |
| `make formal`       | the short SymbiYosys jobs of `formal/` (in CI) |
| `make formal-long`  | the long and bounded jobs of `formal/` (outside CI) |
| `make coverage`     | line and branch coverage of the RTL under Verilator, per unit and build, and the functional bins (outside CI, `JOBS=n`) |
| `make cover-bins`   | the functional coverage bins merged over the top-level runs of `make test` or `make top-NAME` |
| `make pnr`          | synthesis and layout of both builds to GDS on ASAP7 with the settings in `syn/` (outside CI, `NUM_CORES=n`) |
| `make eqcheck`      | equivalence of the synthesized netlist with the RTL, each unit module against its unit and the top module with the units as black boxes, `EQ_WHOLE=1` for the whole block in one proof, and of the routed netlist with the synthesized one (outside CI) |
| `make gls`          | one_lane_e2e and a four-lane test on the synthesized and routed netlists from unknown values, with every control flop checked known after reset (outside CI, `GLS_BUILD=lean`) |

CI runs `bash .ci/run`, which installs its packages, calls `make lint`, `make
elab` and `make formal`, and then runs `make mutants` and the test command `make test` side by
side in one pool of simulator slots, one slot a core. A waiting test takes a free
slot before a waiting mutant, and `make test` starts its jobs longest first by
the processor seconds in `dv/bin/durations`.

On this revision a run of `.ci/run` from a fresh clone with an empty home
folder and four slots (`JOBS=4`), beside `make coverage`, passed in 30 min
33 s. `make test` passed all 260 jobs in 1,443 s (106.5 processor minutes) on the
four slots that it shares with the mutants, and `make mutants` ended with it (82 killed, 15
proved equivalent, 2 waived). A run held to two cores (`JOBS=2 taskset -c
0,1`) on an otherwise idle machine passed in 63 min 35 s, with `make test` at
3,353 s on the two shared slots and 103.6 minutes of processor time. On a
revision before the tile clock switch and capture controller changes the
same two-core run took 43 min 56 s, with `make test` at 2,342 s and 72.9
minutes of processor time. The cause of the difference was not traced.
On the revision before the fill-word and core_clk changes, a run with four
slots (`JOBS=4`) on an otherwise idle machine passed in 10 min 29 s, with
`make test` at 518 s, and a run held to two cores (`JOBS=2 taskset -c 0,1`)
beside a coverage run passed in 31 min 33 s, with `make test` at 1,611 s.

`make formal-long` jobs, each on one core beside the other runs, on a
revision before the changes to the tile clock switch and the capture
controller, whose files no long job but clock_mux_race reads: the deskew lane FIFO job proved in 822 s and its order without a
bound in 2,287 s, forwarder order was bounded at 12 in 923 s, sequencer order
at 27 in 213 s and 200 s, failed records never released at 11 in 553 s,
never firing Update or Capture at 20 in 204 s, and the pin-write queue
against a TAP reset at 40 steps in 181 s. On this revision clock_mux_race
failed in both tasks within 1 s each.

The proofs of surviving mutants are kept while their inputs are unchanged
(see `dv/mutants/README.rst`), which saves about 25 minutes of processor time
a run. The top-level jobs of `make test` and `make top-NAME` start from a
compiled design that is kept in `build/test/cache` for each build, and every
simulator run is held to one simulation thread (see [tools/](tools/README.rst)).
Each ring and four-lane run holds about 2.2 GB.

`make coverage` stays out of CI. A whole run of it on the release revision
took 57 minutes and 4.6 hours of processor time on six processes (`JOBS=6`),
and on this revision 113.6 minutes on four processes (`JOBS=4`) beside
equivalence, gate-level, regress and CI runs,
which is over two hours on two cores and beyond the 120 minutes that a CI run
may take (verification plan, section 8.3). The layout, equivalence and
gate-level targets stay out of CI too. On this revision `make pnr` took 30
minutes on eight cores for the two builds one after the other, `make eqcheck`
24 minutes and the eight runs of `make gls` of both builds about 24 minutes,
each beside other runs, more than the CI run on two cores allows.

`make regress` runs the seeds kept out of `make test` for their run time, listed
in `dv/top/testlist_long`, `dv/top/testlist_lean_long` and
`dv/unit/*/seeds_long`. They are random_traffic seeds 2 (three-device ring, 80
commands), 4 (random start state), 8 (one device, without a time limit) and 9
(x2 ring), raw_count seed 8 (x4
ring, COUNT 1,000), idle_rate seeds 1 and 2, xoff_level_ring seed 1 (x1 ring),
target_two_packets_one_word seed 2 (x4 ring), scan_no_stall on the lean build,
idle_gap_ring, layout_sweep on both builds, capture_trains with every train,
one_lane_e2e in x2 without skew, in x2 with 64 blocks of skew and in x4 with
48, target_two_packets_one_word in x2, bridge_moves and scan_kinds on both
builds, seeds 2 and 3 of the scan unit testbench,
the lean runs of reg_same_cycle, four bond tests, scan_duty_csu and
random_traffic seeds 6 to 8, and the long seeds of the lean unit testbenches.
idle_rate, idle_gap_ring, layout_sweep, bridge_moves and scan_kinds run only
there, and every other test keeps a seed in `make test`. The tx unit
testbench in `make test` checks the IDLE spacing of the device's own
responses, which idle_rate relies on. `make regress` on this revision, with
`JOBS=2` beside `make coverage`, `make eqcheck` and `make gls`, passed all
61 long runs in 988 s (43.0 processor minutes) and all 24 random_traffic
runs of `dv/top/regress_seeds` in 1,155 s (74.0 processor minutes), 36
minutes in all. The `make regress` figures of the table come from its logs
on an earlier revision. Of this run, the idle gap, idle rate and ring RX
buffer figures were read and are the same, and the others were not
compared.

The commands of the simulator and the synthesis tool are kept in
[tools/](tools/README.rst).

## Layout

| Folder      | Contents |
|-------------|----------|
| `rtl/`      | the design, one folder per unit, with `ppr_default.f` and `ppr_lean.f` |
| `dv/`       | unit testbenches, the top-level testbench, test inputs in `dv/tests/cases`, the mutant table |
| `doc/`      | specification, verification plan, design review record, model report, layout flow |
| `syn/`      | timing constraints of the block, layout settings and the layout report |
| `formal/`   | SymbiYosys proofs, each a harness and a job file |
| `model/`    | Murphi models of the link protocol |
| `sw/`       | register header |
| `tools/`    | tool commands and versions |
