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

The macro halo is the platform's 10 um, which the earlier setting of 2 um had
narrowed. Every routing fault of the earlier runs lay at the pin edge of a
fakeregfile_128x64 macro, whose M4 supply rails in the platform's abstract end
48 nm from the pins. The fakeregfile_64x64 abstract ends them 96 nm in, and no
fault was found at its pins. The flow therefore reads a copy of the 128x64
abstract, written by ``syn/config.mk`` below the run's folder, with the 88
rails set back to 96 nm from both edges. The Liberty model and the pins are
unchanged, and the macros have no layout in the GDS either way.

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

The default build was laid out three times in this round, on four cores of a
shared machine, with the timing repair after the clock tree and after global
routing in place and only the last repair pass (SKIP_LAST_GASP) left out.
Each run stayed under 5.7 GB. The lean build has not been laid out.

The first run was ``make pnr`` with the platform's macro abstracts. Timing
repair closed hold, but detailed routing ended with 1,713 violations and one
open net, so the flow stopped there. Of those violations, 1,700 lay at the
pin edges of the fakeregfile_128x64 macros and none at the other macros, which
led to the abstract copy of section 1. The second run took the layout step by
hand on the netlist of the first, with the copy. It routed without a
violation, but the report hook failed on a fill cell list that the final step
does not get, and the hook was fixed.

The third run was ``make pnr`` from end to end with the committed settings. It
wrote the GDS (``6_final.gds``) and the report, and then stopped on the setup
miss below, before the lean build. Its figures, as ``syn/layout_summary.sh``
prints them, are the same as those of the second run.

============================================ ===================================================
Figure                                       Default build, third run
============================================ ===================================================
Cells in the synthesis netlist               351,881, area 81,004 um2 with the macros
Standard cells after layout                  397,665, area 55,338.0 um2
Macros                                       42, area 31,145.4 um2
Core area, utilization                       203,627.5 um2, 42.5 %
Setup at WC                                  missed on core_clk by 176.0 ps, TNS -155,964.8 ps,
                                             1,024 failing endpoints, every other clock met
Hold at BC                                   met on every clock, worst +12.0 ps (core_clk)
Recovery, removal                            +440.8 ps and +81.4 ps at WC, +821.8 ps and
                                             +34.1 ps at BC
Routing DRC violations                       0
Run time                                     550 s of synthesis and 1,368 s of layout, on four
                                             cores
============================================ ===================================================

The worst slack of each group
of clocks is given below in ps, setup at WC and hold at BC.

==================== =========== ============ ========= =========
Clocks               Setup       TNS          Failing   Hold
==================== =========== ============ ========= =========
core_clk             -176.0      -155,964.8   1,024     +12.0
rx_clk0 to rx_clk3   +1,082.1    0            0         +31.6
func_clk0 to 31      +607.6      0            0         +25.5
tile clocks (64)     +1,280.2    0            0         +30.3
scan_clk             +1,404.7    0            0         +2,211.1
tck                  +5,587.9    0            0         +25.8
==================== =========== ============ ========= =========

The setup miss is left to the RTL. The repair after global routing ended at
-201.4 ps on the same 1,024 endpoints, the compare data registers of the scan
collector (``one_data_q``) and the write data registers of its sample FIFO
(``hold_data``), and the repair could not shorten these paths further. A
separate timing of the routed netlist in OpenSTA, with the same WC libraries,
the final constraints and the extracted SPEF, found the compare data registers
as the worst endpoints of core_clk too, but at +55.7 ps, so it shows no miss.
The 232 ps between the two timings have not been traced, and the figure of
the flow's own report is the one recorded. The
report counts 45,882 asynchronous pins, of which 22,778 have a timed path.
Half of the pins (22,941) are tied off. The other 163 pins without a timed
path were not traced, and the reset ports, which stay false paths, are their
likely source.

The following were not run: the lean build, the last repair pass, and any
check of the GDS outside the router (DRC by KLayout, LVS).
