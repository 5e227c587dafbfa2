======
Layout
======

The block is placed and routed whole on the ASAP7 PDK by the stock OpenROAD
flow scripts, from the netlist that synthesis writes at the slow corner. Both
builds use one configuration (``syn/config.mk``) and the constraints of
synthesis (``syn/ppr_hstap.sdc``). The flow runs to GDS, with the RAM macros as
abstracts, and ``make pnr`` runs it for the default build and then the lean
build. It is not part of CI.

1 Settings
==========

The die is square and sized from the netlist area at the core utilization
below. The settings that differ from the platform defaults are listed below.

==================== ============== ==================================================
Setting              Value          Reason
==================== ============== ==================================================
CORE_UTILIZATION     40 %           room for 42 macros, repair buffers and hold cells
PLACE_DENSITY        0.55           room for repair buffers and routing between cells
CORE_MARGIN          2 um           space between the die edge and the rows, for the pins
MACRO_PLACE_HALO     10 um x 10 um  channels for the macro pins on M4 (platform default)
GPL_TIMING_DRIVEN    0              global placement by wire length and routability,
                                    as the timing-driven steps take too long at this size
SKIP_LAST_GASP       1              no last repair pass, for run time
HOLD_SLACK_MARGIN    20 ps          margin of the hold repair over the BC corner
CORNERS              WC BC          setup at the slow corner, hold at the fast one
GDS_ALLOW_EMPTY      fake.*         the macros have no layout of their own
==================== ============== ==================================================

The RAM wrapper maps the arrays below onto the PDK's macros. Each macro has one
Liberty model, which is read at both corners.

============================================= ====================== =====
Arrays                                        Macro                  Count
============================================= ====================== =====
RX buffer banks                               fakeram7_256x256       4
Prefetch FIFO                                 fakeram7_256x256       2
Response buffer                               fakeram7_256x256       2
Deskew lane FIFOs (four lanes, two banks)     fakeregfile_64x64      16
Forward FIFO                                  fakeregfile_128x64     10
Scan collector sample FIFO                    fakeregfile_128x64     8
============================================= ====================== =====

2 Port timing
=============

Every port delay is a share of the window that the port has. An input takes
40 % of the window outside the block at most and 5 % at least, and an output
leaves 40 % and 5 % of it to the receiver. The window is the period of the
port's clock, except at the ports listed below.

============================================ ============== ========= =========== ===========
Ports                                        Reference edge Window    Max delay   Min delay
============================================ ============== ========= =========== ===========
chan_scan_in, tile_scan_en, tile_scan_update scan_clk rise  2,560 ps  1,024 ps    -128 ps
tdo, tdo_en                                  tck rise       10,000 ps 4,000 ps    -500 ps
============================================ ============== ========= =========== ===========

The shift sequencer changes the scan outputs on the core edge at the falling
edge of the scan clock, which leaves them half a scan cycle to reach the tiles.
The default hold check launches them instead at the core edge of the rising
scan edge, where they never change, so a hold multicycle of one core cycle
from ``core_clk`` moves that launch to the next falling scan edge. TDO and its
enable leave on the falling edge of TCK and are sampled on the next rising
edge, so their delays refer to the rising edge.

3 Reset timing
===============

Every reset port is released through a reset synchronizer in its own domain,
and the synchronizer outputs drive the asynchronous pins of the domain's
registers. Before placement these nets have no buffer tree, so the
constraints take every asynchronous pin out of timing, and synthesis times
data pins only. The layout takes that exception back in the hook that runs at
the start of the clock tree step (``syn/layout_cts.tcl``). From there on,
recovery is timed with setup and removal with hold, the repair after the clock
tree fixes both, and the final report gives them at both corners. The paths
from the reset ports into the first synchronizer stage stay false paths.

4 Report
========

The hook at the end of the flow (``syn/layout_report.tcl``) times the routed
block on the extracted wires and writes one report, which
``syn/layout_summary.sh`` reads and prints. The figures are listed below.

================================= ===========================================================
Figure                            Definition
================================= ===========================================================
setup WC                          worst setup or recovery slack of the paths that the clock
                                  captures, at the slow corner
TNS WC, failing                   sum of the negative setup slacks of those endpoints, and
                                  their number
hold BC                           worst hold or removal slack of the paths that the clock
                                  captures, at the fast corner
recovery, removal                 worst slack at the asynchronous pins, at each corner
cells                             standard cells, without fill, decap and tap cells
cell area, macro area             area of those cells and of the macros
utilization                       cell and macro area over the core area
routing DRC violations            violations in the detailed router's final report
run time                          wall seconds of synthesis and of the layout, with the
                                  core count
================================= ===========================================================

The script fails on a missing report or section, on a line that it cannot
read, on a clock that clocks registers but has no timed path, on a reset check
without a timed path, on a negative slack and on a routing DRC violation.

5 Runs
======

The default build has been placed and routed once, on six cores of a shared
machine, with the timing repair after the clock tree and after global routing
left out. Earlier runs with that repair in place were stopped by the machine's
memory limit. The final step then refused to extract the wires, because of 80
faults where the metal of two nets touches, so no GDS and no final report were
written. The lean build has not been run. The figures below are from those
runs, and none of them meets its target yet.

============================================ ===================================================
Figure                                       Default build
============================================ ===================================================
Cells in the synthesis netlist               348,986, area 80,490 um2 with the macros
Core area at 40 % utilization                202,387 um2
Setup after the clock tree, before repair    -1,437.5 ps worst (recovery at the compare fail
                                             flags), 1,810 failing endpoints
Setup after the repair                       -316.4 ps worst, TNS -300,047 ps, 1,024 failing
                                             endpoints (compare data registers and sample
                                             FIFO write registers of the scan collector)
Hold after the clock tree, before repair     -896.3 ps worst at ``tile_scan_en``, 2,740 failing
                                             endpoints, not closed by the repair
Routing DRC violations                       1,758, of which 1,598 on M4, 1,702 within 3 um
                                             of a macro and 1,043 against a supply wire
Peak memory of the router                    4.6 GB in the clock tree repair, 5.1 GB in
                                             detailed routing
============================================ ===================================================

The routed layout of that run was timed by the report hook with wires
estimated from placement, as extraction was refused. Its figures are given
below in ps, setup at WC and hold at BC.

==================== =========== ============ ========= =========
Clocks               Setup       TNS          Failing   Hold
==================== =========== ============ ========= =========
core_clk             -1,437.5    -701,475.4   1,810     -2.2
rx_clk0 to rx_clk3   +1,031.0    0            0         +27.0
func_clk0 to 31      +647.8      0            0         +21.5
tile clocks (64)     +1,481.8    0            0         -265.4
scan_clk             +602.3      0            0         -581.2
tck                  +1,931.2    0            0         -722.8
==================== =========== ============ ========= =========

Each row gives the worst of its clocks. The worst setup path of the core clock
is the recovery check from the core reset synchronizer to the compare fail
flags, which the repair after the clock tree brought above -316.4 ps in the
earlier run. The tile clock hold failures are at the enable pins of the
channel clock gates. The ``tck`` failure is at ``tdo``, whose
minimum output delay of 5 % of the TCK period asks for 1,000 ps of hold after
the falling edge. The layout of this run holds 378,086 cells of 52,679 um2 and
42 macros of 31,145 um2, 41.4 % of the core. Its steps took 2,526 s in all
on six cores, and synthesis 490 s.

The router stopped after five rounds, as the count no longer fell. The
violations sit at the edges of the macros, whose pins are on M4, and most of
them pair a signal wire with a supply shape there. Wider spacing between the
macros is the next setting to try.

The hold failures at the scan ports come from the constraints rather than the
layout. The shift sequencer changes every scan output at the core edge that
opens phase 0 of a scan cycle, and ``chan_clk`` rises one core cycle later, so
a tile sees each output held for at least one core cycle after its clock edge.
The hold check against the generated scan clock assumes instead a launch at the
core edge on which ``chan_clk`` rises. That check needs an exception with this
reason before the repair can close hold on the other endpoints.
