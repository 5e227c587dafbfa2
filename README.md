# Pipirima-HSTAP

Pipirima-HSTAP is a packet-driven high-speed test access block in
SystemVerilog. Test packets arrive on one, two or four bonded 64b/66b lanes,
their scan stimulus is shifted into 512 scan channels in 32 tile groups, and the
scan response returns as packets on the transmit lanes. A device that is not the
target of a packet forwards it to the next device of a daisy chain. An IEEE
1149.1 TAP and a packet bridge give access to the configuration registers. The
interface is specified in [doc/interface.rst](doc/interface.rst).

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
  with its class, and the columns are picked after it.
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
  included), RESET of type TMS and TRST, RAW, and the register apply grant at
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
* Forwarding with a fixed-latency pass-through and a forward FIFO, TX
  arbitration at packet boundaries, own responses with CRC, merged XOFF and XON,
  ERROR words, CLEAR and BOND regeneration, IDLE at the device rate, 64b/66b
  encoding, scrambling and striping over one, two or four lanes. The flow state
  is re-sent by the first device of a chain in place of an IDLE set and passed
  on by the others, which add no re-sends of their own.
* RAW mode (default build): RAWR, then each lane's blocks looped back to the
  same TX lane for COUNT non-IDLE blocks, or until CLEAR or a TAP reset.
* Pin TAP with the IEEE 1149.1 state machine, IDCODE and BYPASS without the core
  clock, `trst_n` acting directly; register file with a core master copy and a
  TCK mirror, STATUS counters and flags, the COMPARE register; the packet bridge,
  a second TAP controller run by SCAN packets to ID 0.
* The lean build (no compare, capture controllers, RAW or forwarding), which
  discards and counts the packets that it would forward.
* Concurrent assertions at the ports of `ppr_hstap`: `tx_data` zero in core
  reset, known, and framed with a 01 or 10 sync header outside RAW mode,
  `tdo_en` high exactly in Shift-IR and Shift-DR of a TAP state machine followed
  from TMS, no rising edge of any `chan_clk` while the core is in reset, and
  `tile_scan_en` high and `tile_scan_update` low in core reset.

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
| The same with every device 200 ppm slower than the one before it | fewer than 4,096 blocks | 1,022, 1,022 and 1,533 blocks, IDLE sets and re-sends 1,757, 1,558 and 1,358 ppm (5,115 blocks on the third device at the earlier ATE rate of one set in 1,024 blocks) | `make regress` (top: idle_rate seed 2) |
| Scan-clock duty with broadcast compare, 32 tiles x 16 channels, D = 2 | no loss | 100%, tile against tile at I = 1 and 8, expected and mask at I = 1, 2, 4 and 8 | `make test` (unit: scan) |
| Scan cycles without a shift between back-to-back SCANs with padded rounds and short last rounds | none | none | `make test` (unit: scan_collect, scan) |
| Core clock at the ASAP7 slow corner, default build | 2.56 ns (and 1.667 ns for the functional clocks), 5% to spare | missed: the layout estimate misses the 1,667 ps clock by 31 ps at the clock switch of a tile, whose crossing from the core clock it times although the clocks are asynchronous, 356,585 cells, 91,207 registers, 81,302 um2 with the units kept as modules (the flat netlist of the same RTL: missed by 25 ps, 352,555 cells, 90,828 registers, 81,123 um2) | `make synth` (default build alone) |
| Core clock at the ASAP7 slow corner, lean build | 2.56 ns, 5% to spare | missed: the layout estimate meets core_clk with 31 ps to spare, short of the 128 ps asked, and core_clk is at -238 ps before repair, 340,478 cells, 86,960 registers, 76,115 um2 with the units kept as modules (the flat netlist of the same RTL: met with 23 ps, 320,726 cells, 84,062 registers, 74,005 um2) | `make synth` (lean step alone) |
| Worst slack of each clock before repair, default build | not negative | core_clk -385 ps, scan_clk +1,409 ps, rx_clk -188 to +265 ps, func_clk +279 to +330 ps, tck +5,883 ps with the units kept (flat: core_clk -428 ps, rx_clk -80 to +338 ps, func_clk +319 to +602 ps) | `make synth` (default build alone) |
| Worst slack of each clock before repair, lean build | not negative | core_clk -238 ps, scan_clk +1,401 ps, rx_clk +197 to +210 ps, tck +5,883 ps with the units kept (flat: core_clk -285 ps, rx_clk +347 to +476 ps) | `make synth` (lean step alone) |
| Layout of the default build, ASAP7, WC setup and BC hold | every net routed, no DRC violation, no negative slack | met: GDS written with 0 routing DRC violations, setup at WC +242.6 ps (core_clk, recovery of the tile clock switch flops on a half cycle), TNS 0, hold at BC +16.6 ps, recovery +242.6 and +702.2 ps and removal +71.5 and +27.3 ps at WC and BC, `chan_scan_out` setup +2,341.1 ps at WC and hold +372.2 ps at BC at the shared edge; 405,218 cells, 55,641 um2 of cells and 31,145 um2 of 42 macros, 42.6% of the core; 295 s of synthesis and 640 s of layout on 4 cores, peak 5,019 MB | `make pnr` |
| Layout of the lean build, ASAP7, WC setup and BC hold | every net routed, no DRC violation, no negative slack | met: GDS written with 0 routing DRC violations, setup at WC +601.0 ps, TNS 0, hold at BC +13.6 ps, recovery +659.7 and +1,556.7 ps and removal +73.5 and +30.2 ps at WC and BC, `chan_scan_out` setup +2,313.2 ps and hold +366.1 ps; 372,473 cells, 51,673 um2 of cells and 28,336 um2 of 32 macros, 42.4% of the core; 115 s of synthesis and 612 s of layout on 4 cores, peak 5,331 MB | `make pnr` (lean step rerun alone, see below) |
| Equivalence of the routed netlists with the RTL | every step proved | proved in both builds by one call of `make eqcheck` in 23 min 12 s, peak 2.6 GB: the netlist that keeps the units, which the layouts started from byte for byte, against the RTL (every unit module, 22 with the variants of the lane receiver and the reset synchronizer, against its unit, the command unit from its core reset, and the top module with the units as black boxes, each proof within 108 s and 1 GB), and each routed netlist against that netlist (10 s default, 15 s lean); the whole netlist in one proof gave no answer within 1,800 s on an earlier RTL | `make eqcheck` |
| Gate-level runs on the synthesized and routed netlists from unknown values | pass, every control flop known after reset | default: one_lane_e2e and raw_clear (x4) pass on the synthesized netlist that keeps the units with all 21,509 control flops known at each of 12 and 32 checks, and on its routed netlist with all 21,387 known; lean: one_lane_e2e and random_traffic seed 5 (x4) pass on the synthesized netlist with all 18,779 known at each of 12 and 110 checks, and on its routed netlist with all 18,301 known; a copy with the reset of one counter flop tied off fails on both default netlists | `make gls`, `make gls GLS_BUILD=lean` |
| Formal proofs | proved, or bounded with the depth stated | proved: async FIFO, clock mux, TAP controller, forwarder count and no-drop, deskew lane FIFO occupancy, shift sequencer whole-cycle pauses; bounded: forwarder order (depth 7), deskew FIFO order (12), sequencer order (18), failed records never released (10) and never firing Update or Capture behind a FAIL marker (17) | `make formal`, `make formal-long` |
| Line and branch coverage | 90% of lines and branches of each build | default build 98.5% of lines and 96.5% of branches after exclusions (89.3% and 95.5% before), lean build 98.8% and 98.2% (86.4% and 94.2% before), both met, over 104 passing runs (67 top-level, 37 unit) of a stopped run on the RTL before the last merges, counted once per source position, 83 runs not run (see Not built) | `make coverage` |
| Functional coverage bins | every bin hit or listed with its reason | 144 of 144 bins hit over 31 default and 36 lean top-level runs, one bin left out of the plan as impossible (verification plan, section 8.2) | `make coverage` |
| Mutants of every unit (75 rows) | every one killed, proved equivalent or waived (at most two) | 64 killed, 9 proved equivalent, 2 waived (see Known issues) | `make mutants` |

Every figure of the table is of the final RTL, with the scan outputs sampled
a whole scan period after their launch, except the coverage figures, which are
of the RTL before the sampling change, the third round of pipelining and the
hold of the executor's layout flags. The synthesis and equivalence figures are of the
netlist that keeps the 17 units as modules, which `make synth` and `make pnr`
write. The layouts of both builds were made from that netlist by one call of
`make pnr`, which laid out the default build in full and then ended on the lean
build's GDS merge because the disk was full. The lean build was laid out again
alone by the same script on the same commit, and its timing report is the same
byte for byte. `make eqcheck` was then run once on both builds with the
routed netlists of these layouts, and the netlist that it synthesized was the
one that each layout started from, byte for byte. The test and mutant
figures come from the local run of `.ci/run` described under Running. The RX
buffer level is not visible at the ports and is inferred by the testbench.
Each figure comes from one run on a shared machine (see section 7 of the
[verification plan](doc/verification.rst)).

## Not built

The features and checks below are not built or not run.

* A proof of the whole netlist in one run. The chain from the RTL to each
  routed netlist is proved in the steps of the table, but the proof of the whole
  netlist against the whole RTL gave no answer within 1,800 s on the RTL before
  the sampling change and was not tried on the final RTL.
* DRC and LVS of the GDS outside the router, and the last repair pass of the
  layout flow (`SKIP_LAST_GASP`), which is left out for run time.
* Gate-level runs of the ring. `make gls` passes on the synthesized and the
  routed netlists of both builds, but the netlist runs as one device without
  the ring.
* Unbounded proofs of order. The forwarder's count and no-drop, the deskew lane
  FIFO's occupancy and the shift sequencer's whole-cycle pauses are proved, but
  their order properties and the two checks that a failed record fires no Update
  or Capture are bounded (depths 7 to 18, `make formal-long`).
* A whole run of `make coverage`, and coverage of the merged RTL. The target
  takes longer than the 120 minutes that CI allows on two cores, so it stays
  out of CI. Its last run, on the RTL before the sampling change, the third
  round of pipelining and the flag reset were merged, was stopped after 2 h
  31 min with 83 of its 188 runs not run, most of them unit testbench seeds, and
  the figures in the table come from the 104 runs that had passed (see the
  verification plan, section 8.3). The exclusion list was carried to the merged
  RTL by its diff, and the merged RTL has not been measured.
* An 8b/10b front end, a 128b/130b lane option, a PRBS31 checker for RAW mode,
  an IEEE 1687 network behind the bridge and packet injection from a host port.

## Known issues

The issues below are open. The tests they make fail still run in CI and are
counted apart (see `dv/known_failures`).

* `make synth` fails on both builds, because core_clk has negative paths
  before repair (-385 ps in the default build and -238 ps in the lean build),
  and in the default build also because the layout estimate misses the
  1,667 ps functional clocks by 31 ps. That estimate times the crossing of a
  tile's clock switch, from the falling-edge enable of the core side through
  one gate to the request flop of the functional side, although the
  constraints declare the two clocks asynchronous, and a false path between
  the two clocks, tried once, left it as it was and was not kept. The lean
  build meets the estimate with 31 ps to spare. The paths negative before
  repair run through the deskew lane FIFO count of the other lanes, the shift
  sequencer's state, the RX buffer writer's free column count, the executor's
  record header into the response queue, the layout check and the bridge job,
  the command ingress length from the framer output and the lane alignment
  offset on the receive clocks, and the set changes by some hundreds of
  picoseconds from one synthesis run to the next. The layout, which times the
  block in full after repair, meets every clock in both builds.
* `trst_n` has no input delay on TCK, so that the estimate of synthesis does not
  time its asynchronous path to `tdo_en`, and its release is therefore not
  timed against TCK in the layout either.
* `chan_scan_out` is timed against one generated scan clock on all 512
  `chan_clk` ports, whose latency the flow takes from the latest of those
  ports, and no timing per port was run. In the lean build the clock tree step
  builds no tree below the scan clock gate that drives the 512 channel gates,
  so the repair of that step works on an unbuffered net. The routed lean
  netlist has the net buffered and its final report is met.
* The gate-level reset check counts the registers of `dv/gls/data_registers`
  as data, each with its reason. Those of the RX buffer, the executor and the
  scan extractor are compared with the RTL in section 7.2 of the verification
  plan. On the netlist that keeps the units, raw_clear seed 2 left the first
  flag and the low column of an empty scan extractor head unknown at 9 of its
  32 checks, where the RTL holds the first flag unknown over the same span and
  keeps the column known only because its search takes an unknown bit as
  false, so both were added to the list beside the head's last flag. The
  head's valid flag stays a control flop. The layout removes 122 control flops
  of the default netlist and 478 of the lean one that drive no load, and the
  routed runs cannot check those.
* Two mutants are waived (m040 and m055). No port can see either fault, but
  the reset-started proof of each ends without an answer. m055 sets the
  collector's setup bank valid at the start of a setup, where the design clears
  it. The flag is read only outside a setup, and the end of every setup sets it
  in the design as well, so the two differ only while nothing reads the flag.
* A forwarded packet that an accepted S ends without a T is closed with E and
  T, and the close may take the place of columns already received (section
  5.2), so such a failed packet can arrive shorter than it was sent.
* Only the capture tests and random_traffic run the tile functional clocks
  free. The other tests start a tile clock at its capture, so only those tests
  meet the clock switch at arbitrary phases.
* The default build's scan-clock duty with C, S and U in every 1,024-frame SCAN
  is 84.95% (scan_duty), where 87.13% was first reported. The pipelining did
  not cause the fall, and the RTL gives 87.13% again when every tile clock of
  the testbench runs at 600 MHz (a local run with the clock range narrowed).
  The first figure was measured while every tile shared one 600 MHz functional
  clock, and the testbench now gives each tile a clock of its own between 300
  and 600 MHz. The sequencer waits for the acknowledge of every tile, so the
  slowest tile clock sets the capture, which takes 8 scan cycles from the
  request to the last acknowledge instead of 6. From the last acknowledge to
  the first shift takes the 2 scan cycles of the scan-enable settle in both
  cases. The testbench's stop of idle tile clocks is not the cause, since the
  duty is 84.76% with the tile clocks running free.
* random_traffic seed 5 of the lean build fails under Verilator, whose
  constraint solver fails six of its command randomizations, which the test
  counts as errors. It passes in the simulator. `make coverage` therefore ends
  with an error even when every other run passes.
* The simulator sometimes restarts a run after an internal fault of its own,
  which about doubles the run time of that job.

## Running

| Command             | What it does |
|---------------------|--------------|
| `make lint`         | Verilator -Wall and slang on the default and lean builds |
| `make test`         | every unit testbench, the top-level tests on both builds and the OpenOCD walk, on fixed seeds |
| `make top-NAME`     | one top-level test (`SEED=n`, `LEAN=1`, `ARGS="+RING=1 ..."`) |
| `make elab`         | synthesis front end reads both builds and refuses latches, loops, undriven and multiply driven nets, reads past an array end and functions that read module signals |
| `make mutants`      | the planted one-line RTL faults of the enabled units, each against its test |
| `make mutant-proofs` | every equivalence proof of a surviving mutant run afresh, recorded in `dv/mutants/proved` (outside CI) |
| `make synth`        | synthesis of both builds at the ASAP7 slow corner with the constraints in `syn/` (outside CI) |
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

The last local run of `.ci/run` was made on the final RTL and tests from a
fresh clone with an empty home folder, held to two cores (`JOBS=2 taskset -c
0,1`) while `make regress` and `make eqcheck` ran on the other six. It passed
in 28 min 42 s. Lint, elab and formal took about 2.5 minutes, and `make test`
and `make mutants` side by side then ended after 1,572 s. `make test` took
1,383 s on the two slots and 42.0 minutes of processor time, and all 210 jobs
passed, the longest (xoff_level_ring seed 2) at 122 s of processor time. The
mutants gave 64 killed, 9 proved equivalent from kept proofs and 2 waived. A
run just before it with `JOBS=5`, while a layout held four other cores and
gate-level runs two, passed in 15 min 49 s, and its `make test` took 789 s on
five slots and 69.3 minutes of processor time, so the processor time of a job
grows markedly when the machine is busy. In that run m041 was not placed,
because the pipelining had moved its line and the harness found several lines
of its text, and its line number was corrected before the two-core run.

Three changes brought the two-core time from 78 minutes to under the hour. The
nine mutant proofs are kept while their inputs are unchanged (see
`dv/mutants/README.rst`), which saves about 25 minutes of processor time that
they had spent on every run. idle_rate (both seeds), idle_gap_ring, the x1 ring
run of xoff_level_ring, the x4 ring run of target_two_packets_one_word,
random_traffic seeds 4 and 9 and the lean scan_no_stall, about 1,500 s of
processor time, moved to `make regress`. The rest of the cut came from a
quieter machine than in the 78-minute run. The x1 ring run of xoff_level_ring
took 128 s of processor time on the RTL and testbench of an earlier day and 175
to 181 s on a later one, on a single free core with both, and the cause of that
growth has not been traced.

The top-level jobs of `make test` and `make top-NAME` start from a compiled
design that is kept in `build/test/cache` for each build, which saved about
40 s of processor time a run on two cores, and every simulator run is held to
one simulation thread (see [tools/](tools/README.rst)). The 126 top-level runs
that passed in both this run and the six-core run before these changes gave the
same measured values and check counts. Each ring and four-lane run holds about
2.2 GB.

`make regress` runs the seeds kept out of `make test` for their run time, listed
in `dv/top/testlist_long`, `dv/top/testlist_lean_long` and
`dv/unit/*/seeds_long`. They are random_traffic seeds 2 (three-device ring, 80
commands), 4 (random start state), 8 and 9 (x2 ring), raw_count seed 8 (x4
ring, COUNT 1,000), idle_rate seeds 1 and 2, xoff_level_ring seed 1 (x1 ring),
target_two_packets_one_word seed 2 (x4 ring), scan_no_stall on the lean build,
idle_gap_ring, layout_sweep on both builds, capture_trains with every train,
one_lane_e2e in x2 without skew, in x2 with 64 blocks of skew and in x4 with
48, target_two_packets_one_word in x2, bridge_moves and scan_kinds on both
builds, seeds 2 and 3 of the scan unit testbench,
the lean runs of reg_same_cycle, four bond tests, scan_duty_csu and
random_traffic seeds 6 to 8, and the long seeds of the lean unit testbenches.
idle_rate, idle_gap_ring, layout_sweep, bridge_moves and scan_kinds run only
there, and every other test keeps a seed in `make test`. The tx unit testbench in `make test` checks the
IDLE spacing of the device's own responses, which idle_rate relies on. The
last `make regress`, on the final RTL and testbench from a fresh clone with
`JOBS=5` on six cores shared with an equivalence run, passed all 61 long runs
in 354 s (32.6 processor minutes) and all 24 random_traffic runs of
`dv/top/regress_seeds` in 519 s (47.3 processor minutes), and the `make
regress` figures of the table were read again from its logs.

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
