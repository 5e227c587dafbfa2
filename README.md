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
  every framing error of the specification.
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
| Forwarding latency, three-device ring, x4, 64 blocks of skew, ATE lanes at opposite 100 ppm | at most 24 core cycles, varying by at most one | 17 to 18 cycles on every device, spread at most 1 | `make test` (top: forward_latency seed 2) |
| Forwarding latency, three-device ring, x1, opposite 100 ppm offsets | at most 24 core cycles, varying by at most one | 20 to 22 cycles, spread 1 on each device (6,180 blocks per device) | `make test` (top: forward_latency seed 1) |
| Scan-clock duty, 512 channels, D = 2, shift-only 1,024-frame SCANs on four lanes, 18 SCANs | at least 97% | 99.22% (9 gaps, the longest 2 scan cycles), both builds | `make test` (top: scan_duty) |
| Scan-clock duty with C, S and U in every SCAN, same stream | reported against 97% | 87.13% default build (capture controller trains), 93.12% lean build (one-pulse capture) | `make test` (top: scan_duty) |
| Scan-clock duty with C, S and U in every 64-shift SCAN, capture controllers | reported against 97% | 89.04% on each of three seeds | `make test` (unit: scan_dist) |
| Scan-clock duty with C, S and U in every 64-shift SCAN, 512 channels, four lanes, capture trains checked on every tile | reported against 97% | 86.49% | `make test` (top: scan_duty_csu) |
| Scan clock at 256 channels, 40 SCANs, ATE obeying XOFF and XON at 1.2 us | never stalls | no stall, no gap over 1 scan cycle, both builds | `make test` (top: scan_no_stall) |
| RX buffer peak, three-device ring, x4, 64 blocks of skew per hop, each device targeted | no overflow | 358 words from the XOFF level (523 by the balance of words in and out), OVERFLOWS 0 | `make test` (top: xoff_level_ring seed 2) |
| RX buffer peak, x1, single device and ring | no overflow | 315 (single) and 359 (ring) words from the XOFF level, OVERFLOWS 0 | `make test` (top: xoff_level_single, xoff_level_ring) |
| Largest gap between IDLE sets or re-sent flow words on a device's output, ring, x1 | fewer than 4,096 blocks (one IDLE set in every 4,096) | 2,040 blocks | `make test` (top: forward_latency) |
| The same, three-device ring, x4, 64 blocks of skew, every device targeted in turn at full load | fewer than 4,096 blocks | 2,056, 2,056 and 3,403 blocks on the outputs of the three devices | `make test` (top: idle_gap_ring) |
| Largest gap between IDLE sets or re-sent flow words on each device's output, three-device ring, x4, forwarding at full load, clocks alternating at +100 and -100 ppm | fewer than 4,096 blocks | 2,046, 2,046 and 3,069 blocks (IDLE sets alone 3,070, 3,070 and 4,093), re-sends 195 ppm from the first device alone | `make test` (top: idle_rate seed 1) |
| The same with every device 200 ppm slower than the one before it | fewer than 4,096 blocks | 2,046, 3,069 and 5,115 blocks, IDLE sets and re-sends 780, 580 and 380 ppm (fails, see Known issues) | `make test` (top: idle_rate seed 2) |
| Scan-clock duty with broadcast compare, 32 tiles x 16 channels, D = 2 | no loss | 100%, tile against tile at I = 1 and 8, expected and mask at I = 1, 2, 4 and 8 | `make test` (unit: scan) |
| Scan cycles without a shift between back-to-back SCANs with padded rounds and short last rounds | none | none | `make test` (unit: scan_collect, scan) |
| Core clock at the ASAP7 slow corner, default build | 2.56 ns (and 1.667 ns for the functional clocks) | missed: the layout estimate misses the 1.667 ns clocks by 102 ps and names no clock, 348,986 cells, 89,681 registers, 80,490 um2 | `make synth` |
| Core clock at the ASAP7 slow corner, lean build | 2.56 ns | core_clk met by the layout estimate, which misses the scan clock by 57 ps and TCK by 111 ps, 317,749 cells, 82,976 registers, 73,463 um2 | `make synth` |
| Worst slack of each clock before repair, default build | not negative | core_clk -346 ps, scan_clk +392 ps, rx_clk +412 to +514 ps, tck +8,961 ps | `make synth` |
| Worst slack of each clock before repair, lean build | not negative | core_clk -481 ps, scan_clk +389 ps, rx_clk -125 ps (lane 0, the others -72 to +223 ps), tck +9,103 ps | `make synth` |
| Mutants of the enabled units (35 rows) | every one killed, proved equivalent or waived (at most two) | 32 killed, 2 proved equivalent, 1 waived (see Known issues), from the local CI run of the final RTL, except m036, whose proof was run alone after its file list took in the clock gate cell | `make mutants` |

The lean synthesis figures are of the RTL after the pipelining of the command,
framer, RX buffer, forwarder, transmitter, deskew and scan paths and the move of
the deskew lane FIFOs to macros, with only data pins timed, as before placement.
The default build rows come from the same run. The consumers below are of the
RTL before that work. The largest consumers of
the default build are the four deskew FIFOs (94,671 cells, 32,148 registers),
whose eight flop RAM banks behind the RAM wrapper take 82,645 cells and 30,184
registers, the SCANR packer (33,281 cells, 9,051 registers), the compress
network setup (19,969 cells, 3,742 registers), the plane unit (19,762 cells,
5,211 registers) and the four elastic buffers (18,829 cells, 9,268 registers).
These figures are by module, with the modules below, from a hierarchical
synthesis run of the path report. The RX buffer level is not visible at the
ports and is inferred by the testbench.

## Not built

The features and checks below are not built or not run.

* Place and route (`make pnr`), an equivalence proof of a netlist and a
  gate-level test.
* Formal proofs of the shift sequencer, of the rule that a packet whose CRC
  fails fires no Update or Capture, of the forwarder and of the deskew lane
  FIFO. The async FIFO, the clock mux and the TAP controller are proved
  (`make formal`).
* Functional coverage bins, and mutant rows for every unit (the table holds 36
  rows in ten units).
* Coverage figures. `make coverage` builds and runs the testbenches under
  Verilator, but no full run of it has finished, so no line or branch figure is
  given.
* A result of the random sweep of `make regress` on the final RTL.
* An 8b/10b front end, a 128b/130b lane option, a PRBS31 checker for RAW mode,
  an IEEE 1687 network behind the bridge and packet injection from a host port.

## Known issues

The issues below are open. The tests they make fail still run in CI and are
counted apart (see `dv/known_failures`).

* Timing at the ASAP7 slow corner is not met (see the table above). The
  pipelining of this round brought the lean build's core clock from -866 ps to
  -481 ps before repair, and the layout estimate then meets it but misses the
  scan clock by 57 ps and TCK by 111 ps. The default build's core clock went
  from -1,171 ps to -346 ps before repair, and its estimate still misses the
  1.667 ns clocks by 102 ps. The paths left at the last path report run from the
  scan collector's sample FIFO read side into the RAM wrapper, through the
  ingress field check and the RX buffer write and read windows, through the
  response CRC of the transmitter and through the lane alignment offset.
* One mutant is waived (m040). Its reset-started proof ends without an
  answer.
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
* A forwarded packet longer than 1,032 columns left a device cut short and
  closed with an E column, where section 8.1 says that a forwarded packet with a
  framing error passes unchanged and the model expected none. The
  specification needs to settle the case, and random_traffic keeps every
  packet within 1,032 columns until then.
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
| `make elab`         | synthesis front end reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make mutants`      | the planted one-line RTL faults of the enabled units, each against its test |
| `make synth`        | synthesis of both builds at the ASAP7 slow corner with the constraints in `syn/` (outside CI) |
| `make model`        | the two protocol models (outside CI) |
| `make regress`      | the long seeds kept out of `make test` and the random_traffic runs of `dv/top/regress_seeds`, over more seeds and settings (outside CI, `JOBS=n`) |
| `make formal`       | the SymbiYosys proofs of `formal/` (in CI, under a minute) |
| `make coverage`     | line and branch coverage of the RTL under Verilator, per unit and build (outside CI) |

CI runs `bash .ci/run`, which installs its packages, calls `make lint`, `make
elab` and `make formal`, and then runs `make mutants` and the test command `make test` side by
side in one pool of simulator slots, one slot a core. A waiting test takes a free
slot before a waiting mutant, and `make test` starts its jobs longest first by
the processor seconds in `dv/bin/durations`.

On two cores (`JOBS=2`, the run held to two cores) `make test` and `make
mutants`, side by side as in CI, both ended after 38 minutes and took 46 minutes
of processor time. The jobs of `make test` took 39.5 minutes of it, and the
longest (xoff_level_ring seed 2) 112 s. `make lint` and `make elab` took 3
minutes more on the same two cores, so the CI run needs about 42 minutes there.
The machine was shared during these runs, with a load average of 14 to 83 on its
eight cores, so the two cores gave the run about 60% of their time. The table of
the earlier run on eight cores gave the same jobs 1.5 to 7 times these
processor seconds. The simulator starts one thread per core that it may use.
Each ring and four-lane run holds about 2.2 GB. These two-core figures were
measured before the top-level tests of RAW in x2 and the x4 ring, the TAP
resets, counter saturation, IDLE rate, deselect and the broadened
random_traffic lines joined `make test`, and were not measured again after
them.

`make regress` runs the seeds kept out of `make test` for their run time, listed
in `dv/top/testlist_long` and `dv/unit/*/seeds_long`. They are random_traffic
seeds 2 (three-device ring, 80 commands) and 8, and seeds 2 and 3 of the scan
unit testbench. Both tests keep other seeds in `make test`.

The commands of the simulator and the synthesis tool are kept in
[tools/](tools/README.rst).

## Layout

| Folder      | Contents |
|-------------|----------|
| `rtl/`      | the design, one folder per unit, with `ppr_default.f` and `ppr_lean.f` |
| `dv/`       | unit testbenches, the top-level testbench, test inputs in `dv/tests/cases`, the mutant table |
| `doc/`      | specification, verification plan, design review record, model report |
| `syn/`      | timing constraints of the block |
| `formal/`   | SymbiYosys proofs, each a harness and a job file |
| `model/`    | Murphi models of the link protocol |
| `sw/`       | register header |
| `tools/`    | tool commands and versions |
