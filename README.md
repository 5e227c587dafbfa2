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
  tile.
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
| Scan-clock duty, 512 channels, D = 2, shift-only 1,024-frame SCANs on four lanes, 18 SCANs | at least 97% | 99.31% (8 gaps, the longest 2 scan cycles), both builds | `make test` (top: scan_duty) |
| Scan-clock duty with C, S and U in every SCAN, same stream | reported against 97% | 84.95% default build (capture controller trains), 93.12% lean build (one-pulse capture) | `make test` (top: scan_duty) |
| Scan-clock duty with C, S and U in every 64-shift SCAN, capture controllers | reported against 97% | 89.04% on each of three seeds | `make test` (unit: scan_dist) |
| Scan-clock duty with C, S and U in every 64-shift SCAN, 512 channels, four lanes, capture trains checked on every tile | reported against 97% | 86.49% | `make test` (top: scan_duty_csu) |
| Scan clock at 256 channels, 40 SCANs, ATE obeying XOFF and XON at 1.2 us | never stalls | no stall, no gap over 1 scan cycle, both builds | `make test` (top: scan_no_stall) |
| RX buffer peak, three-device ring, x4, 64 blocks of skew per hop, each device targeted | no overflow | 356 words from the XOFF level (523 by the balance of words in and out), OVERFLOWS 0 | `make test` (top: xoff_level_ring seed 2) |
| RX buffer peak, x1, single device and ring | no overflow | 315 (single) and 359 (ring) words from the XOFF level, OVERFLOWS 0 | `make test` (top: xoff_level_single, xoff_level_ring) |
| Largest gap between IDLE sets or re-sent flow words on a device's output, ring, x1 | fewer than 4,096 blocks (one IDLE set in every 4,096) | 2,040 blocks | `make test` (top: forward_latency) |
| The same, three-device ring, x4, 64 blocks of skew, every device targeted in turn at full load | fewer than 4,096 blocks | 2,056, 2,056 and 3,403 blocks on the outputs of the three devices | `make test` (top: idle_gap_ring) |
| Largest gap between IDLE sets or re-sent flow words on each device's output, three-device ring, x4, forwarding at full load, clocks alternating at +100 and -100 ppm | fewer than 4,096 blocks | 2,046, 2,046 and 3,069 blocks (IDLE sets alone 3,070, 3,070 and 4,093), re-sends 195 ppm from the first device alone | `make test` (top: idle_rate seed 1) |
| The same with every device 200 ppm slower than the one before it | fewer than 4,096 blocks | 2,046, 3,069 and 5,115 blocks, IDLE sets and re-sends 780, 580 and 380 ppm, measured before this round's pipelining (fails, see Known issues) | `make test` (top: idle_rate seed 2) |
| Scan-clock duty with broadcast compare, 32 tiles x 16 channels, D = 2 | no loss | 100%, tile against tile at I = 1 and 8, expected and mask at I = 1, 2, 4 and 8 | `make test` (unit: scan) |
| Scan cycles without a shift between back-to-back SCANs with padded rounds and short last rounds | none | none | `make test` (unit: scan_collect, scan) |
| Core clock at the ASAP7 slow corner, default build | 2.56 ns (and 1.667 ns for the functional clocks), 5% to spare | missed: the layout estimate misses by 53 ps and names core_clk and rx_clk2, 351,881 cells, 90,751 registers, 81,004 um2 | `make synth` (default build alone) |
| Core clock at the ASAP7 slow corner, lean build | 2.56 ns, 5% to spare | the layout estimate misses the scan clock by 56 ps and meets the others, 320,007 cells, 83,741 registers, 73,834 um2 | `make synth` |
| Worst slack of each clock before repair, default build | not negative | core_clk -258 ps, scan_clk +1,409 ps, rx_clk -152 to +493 ps, func_clk +324 to +595 ps, tck +5,832 ps | `make synth` (default build alone) |
| Worst slack of each clock before repair, lean build | not negative | core_clk -243 ps, scan_clk +396 ps, rx_clk +165 to +562 ps, tck +9,095 ps | `make synth` |
| Layout of the default build, ASAP7, WC setup and BC hold | every net routed, no DRC violation, no negative slack | GDS written with 0 routing DRC violations; setup core_clk -176.0 ps (TNS -155,965 ps, 1,024 endpoints), every other clock met; hold met on every clock, worst +12.0 ps; 397,665 cells, 55,338 um2 of cells and 31,145 um2 of 42 macros, 42.5% of the core; 550 s of synthesis and 1,368 s of layout on 4 cores | `make pnr` (default build; stops there on the setup miss) |
| Equivalence of the synthesized netlist with the RTL | every unit proved | 15 of 17 units proved in each build; the command unit gave no answer in both, the RX buffer none in the default build and was not run in the lean one; the flat netlist gave no answer | `make eqcheck` |
| Gate-level runs on the synthesized default netlist from unknown values | pass, every control flop known after reset | one_lane_e2e passes with all 20,284 control flops known at each of 12 checks; raw_clear (x4) passes its own checks but 4 flops stay unknown at 9 of 32 checks | `make gls` |
| Formal proofs | proved, or bounded with the depth stated | proved: async FIFO, clock mux, TAP controller, forwarder count and no-drop, deskew lane FIFO occupancy, shift sequencer whole-cycle pauses; bounded: forwarder order (depth 7), deskew FIFO order (12), sequencer order (18), failed records never released (10) and never firing Update or Capture behind a FAIL marker (17) | `make formal`, `make formal-long` |
| Line and branch coverage | 90% of lines and branches of each build | unit testbenches of common, framer and TAP only: 94.1% of lines and 99.1% of branches of those units; no whole-build figure | `make coverage` (partial run) |
| Functional coverage bins | every bin hit or listed with its reason | 94 of 145 bins hit over 18 default-build runs, every other bin listed in the verification plan | `make coverage` (partial run) |
| Mutants of every unit (75 rows) | every one killed, proved equivalent or waived (at most two) | 64 killed, 9 proved equivalent, 2 waived (see Known issues) | `make mutants` |

The synthesis figures of the default build and the layout figures are of the
final RTL, with the port budgets of the scan outputs and TDO set against the
half cycles that they have (see `doc/layout.rst`). The lean build's synthesis
figures are of the RTL after the second round of pipelining (ingress field
check, RX buffer writer, transmit encoder) and before the in-range array reads
and the whole passing of over-length forwarded packets were merged, with the
earlier port budgets. The test and mutant figures come from
one local run of `.ci/run` on the final RTL, on six cores of a machine shared
with other work. The RX buffer level is not visible at the ports and is
inferred by the testbench.

## Not built

The features and checks below are not built or not run.

* A layout that meets timing. The default build reaches GDS with no routing
  DRC violation and hold met at the BC corner, but setup at the WC corner is
  missed on core_clk (see Known issues). `make pnr` stops on that miss after
  the default build, so the lean build was not laid out.
* A complete equivalence proof. `make eqcheck` proves 15 of the 17 units of each
  build, synthesized one by one. The flat netlist of the whole block, the
  command unit of both builds and the RX buffer (no answer in the default
  build, not run in the lean build) are not proved, and no routed netlist has
  been compared.
* A passing gate-level run. `make gls` runs one_lane_e2e and raw_clear on the
  synthesized default netlist from unknown values (see Known issues). The lean
  build, the ring and the routed netlist were not run.
* Unbounded proofs of order. The forwarder's count and no-drop, the deskew lane
  FIFO's occupancy and the shift sequencer's whole-cycle pauses are proved, but
  their order properties and the two checks that a failed record fires no Update
  or Capture are bounded (depths 7 to 18, `make formal-long`).
* Coverage figures of the whole block. `make coverage` has not finished a full
  run, so line and branch figures exist only for the common, framer and TAP
  unit testbenches, and the 90% target is not shown for either build. The
  functional bins were merged over 18 default-build runs only.
* An 8b/10b front end, a 128b/130b lane option, a PRBS31 checker for RAW mode,
  an IEEE 1687 network behind the bridge and packet injection from a host port.

## Known issues

The issues below are open. The tests they make fail still run in CI and are
counted apart (see `dv/known_failures`).

* Timing at the ASAP7 slow corner is not met after two rounds of pipelining
  (see the table above). The paths left before repair run through the RX buffer
  reader's count and window, the RX buffer writer's decision from the open
  record, the deskew partial set and lane FIFO count, the executor's bridge
  job, the prefetch into the reader window, the bridge head data and the lane
  alignment offset on the receive clocks.
* `trst_n` has no input delay on TCK, so that the estimate of synthesis does not
  time its asynchronous path to `tdo_en`, and its release is therefore not
  timed against TCK in the layout either.
* The layout of the default build misses setup on core_clk at the WC corner by
  176.0 ps at 1,024 endpoints after timing repair, the compare data registers
  and the sample FIFO write data registers of the scan collector. It routes
  clean only with a copy of the fakeregfile_128x64 abstract whose M4 supply
  rails are set back from the pins (see `doc/layout.rst`).
* The gate-level run of raw_clear on the synthesized netlist passes its own
  checks but leaves four flops of the scan extractor (`head_q.last` and
  `ptr_q[7:5]`) unknown at 9 of 32 checks, where the RTL run holds them known.
  The cause is not found. The RX buffer read window and the layout check
  pipeline are listed as data registers because the registers that qualify them
  are known, which is an open finding and not a settled explanation.
* Two mutants are waived (m040 and m055). The reset-started proof of each ends
  without an answer. m055 sets the collector's setup bank valid at reset, and a
  directed reset during a collector setup did not kill it, for a reason not yet
  found.
* With every hop of an x4 ring deleting 200 ppm (idle_rate seed 2), the third
  device went 5,115 blocks without an IDLE set or re-sent flow word, although
  they average 380 ppm there. One hop lost two IDLE sets 2,048 blocks apart, as
  the four elastic buffers of a link delete independently, and the three hops
  together removed four IDLE sets of the ATE in a row. A hop that deletes whole
  IDLE sets, or a higher ATE rate, is needed for the 4,096-block spacing to hold
  in that case. With clocks within 100 ppm of nominal the three hops delete at
  most 200 ppm more than they insert, and seed 1 passes.
* A forwarded packet that an accepted S ends without a T is closed with E and
  T, and the close may take the place of columns already received (section
  5.2), so such a failed packet can arrive shorter than it was sent.
* Only the capture tests and random_traffic run the tile functional clocks
  free. The other tests start a tile clock at its capture, so only those tests
  meet the clock switch at arbitrary phases.
* The default build's scan-clock duty with C, S and U in every 1,024-frame SCAN
  fell from 87.13% to 84.95% with this round's pipelining (scan_duty), for a
  reason not yet found. The shift-only duty and the lean build's figure did not
  fall.
* The simulator sometimes restarts a run after an internal fault of its own,
  which about doubles the run time of that job.
* `make test` runs longer than the ten minutes aimed at (see Running). It is
  bound by processor time rather than by its longest job, and every simulator
  run compiles the whole design, which takes about 8 s of processor time before
  a top-level run starts. The simulator keeps a compiled design only for a
  testbench that loads no DPI library, and every top-level testbench loads the
  CRC reference, so no compile is reused (see [tools/](tools/README.rst)).

## Running

| Command             | What it does |
|---------------------|--------------|
| `make lint`         | Verilator -Wall and slang on the default and lean builds |
| `make test`         | every unit testbench, the top-level tests on both builds and the OpenOCD walk, on fixed seeds |
| `make top-NAME`     | one top-level test (`SEED=n`, `LEAN=1`, `ARGS="+RING=1 ..."`) |
| `make elab`         | synthesis front end reads both builds and refuses latches, loops, undriven and multiply driven nets, reads past an array end and functions that read module signals |
| `make mutants`      | the planted one-line RTL faults of the enabled units, each against its test |
| `make synth`        | synthesis of both builds at the ASAP7 slow corner with the constraints in `syn/` (outside CI) |
| `make model`        | the two protocol models (outside CI) |
| `make regress`      | the long seeds kept out of `make test` and the random_traffic runs of `dv/top/regress_seeds`, over more seeds and settings (outside CI, `JOBS=n`) |
| `make formal`       | the short SymbiYosys jobs of `formal/` (in CI) |
| `make formal-long`  | the long and bounded jobs of `formal/` (outside CI) |
| `make coverage`     | line and branch coverage of the RTL under Verilator, per unit and build, and the functional bins (outside CI, `JOBS=n`) |
| `make cover-bins`   | the functional coverage bins merged over the top-level runs of `make test` or `make top-NAME` |
| `make pnr`          | synthesis and layout of both builds to GDS on ASAP7 with the settings in `syn/` (outside CI, `NUM_CORES=n`) |
| `make eqcheck`      | equivalence of the synthesized netlist with the RTL unit by unit, `EQ_WHOLE=1` for the whole block, and of the routed netlist with the synthesized one (outside CI) |
| `make gls`          | one_lane_e2e and a four-lane test on the synthesized and routed netlists from unknown values, with every control flop checked known after reset (outside CI, `GLS_BUILD=lean`) |

CI runs `bash .ci/run`, which installs its packages, calls `make lint`, `make
elab` and `make formal`, and then runs `make mutants` and the test command `make test` side by
side in one pool of simulator slots, one slot a core. A waiting test takes a free
slot before a waiting mutant, and `make test` starts its jobs longest first by
the processor seconds in `dv/bin/durations`.

The last local run of `.ci/run` on the final RTL, held to six cores with
`JOBS=6` on a machine with other work, took about 5 minutes for lint, elab and
formal, and `make test` and `make mutants` side by side then ended after 2,489 s.
The jobs of `make test` took 194 minutes of processor time, the longest
(xoff_level_ring seed 1) 345 s. One job, idle_rate seed 1, met the wall limit
of 600 s then after 293 s of processor time, so the limit is now 1,200 s, and
the job passed alone in 245 s. A run held to two cores (`JOBS=2`) beside it was
stopped after 45 minutes, with lint, elab and formal done and 36 of the 200 test
jobs passed, so CI needs well over the hour aimed at on two cores. The
processor time of `make test` alone puts it past 90 minutes there. The
simulator starts one thread per core that it may use, and each ring and
four-lane run holds about 2.2 GB.

`make regress` runs the seeds kept out of `make test` for their run time, listed
in `dv/top/testlist_long` and `dv/unit/*/seeds_long`. They are random_traffic
seeds 2 (three-device ring, 80 commands) and 8, and seeds 2 and 3 of the scan
unit testbench. Both tests keep other seeds in `make test`. Its last run, on
the final RTL with `JOBS=5`, passed all 4 long seeds in 204 s (14 processor
minutes) and all 24 random_traffic runs of `dv/top/regress_seeds` in 1,022 s
(109 processor minutes).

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
