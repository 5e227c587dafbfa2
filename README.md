# Pipirima-HSTAP

Pipirima-HSTAP is a packet-driven high-speed test access block in
SystemVerilog. Test packets arrive on 64b/66b lanes, their scan stimulus is
shifted into 512 scan channels in 32 tile groups, and the scan response returns
as packets on the transmit lanes. A device that is not the target of a packet
forwards it to the next device of a daisy chain. The interface is specified in
[doc/interface.rst](doc/interface.rst).

## Block diagram

```
 rx_data[0..3] -> lane_rx x4 -> deskew -> framer/crc32 -> cmd ingress -> rx_buffer -> cmd executor -> scan_dist -> chan_clk, chan_scan_in
                                                              |                                  |     |           tile_scan_en/update
                                                              +-> forward --> tx <-- headers ----+     |
                                                                               ^                        v
 tx_data[0..3] <---------------------------------------------------------------+-- resp_buffer <-- scan_collect <- chan_scan_out
```

## Status

The block is built end to end on one lane. The features below work today and are
exercised by the tests that `make test` runs.

* Lane receive on four lanes: block lock with bit slip, the x^58 + x^39 + 1
  descrambler, block decode with code errors, and an elastic buffer into the core
  clock that deletes and inserts IDLE blocks only and marks each deletion and
  insertion.
* Deskew in x1, x2 and x4: alignment on BOND sets with up to 64 blocks of skew
  and a lane map from their LANE fields, IDLE removed as whole sets by the
  elastic buffers' marks, XOFF, XON and CLEAR as events, loss of alignment with
  an ERROR word on TX, BOND packets checked by their own CRC and passed on as
  BOND tokens, word assembly. x2 and x4 are reached only through the LINK
  register, so they are tested at unit level so far.
* Framer with two parallel CRC-32 engines (a word can close two packets) and
  every framing error of the specification.
* Command control: CONFIG enumeration, TARGET selection honoured for a packet
  that starts in the word where a TARGET ends, forward decisions, field and
  length checks, the executor's order and drain rules, FRAMES checked against
  the layout in force at execution, error hold with FAIL and CLEAR markers, one
  ERROR word per entry into error hold.
* RX buffer of 32 KiB with records packed at column granularity, reclaim of
  failed records, XOFF at 842 and XON at 874 free words, and a 16 KiB prefetch
  FIFO of committed records.
* Scan distribution for groups 1 to 32, all groups (0xFF) and broadcast (0xFE):
  round extraction, interleave 1, 2, 4 and 8, round size padding, a butterfly
  expand network, shift FIFOs, exact Cycle-Count shifts with gated channel
  clocks, capture as one scan-clock pulse with scan enable low in the lean build
  and as a functional-clock train from a capture controller per tile in the
  default build (request and acknowledge, timeout and abandon), update.
* Response collection into SCANR in the layout of its SCAN, and a response
  buffer of three payloads that holds the scan engine back when it is full.
* Broadcast compare, tile against tile and against expected data under mask,
  with a sticky fail flag per channel and the first failing shift of each tile.
* Forwarding with a fixed-latency pass-through and a forward FIFO, TX
  arbitration at packet boundaries, own responses with CRC, merged XOFF and XON,
  ERROR words, CLEAR and BOND regeneration, IDLE at the device rate, 64b/66b
  encoding, scrambling and striping over one, two or four lanes.
* The lean build (no compare, capture controllers, RAW or forwarding), which
  discards the packets that it would forward and signals each discard. The
  counter behind that signal waits for the register file.

## Measured results

The figures below come from the make targets named with them.

| Quantity | Target | Measured | Make target (test) |
|----------|--------|----------|--------------------|
| Forwarding latency, three-device ring, x1, opposite 100 ppm offsets | at most 24 core cycles, varying by at most one | 20 to 21 cycles on every block (about 6,160 blocks per device) | `make test` (forward_latency) |
| RX buffer peak with the ATE reacting at 1.2 us, x1, single device | no overflow (1,024 words) | 315 words from the XOFF level, 350 words from words received less words used | `make test` (xoff_level_single) |
| RX buffer peak, three-device ring, x1 | no overflow | 358 and 393 words by the same two estimates | `make test` (xoff_level_ring) |
| Scan-clock duty, 512 channels, D = 2, 1,024-frame SCANs, payload at one word per cycle | at least 97% | 99.32% to 99.42% over the three seeds | `make test` (scan_dist unit test) |
| Scan clock at 256 channels | never stalls | no stall over 12 SCANs | `make test` (scan_dist unit test) |
| Scan-clock duty with C, S and U in every SCAN, 512 channels, D = 2, 64 shifts, capture controllers | reported against 97% | 89.04% on each of the three seeds | `make test` (scan_dist unit test) |
| Scan-clock duty with broadcast compare, 32 tiles x 16 channels, D = 2 | no loss | 100%, tile against tile at I = 1 and 8, expected and mask at I = 1, 2, 4 and 8 | `make test` (scan unit test) |
| Scan cycles without a shift between back-to-back SCANs with padded rounds and short last rounds | none | none, with the sample FIFO at most 30 of 128 entries full | `make test` (scan_collect and scan unit tests) |
| Core clock at the ASAP7 slow corner, default build | 2.56 ns | met with 11 ps of slack by the synthesis layout estimate, 222,011 cells | `make synth` |
| Core clock at the ASAP7 slow corner, lean build | 2.56 ns | met with 9 ps of slack, 223,121 cells | `make synth` |
| Mutants of the enabled units (29 rows) | every one killed, proved equivalent or waived (at most two) | 26 killed, 2 proved equivalent, 1 waived | `make mutants` |

The duty and 256-channel figures are unit-level. At the top level one lane
carries a quarter of a word per cycle, so neither can be reached until four-lane
bonding is built. The RX buffer level is not visible at the ports and is
inferred by the testbench, which reads about 45 words low at XON.

## Not built

The units and features below are not built. Their ports hold their inactive
values, and configuration runs at the specified reset values (x1, D = 2,
interleave 1, round size N x I, compare off).

* Pin TAP, register file and the packet bridge: `tdo` and `tdo_en` are held low,
  and a SCAN to ID 0 is treated as a layout error (error hold, no SCANR).
* RAW mode: a RAW packet is a format error in both builds.
* STATUS counters and the register header's fields have no hardware behind them.
* Coverage, formal proofs and place and route (`make pnr`) targets.

## Known issues

The issues below are open. The first makes two listed tests fail (they run in
CI and are counted apart, see `dv/known_failures`), and none of the others makes
a test fail.

* random_traffic with seeds 8 and 10 fails: the device sends one ERROR word more
  than the reference model's entries into error hold. It is not yet traced to
  the design or to the model.

* An RX buffer overflow puts the device into error hold without an ERROR word,
  because the buffer's overflow pulse is not yet wired to command control.
* A layout error found by the executor in a CLEAR interval older than the one at
  ingress sends its ERROR word only when the executor reaches that interval's
  CLEAR marker.
* The forward FIFO's room check for an own response never binds, because own
  responses start only with the forward path empty, so no test shows its
  removal.
* A device that regenerates a CLEAR in the middle of a forwarded word drops the
  P half word after it, so its TX can start the next packet four columns after
  the previous one, and the next device acts on that packet. random_traffic
  seed 2 in the ring shows it and is listed in `dv/known_failures`.
* On four lanes the scan-clock duty at 512 channels is 92.6% against 97%,
  because every boundary between shift-only SCANs leaves up to 8 scan cycles
  without a shift, and at 256 channels the scan clock stalls up to 208 scan
  cycles around XOFF and XON. scan_duty and scan_no_stall are listed in
  `dv/known_failures`, as is bond_skew_past, where the link does not bond again
  after one lane was 70 blocks late.
* The ring tests still take 90 to 130 s of CPU time each, over the minute aimed
  at. One process per scan port vector instead of one per channel and waits
  between test steps sized to the path through the devices halved them
  (forward_latency 207 s to 94 s, xoff_level_ring 255 s to 129 s, on one thread).
* Line and branch coverage is not measured. The testbench builds under
  Verilator 5, but the build takes about half an hour.
* The synthesis figures are the synthesis tool's layout estimate. The design has
  not been placed and routed, and no equivalence proof of a netlist has run.

## Running

| Command        | What it does |
|----------------|--------------|
| `make lint`    | Verilator -Wall and slang on the default and lean builds |
| `make test`    | every unit testbench and the top-level tests on both builds, on fixed seeds |
| `make elab`    | synthesis front end reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the planted one-line RTL faults of the enabled units, each against its test |
| `make synth`   | synthesis of both builds at the ASAP7 slow corner with a timing estimate (outside CI) |
| `make model`   | the two protocol models (outside CI) |

CI runs `bash .ci/run`, which installs its packages and calls `make lint`,
`make elab`, `make mutants` and the test command `make test`. The commands of
the simulator and the synthesis tool are kept in [tools/](tools/README.rst).

## Layout

| Folder      | Contents |
|-------------|----------|
| `rtl/`      | the design, one folder per unit, with `ppr_default.f` and `ppr_lean.f` |
| `dv/`       | unit testbenches, the top-level testbench, the mutant table |
| `doc/`      | specification, verification plan, design review record, model report |
| `model/`    | Murphi models of the link protocol |
| `sw/`       | register header |
| `tools/`    | tool commands and versions |
