======
Layout
======

The block is placed and routed whole on the ASAP7 PDK by the stock OpenROAD
flow scripts, from the netlist that synthesis writes at the slow corner. Both
builds use one configuration (``syn/config.mk``) and the constraints of
synthesis (``syn/ppr_hstap.sdc``). The flow runs to GDS, with the RAM macros as
abstracts. ``make pnr`` lays out the default build and then the lean build,
whatever the first gave, and then prints the figures of both. It fails when
either build misses, and it is not part of CI.

1 Settings
==========

Synthesis aims at 80 % of each clock period. The constraints are read as they
stand and every report times the full period, so the aim only makes the
mapping hold a margin that the layout's repair would otherwise have to find.
Aimed at the full period, the mapping counts on that repair and leaves paths
that miss core_clk with ideal clocks and wires by fan-out, which ``make
synth`` does not accept.

The die is square and sized from the netlist area at the core utilization
below. The settings that differ from the platform defaults are listed below.

================================== ============== ======================================================
Setting                            Value          Reason
================================== ============== ======================================================
CORE_UTILIZATION                   40 %           room for 42 macros, repair buffers and hold cells
PLACE_DENSITY                      0.55           room for repair buffers and routing between cells
CORE_MARGIN                        2 um           space between the die edge and the rows, for the pins
CELL_PAD_IN_SITES_DETAIL_PLACEMENT 1 site         padding on each side of a cell in detailed
                                                  placement, for pin access (section 5.5)
GPL_TIMING_DRIVEN                  0              global placement by wire length and routability,
                                                  as the timing-driven steps take too long at this size
SKIP_LAST_GASP                     1              no last repair pass, for run time
HOLD_SLACK_MARGIN                  20 ps          margin of the hold repair beyond the hold
                                                  uncertainty, for the change after routing
CORNERS                            WC BC          setup at the slow corner, hold at the fast one
GDS_ALLOW_EMPTY                    fake.*         the macros have no layout of their own
================================== ============== ======================================================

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
port's clock. The ports whose window or checks differ from the default are
listed below, with the scan ports at D = 2 and their clocks as from the clock
tree on.

============================================ ================ ========= =========== =========== ===============
Ports                                        Reference edge   Window    Max delay   Min delay   Multicycle
============================================ ================ ========= =========== =========== ===============
chan_scan_out[c]                             chan_clk[c] rise 5,120 ps  2,048 ps    256 ps      setup 2, hold 1
chan_scan_in[c]                              chan_clk[c] rise 2,560 ps  1,024 ps    -128 ps     hold 1
tile_scan_en[g], tile_scan_update[g]         chan_clk rise of 2,560 ps  1,024 ps    -128 ps     hold 1
                                             each channel of
                                             tile g
tdo, tdo_en                                  tck rise         10,000 ps 4,000 ps    -500 ps     none
============================================ ================ ========= =========== =========== ===============

Before the clock tree the channel clocks are ideal and all alike, so the
constraints declare one generated clock (``scan_clk``, core_clk divided by
D = 2) on all 512 ``chan_clk`` ports. The hook at the start of the clock tree
step (``syn/layout_cts.tcl``) replaces it by a generated clock on each port
(``chan_clk0`` to ``chan_clk511``), with the same period, delays and
uncertainty. From the clock tree on, every check of a channel's scan ports
starts from the latency of that channel's own clock gate and wire, whose
spread the report of section 4 gives. The enable and update of
a tile reach the 16 chains of the tile, so each is checked against all 16
channel clocks of its tile.

The collector samples ``chan_scan_out`` at the core edge that raises the scan
clock for the next shift, at least a scan period after the scan edge that
launched the value. The default setup check would capture it at the next core
edge, half a scan period after the launch, so a setup multicycle of two core
cycles to ``core_clk`` moves the capture to the next rising scan edge. The
hold check stays at the launching edge, with a hold multicycle of one core
cycle, because the chain output changes only after the edge that shifts it.
The minimum delay is therefore the hold of the sample. Both multicycles count
core cycles at the capture end (``-end``), because a hold multicycle counted
at the launch end would count scan clock periods and check hold a core cycle
before the launching edge.

The shift sequencer changes the scan outputs on the core edge at the falling
edge of the scan clock, which leaves them half a scan cycle to reach the tiles.
The default hold check launches them instead at the core edge of the rising
scan edge, where they never change, so a hold multicycle of one core cycle
from ``core_clk`` moves that launch to the next falling scan edge. TDO and its
enable leave on the falling edge of TCK and are sampled on the next rising
edge, so their delays refer to the rising edge.

The run flop of each tile clock switch (``mux_run_q``) changes on the falling
edge of the core clock and keeps its reset value at the first falling edge
after the core reset rises. The clock tree hook therefore checks the recovery
of its reset at the second falling edge, a whole core cycle after the launch,
with a setup multicycle of two and a hold multicycle of one. Half a cycle does
not cover the reset tree of the block.

2.1 Uncertainty, loads and transitions
--------------------------------------

The clock uncertainties are listed below. Setup takes the period jitter of the
clock and 20 ps of on-chip variation, which the flow does not otherwise
derate. A hold check launches and captures on the same edge, where the period
jitter cancels, so hold takes the variation alone. The channel clocks are the
exception, because the hold check of the scan outputs launches one core cycle
after the channel clock edge and so also sees the jitter of core_clk.

=============================== ======== ======= =====================================================
Clocks                          Setup    Hold    Jitter
=============================== ======== ======= =====================================================
core_clk, tile clocks           40 ps    20 ps   20 ps, transmit PLL word clock
scan_clk, channel clocks        40 ps    40 ps   20 ps, from core_clk
rx_clk0 to rx_clk3              60 ps    20 ps   40 ps, one unit interval of the 25.78125 Gb/s line
                                                 (38.8 ps), the phase step of the clock recovery
func_clk0 to 31, tck            40 ps    20 ps   20 ps
=============================== ======== ======= =====================================================

Every input has a transition of 40 ps, that of a small buffer (BUFx2) driving
about 5 fF at the slow corner, and every output a load of 4 fF, that of a
receiving buffer pin and about 15 um of wire. The hold repair adds its margin
(HOLD_SLACK_MARGIN) on top of the hold uncertainty.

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
                                  captures, at the slow corner (the 512 channel clocks
                                  on one line)
TNS WC, failing                   sum of the negative setup slacks of those endpoints, and
                                  their number
hold BC                           worst hold or removal slack of the paths that the clock
                                  captures, at the fast corner
setup BC, hold WC                 the same checks at the other corner
worst paths                       the ten worst endpoints of setup at WC and of hold at BC,
                                  with start point and capturing clock
ports                             worst setup at WC and hold at BC of the paths from each
                                  input bus and to each output bus, clock ports left out
scan ports                        worst setup and hold of ``chan_scan_in``, ``chan_scan_out``,
                                  ``tile_scan_en`` and ``tile_scan_update`` at WC and BC, and
                                  for each check the number of ports whose paths all run
                                  to or from their own channel clocks
latency spread                    spread of the ``chan_scan_out`` start arrivals over the 512
                                  ports for each check and corner, which is the spread of
                                  the channel clock latencies
recovery, removal                 worst slack at the asynchronous pins, at each corner
cells                             standard cells, without fill, decap and tap cells
cell area, macro area             area of those cells and of the macros
utilization                       cell and macro area over the core area
routing DRC violations            violations in the detailed router's final report
run time                          wall seconds of synthesis and of the layout, with the
                                  core count
peak memory                       peak resident memory of the largest process of synthesis
                                  and of the layout
================================= ===========================================================

The script takes the builds to print and fails on a missing report or
section, on a line that it cannot read, on a clock that clocks registers but
has no timed path, on functional clocks that clock registers when no tile
clock was declared (the constraints found no clock switch), on a reset check
without a timed path, on a negative setup, hold, recovery or removal slack at
either corner, on a negative port slack, on a scan port check that is
negative, has no timed path or leaves a port off its own channel clocks, and
on a routing DRC violation. It prints every build before it fails.

5 Runs
======

Every run below was made on four cores of a shared machine, with the timing
repair after the clock tree and after global routing in place and only the
last repair pass (SKIP_LAST_GASP) left out. Every run stayed under 6.0 GB of
memory, and a call of ``make pnr`` leaves about 22 GB of files below
``build/pnr``.
The runs of sections 5.1 to 5.4 are of the RTL before the sampling change of
the Interface Specification (section 7.3), which sampled ``chan_scan_out`` one
core cycle after the scan edge that launched it, and of a flat netlist.

5.1 Default build, earlier sampling point
-----------------------------------------

The default build was laid out four times on the earlier sampling point.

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
prints them, are the same as those of the second run. Its outputs were not
kept.

The fourth run was the default step of ``make pnr`` again, on the same RTL and
settings. It also wrote the GDS and stopped on the setup miss, and it peaked at
5,348 MB in detailed routing. Its synthesis netlist is smaller than the one that
the record of the third run gives, and the layout figures differ too, as listed
below. The third run's netlist was not kept, so the step at which the two runs
part was not traced. The outputs of the fourth run are the ones that the
netlist checks of the verification plan (section 7) and section 5.4 use.

============================================ ========================== ==========================
Figure                                       Third run                  Fourth run
============================================ ========================== ==========================
Cells in the synthesis netlist               351,881                    350,032
Area of the synthesis netlist with macros    81,004 um2                 80,931 um2
Standard cells after layout                  397,665                    401,000
Standard cell area                           55,338.0 um2               55,740.2 um2
Macros                                       42, 31,145.4 um2           42, 31,145.4 um2
Core area                                    203,627.5 um2              203,408.2 um2
Utilization                                  42.5 %                     42.7 %
Setup at WC, core_clk                        -176.0 ps                  -263.0 ps
TNS at WC, core_clk                          -155,964.8 ps              -240,971.8 ps
Failing endpoints at WC, core_clk            1,024                      1,024
Setup at WC, every other clock               met                        met
Hold at BC                                   met, worst +12.0 ps        met, worst +6.3 ps
Recovery at WC and BC                        +440.8 ps, +821.8 ps       +432.6 ps, +821.7 ps
Removal at WC and BC                         +81.4 ps, +34.1 ps         +73.9 ps, +28.7 ps
Routing DRC violations                       0                          0
Synthesis run time, four cores               550 s                      562 s
Layout run time, four cores                  1,368 s                    1,229 s
============================================ ========================== ==========================

The worst slack of each group of clocks is given below in ps, setup at WC and
hold at BC. Every failing endpoint is on core_clk.

==================== =========== =========== ============ ============ ========= =========
Clocks               Setup,      Setup,      TNS,         TNS,         Hold,     Hold,
                     third       fourth      third        fourth       third     fourth
==================== =========== =========== ============ ============ ========= =========
core_clk             -176.0      -263.0      -155,964.8   -240,971.8   +12.0     +6.3
rx_clk0 to rx_clk3   +1,082.1    +1,160.5    0            0            +31.6     +28.0
func_clk0 to 31      +607.6      +662.6      0            0            +25.5     +20.1
tile clocks (64)     +1,280.2    +1,341.3    0            0            +30.3     +33.6
scan_clk             +1,404.7    +1,379.5    0            0            +2,211.1  +2,182.8
tck                  +5,587.9    +5,581.5    0            0            +25.8     +22.2
==================== =========== =========== ============ ============ ========= =========

Both reports count 45,882 asynchronous pins, of which 22,778 have a timed
path. In the third run half of the pins (22,941) were found tied off. The
other 163 pins without a timed path were not traced, and the reset ports,
which stay false paths, are their likely source.

5.2 Lean build, earlier sampling point
--------------------------------------

The lean build was laid out once, by the lean step of ``make pnr`` run alone,
because ``make pnr`` stops on the setup miss of the default build before it
reaches the lean one. The run wrote the GDS and the report, peaked at 5,055 MB
in detailed routing, and stopped on the setup miss below. Its figures, as
``syn/layout_summary.sh`` prints them, are listed below.

============================================ ===================================================
Figure                                       Lean build
============================================ ===================================================
Cells in the synthesis netlist               321,183, area 74,029 um2 with the macros
Standard cells after layout                  359,440, area 50,273.0 um2
Macros                                       32, area 28,336.4 um2
Core area, utilization                       186,018.0 um2, 42.3 %
Setup at WC                                  missed on core_clk by 222.4 ps, TNS -104,609.5 ps,
                                             512 failing endpoints, every other clock met
Hold at BC                                   met on every clock, worst +16.1 ps (core_clk)
Recovery, removal                            +1,131.1 ps and +73.0 ps at WC, +1,880.3 ps and
                                             +31.7 ps at BC
Routing DRC violations                       0
Run time                                     286 s of synthesis and 987 s of layout, on four
                                             cores
============================================ ===================================================

The worst slack of each group of clocks is given below in ps, setup at WC and
hold at BC. The lean build has no capture controllers, so it has no tile
clocks, and the functional clocks reach no register and have no timed path.

==================== =========== ============ ========= =========
Clocks               Setup       TNS          Failing   Hold
==================== =========== ============ ========= =========
core_clk             -222.4      -104,609.5   512       +16.1
rx_clk0 to rx_clk3   +1,153.9    0            0         +28.2
scan_clk             +1,501.7    0            0         +2,160.7
tck                  +5,625.0    0            0         +25.7
==================== =========== ============ ========= =========

The report counts 36,126 asynchronous pins, of which 18,028 have a timed path.
The pins without a timed path were not broken down.

5.3 Setup miss of the earlier sampling point
--------------------------------------------

In both builds every failing path starts at a
``chan_scan_out`` input and ends at a register of the scan collector. The
default build fails at its 512 compare data registers (``one_data_q``) and the
512 write data registers of its sample FIFO (``hold_data``), and the lean
build, which has no compare, at the 512 write data registers alone. The
worst path passes only the input buffer in the lean build, and the input
buffer and two gates in the default build, so the repair has little to
shorten. The repair after global routing ended at -334.4 ps in the fourth
default run and at -237.8 ps in the lean run, on the same endpoints.

The arrival of such a path is the latency of scan_clk at the ``chan_clk``
ports, which is the delay of the clock tree and the channel clock gates from
``core_clk``, plus the input delay of 2,048 ps (40 % of the scan period). It is
captured at the next edge of core_clk, 2,560 ps after the rising scan edge.
The sampling change moves the capture a whole scan period after the launch,
and the miss is gone in every later run (sections 5.5 to 5.7).

5.4 Timing outside the flow
---------------------------

The routed netlist of each build was timed again in OpenSTA 3.1.0 (``sta``).
The script read the WC Liberty files of the flow without corners (the SS
libraries of the standard cells and the three macro models), the routed
netlist ``6_final.v``, the final constraints ``6_final.sdc`` (the same file,
byte for byte, as the ``6_1_fill.sdc`` that the final report reads) and the
SPEF that the final step extracted (``6_final.spef``), and then reported the
worst paths, WNS and TNS of core_clk and the arrival at each ``chan_clk``
port. It gave -97.1 ps (TNS -71,142.5 ps) in the fourth default run and
-50.5 ps (TNS -16,555.1 ps) in the lean run, on the same 1,024 and 512
endpoints, where the flow's report gives -263.0 ps and -222.4 ps. The
router's own timer, loaded by hand with both corners, the final database, the
same constraints and the same SPEF, gave the figures of the flow's report to
the hundredth of a picosecond. The libraries, the parasitics and the
constraints are therefore not the cause.

The cause is the launch of the ``chan_scan_out`` inputs. Their input delay
refers to scan_clk, which the constraints declare as one generated clock on
all 512 ``chan_clk`` ports, and with propagated clocks an input delay starts
from the latency of its clock. That latency differs from port to port, from
767.8 to 1,063.0 ps in the default build and from 776.2 to 1,116.7 ps in the
lean build (latest rising edge at WC). The router's timer takes the latest
port, ``chan_clk[491]`` and ``chan_clk[244]``. OpenSTA takes the latency at
``chan_clk[511]``, 901.2 ps and 944.9 ps, for every input, and the two TNS
figures differ by that amount on each failing endpoint. This accounts for
161.8 ps of the difference in the default build and 171.8 ps in the lean
build. The other 4.1 ps of the default build is the clock reconvergence
pessimism that OpenSTA removes on the branch that ``chan_clk[511]`` shares
with the capturing register, and the flow's report removes none on its path.
The rest, under 0.2 ps, comes from the delay calculation. Neither timer uses
the latency of the input's own channel port, since one clock stands for all
channels. As an estimate of that case, the slack of each failing endpoint in
the flow's report was raised by the latest port latency less the latency of
the ``chan_clk`` port of the same index. The worst slack then stays at
-247.1 ps (default, 991 endpoints below zero) and -201.3 ps (lean, 403), so
the miss does not come from the single clock alone. No timing with a clock
per channel was run.

The flow's report is not wrong, since it gives the bound over every channel
port, and its figure is the one recorded. The separate timing of the third
run (+55.7 ps against -176.0 ps) could not be repeated, because that run's
outputs were not kept.

5.5 Probe of the multicycle
---------------------------

Before the sampling change reached the RTL, the default build was laid out
once on the earlier RTL with the two ``chan_scan_out`` multicycles of section
2 added to a copy of the constraints, to learn what fails once those paths
have a whole scan period. The run is a probe and not a result, because that
RTL samples a core cycle earlier than the multicycles allow. Its hold
multicycle was written without ``-end``. Counted at the launch end, it moved
the hold check to the core edge a core cycle before the launching scan edge,
where the report gave +2,875.7 ps at BC, and the constraints of the RTL change
count both multicycles at the capture end for that reason. Timed again on the
same routed design with ``-end``, the hold of ``chan_scan_out`` at the launching
edge was +315.7 ps at BC and +426.5 ps at WC. Its figures, as the summary
printed them, are listed below.

==================================== ===================================================
Figure                               Probe
==================================== ===================================================
Netlist                              flat, earlier RTL, 359 s of synthesis
Standard cells after layout          394,674, area 54,965.6 um2
Macros                               42, area 31,145.4 um2
Core area, utilization               203,408.2 um2, 42.3 %
Setup at WC                          met, worst +649.9 ps (func_clk28), core_clk +741.4 ps
Hold at BC                           met, worst +13.8 ps (core_clk)
Setup at BC, hold at WC              met, worst +750.3 ps (func_clk28) and +49.2 ps
                                     (func_clk31)
``chan_scan_out`` at WC              setup +2,396.8 ps
Recovery at WC and BC                +741.4 ps, +986.5 ps
Removal at WC and BC                 +78.3 ps, +32.5 ps
Routing DRC violations               3
Layout run time, peak memory         806 s on four cores, 4,894 MB
==================================== ===================================================

The worst setup check of core_clk is the recovery of the tile clock switch
flops (``mux_run_q``) from the core reset synchronizer, which are clocked on
the falling core edge and so have half a core cycle. The worst data path of
core_clk, +792.3 ps, runs through the adder tree of the scan collector's setup
count. The three routing violations were end-of-line spacing faults on M2
between two nets of eight small abutting cells, away from every macro, and a
second call of the router on the routed design left the same three. The cell
padding of section 1 was added for that reason.

5.6 Default build at the new sampling point
-------------------------------------------

The default build was then laid out once on the RTL of the sampling change
(commit 2f727b6 merged, with the cell padding), from a flat netlist, by
``tools/pnr.sh`` alone. It met every check and routed without a violation.
Its figures, as ``syn/layout_summary.sh`` prints them, are listed below.

==================================== ===================================================
Figure                               Default build
==================================== ===================================================
Netlist                              flat, 362 s of synthesis, peak 1,745 MB
Standard cells after layout          397,325, area 55,328.3 um2
Macros                               42, area 31,145.4 um2
Core area, utilization               203,676.2 um2, 42.5 %
Setup at WC                          met, worst +504.3 ps (core_clk), TNS 0, no failing
                                     endpoint
Hold at BC                           met, worst +15.5 ps (core_clk)
Setup at BC, hold at WC              met, worst +742.0 ps (func_clk27) and +40.6 ps
                                     (func_clk13)
``chan_scan_out``                    setup +2,211.5 ps at WC, hold +321.0 ps at BC
Recovery at WC and BC                +504.3 ps, +853.6 ps
Removal at WC and BC                 +69.6 ps, +26.1 ps
Routing DRC violations               0
Layout run time, peak memory         1,134 s on four cores, 5,048 MB
==================================== ===================================================

The worst setup checks are again the recoveries of the tile clock switch flops
(+504.3 ps to +649.0 ps), and the worst hold checks at BC are the write data of
the RAM macros (+15.5 ps and up). The lean build was not laid out on this RTL
alone, and its first layout at the new sampling point is that of section 5.7.

5.7 Runs of the merged RTL
--------------------------

The merged RTL is that of the sampling change, with the pipelining of the
paths that the synthesis estimate missed (RX buffer writer and prefetch,
command ingress, forward FIFO count, pin register write, TDO pad enable), and
synthesis keeps the 17 units as modules of the netlist, so that each can be
proved against its RTL. The layout took that netlist as synthesis wrote it.
``make pnr`` was first run on commit 9724e01, which merges 4037a1c of the
sampling change, b3761a9 of the pipelining and 8d87d51 of the kept units, and
met every check in both builds. Its figures, as ``syn/layout_summary.sh``
prints them, are listed below.

==================================== ========================= =========================
Figure                               Default build             Lean build
==================================== ========================= =========================
Cells in the synthesis netlist       355,710, 81,307.5 um2     340,445, 76,133.9 um2
                                     with the macros           with the macros
Standard cells after layout          397,953                   372,880
Standard cell area                   55,239.9 um2              51,495.5 um2
Macros                               42, 31,145.4 um2          32, 28,336.4 um2
Core area                            203,895.6 um2             189,011.0 um2
Utilization                          42.4 %                    42.2 %
Setup at WC, worst                   +277.7 ps (core_clk)      +841.4 ps (core_clk)
TNS at WC, failing endpoints         0, none                   0, none
Hold at BC, worst                    +14.1 ps (core_clk)       +14.0 ps (core_clk)
Setup at BC, worst                   +723.7 ps (core_clk)      +1,172.9 ps (core_clk)
Hold at WC, worst                    +43.3 ps (core_clk)       +37.4 ps (rx_clk0)
``chan_scan_out``, setup WC          +2,312.7 ps               +2,133.6 ps
``chan_scan_out``, hold BC           +327.3 ps                 +384.3 ps
Recovery at WC and BC                +277.7 ps, +723.7 ps      +1,355.0 ps, +1,948.4 ps
Removal at WC and BC                 +85.3 ps, +30.2 ps        +83.8 ps, +33.5 ps
Asynchronous pins, timed             45,960, 22,817            39,260, 19,595
Routing DRC violations               0                         0
Synthesis run time, peak memory      372 s, 1,750 MB           134 s, 1,471 MB
Layout run time, peak memory         844 s, 5,955 MB           804 s, 5,736 MB
==================================== ========================= =========================

The whole call took 2,154 s on four cores. The worst slack of each group of
clocks is given below in ps, setup at WC and hold at BC. No clock has a failing
endpoint, and the lean build has no tile clocks and no register on a
functional clock.

==================== =========== =========== ============ ============
Clocks               Setup,      Hold,       Setup,       Hold,
                     default     default     lean         lean
==================== =========== =========== ============ ============
core_clk             +277.7      +14.1       +841.4       +14.0
rx_clk0 to rx_clk3   +1,134.3    +30.1       +1,148.9     +29.1
func_clk0 to 31      +664.7      +23.4       none         none
tile clocks (64)     +1,338.6    +32.2       none         none
scan_clk             +1,291.3    +2,230.9    +1,462.7     +2,058.8
tck                  +5,504.7    +28.9       +5,579.0     +27.3
==================== =========== =========== ============ ============

In the default build the worst setup checks are the recoveries of the tile
clock switch flops from the core reset synchronizer (+277.7 ps to +285.3 ps),
with half a core cycle, and in the lean build the transmit data outputs
(+841.4 ps). The worst hold checks of both builds are the write data and
address pins of the RAM macros. The hold of ``chan_scan_out`` at the launching
edge is met with more than 300 ps in both builds.

At the clock tree step the repair of the lean build saw -6,255.9 ps of setup
on the ``chan_scan_out`` paths and -8,323.2 ps of hold at the enables of the
channel clock gates, and it inserted 1,534 hold buffers before it gave up.
The lean build drives all 512 channel clock gates from one scan clock gate.
The clock tree step counted 77,175 sinks of core_clk, about its 77,150
registers, so it built no tree below that gate, and the net was timed
unbuffered there. The net is buffered in the routed netlist, the repair after
global routing found every setup check met (+753.6 ps), and the final figures
above are met. The
default build, whose channel gates hang below 32 tile gates of 16 loads each,
showed no such step.

5.8 Final run
-------------

The final RTL adds a ``valid`` input to the layout check of the command unit.
``make pnr`` was run on the release revision with the same settings and
netlist flow, in one call that laid out both builds, met every check and took
21 min 10 s on four cores with a peak of 5.5 GB. Both layouts gave the same
timing figures, to the tenth of a picosecond, as the run before the last edit
of the RX buffer writer, which changed no logic. The figures are listed
below.

==================================== ========================= =========================
Figure                               Default build             Lean build
==================================== ========================= =========================
Cells in the synthesis netlist       356,585, 81,302.2 um2     340,478, 76,114.7 um2
Standard cells after layout          405,218                   372,473
Standard cell area                   55,640.8 um2              51,673.4 um2
Macros                               42, 31,145.4 um2          32, 28,336.4 um2
Core area                            203,871.2 um2             188,870.2 um2
Utilization                          42.6 %                    42.4 %
Setup at WC, worst                   +242.6 ps (core_clk)      +601.0 ps (core_clk)
Hold at BC, worst                    +16.6 ps (core_clk)       +13.6 ps (core_clk)
Setup at BC, worst                   +702.2 ps (core_clk)      +1,171.1 ps (core_clk)
Hold at WC, worst                    +47.8 ps (core_clk)       +34.4 ps (core_clk)
TNS at WC, failing endpoints         0, 0                      0, 0
``chan_scan_out``, setup WC          +2,341.1 ps               +2,313.2 ps
``chan_scan_out``, hold BC           +372.2 ps                 +366.1 ps
Recovery at WC and BC                +242.6 ps, +702.2 ps      +659.7 ps, +1,556.7 ps
Removal at WC and BC                 +71.5 ps, +27.3 ps        +73.5 ps, +30.2 ps
Asynchronous pins, timed             45,960, 22,817            39,260, 19,595
Synthesis run time, peak memory      220 s, 1,755 MB           98 s, 1,767 MB
Layout run time, peak memory         505 s, 5,007 MB           446 s, 5,350 MB
Routing DRC violations               0                         0
==================================== ========================= =========================

The worst slack of each group of clocks is given below in ps, setup at WC and
hold at BC. No clock has a failing endpoint.

==================== ============ ============ ============ ============
Clocks               Setup,       Hold,        Setup,       Hold,
                     default      default      lean         lean
==================== ============ ============ ============ ============
core_clk             +242.6       +16.6        +601.0       +13.6
rx_clk0 to rx_clk3   +1,103.8     +28.5        +1,012.1     +30.9
func_clk0 to 31      +642.8       +26.0        none         none
tile clocks (64)     +1,354.9     +29.3        none         none
scan_clk             +1,390.7     +2,237.3     +1,428.6     +2,161.2
tck                  +5,608.6     +26.0        +5,606.7     +27.9
==================== ============ ============ ============ ============

The worst setup checks of the default build are again the recoveries of the
tile clock switch flops (+242.6 ps to +293.6 ps), and in the lean build the
adder tree of the scan collector's setup count (+601.0 ps). The worst hold
checks of both builds are the write data of the RAM macros.

5.9 Runs with a clock per channel
---------------------------------

The constraints of section 2, with a clock on each channel port from the
clock tree on and the uncertainty, loads and transitions of section 2.1, were
laid out by ``make pnr`` on the release RTL with the settings of section 1.
The call took 41 min on four cores. The lean build met every check, and the
default build missed setup at WC on the recovery of the tile clock switch
flops. The figures, as ``syn/layout_summary.sh`` prints them, are listed below.

==================================== ========================= =========================
Figure                               Default build             Lean build
==================================== ========================= =========================
Cells in the synthesis netlist       355,086, 81,273.8 um2     340,741, 76,166.7 um2
Standard cells after layout          472,855                   440,309
Standard cell area                   60,855.0 um2              56,531.7 um2
Macros                               42, 31,145.4 um2          32, 28,336.4 um2
Core area, utilization               203,846.8 um2, 45.1 %     189,058.0 um2, 44.9 %
Setup at WC, worst                   -818.5 ps (core_clk,      +805.3 ps (core_clk)
                                     recovery)
TNS at WC, failing endpoints         -8,575.9 ps, 30           0, 0
Hold at BC, worst                    +1.4 ps (func_clk7)       +8.5 ps (core_clk)
Hold at BC, core_clk                 +10.5 ps                  +8.5 ps
Setup at BC, worst                   +120.2 ps (core_clk)      +1,115.2 ps (core_clk)
Hold at WC, worst                    +24.9 ps (func_clk18)     +54.4 ps (core_clk)
Recovery at WC and BC                -818.5 ps, +120.2 ps      +1,090.3 ps, +1,813.8 ps
Removal at WC and BC                 +72.8 ps, +20.0 ps        +72.2 ps, +19.4 ps
Routing DRC violations               0                         0
Synthesis run time, peak memory      359 s, 1,750 MB           125 s, 1,749 MB
Layout run time, peak memory         1,311 s, 5,692 MB         583 s, 5,561 MB
==================================== ========================= =========================

The worst slack of each scan port bus is given below in ps, for the default
build and then the lean build. Every one of the 1,088 scan ports was timed on
its own channel clocks in each check.

================== ============ ============ ============ ============
Ports              Setup WC     Hold WC      Setup BC     Hold BC
================== ============ ============ ============ ============
chan_scan_in       +1,411.4     +1,902.1     +1,467.8     +2,168.5
                   +1,450.5     +1,864.7     +1,481.0     +2,141.9
chan_scan_out      +2,189.7     +510.8       +2,621.3     +363.7
                   +2,236.4     +544.6       +2,656.9     +388.2
tile_scan_en       +1,575.6     +1,857.9     +1,533.7     +2,129.9
                   +1,562.2     +1,842.7     +1,536.2     +2,135.6
tile_scan_update   +1,503.2     +1,876.3     +1,494.6     +2,139.1
                   +1,527.1     +1,852.7     +1,518.2     +2,140.3
================== ============ ============ ============ ============

The latency of the channel clocks spread over 212.9 ps at WC and 95.3 ps at BC
in the default build, and over 374.1 ps and 144.1 ps in the lean build, whose
512 channel gates hang below one scan clock gate.

The hold repair now aims at the hold uncertainty and the margin together,
40 ps on core_clk. It inserted 77,624 hold buffers at the clock tree step of
the default build and 62,900 in the lean build, against 12,410 in the
comparison run below, which is most of the growth in cells and layout run time
over section 5.8. The slacks above include the uncertainty. The worst hold of
the functional clocks, at the clock gating checks of the tile clock switch, is
about 21 ps without it.

The 30 failing endpoints of the default build are the recovery pins of the
tile clock switch flops (``mux_run_q``), which are clocked on the falling core
edge and so have half a core cycle from the core reset synchronizer. The
reset net of the synchronizer reaches 45,960 asynchronous pins through chains
of up to 56 buffers, and its release arrives up to 2.50 ns after the launching
edge.

For comparison, the default build was laid out once more by
``tools/pnr.sh`` on the same RTL with the constraints and hooks of section 5.8.
It gave the figures of section 5.8 again, to the tenth of a picosecond, from
the same netlist of 356,585 cells, in 198 s of synthesis and 464 s of layout.
The two runs part at synthesis, which builds a netlist of 355,086 cells under
the uncertainty, loads and transitions of section 2.1. The worst recovery of ``mux_run_q`` at the
clock tree step was -1,709.9 ps in the comparison run, which the repair after
the tree took to -11.8 ps, and -2,167.9 ps in the run above, where the repair
took the target to be out of reach, stopped early at -1,120.8 ps and left the
reset chain long. The check therefore depends on how far the repair gets
with the reset tree of one placement, and it stays safe only once the flops
have a whole core cycle of recovery, which is a change of the RTL.

5.10 Run of the corrected RTL
-----------------------------

The RTL with the lost-start rules, the forwarding, flow, reset and TAP reset
corrections and the run flop of the tile clock switch held at its first
falling edge (section 2) was laid out with the constraints and settings of
sections 1 and 2. The two builds ran side by side, each on four cores, by the
two calls of ``tools/pnr.sh`` that ``make pnr`` makes one after the other, and
``syn/layout_summary.sh`` read the reports. The recovery of the run flops,
which the run of section 5.9 missed by 818.5 ps, is met. The default build
misses hold at BC by 0.4 ps on func_clk10 and by 0.2 ps on func_clk4, at the
clock gating check of the tile clock switch (the enable of the functional
clock into its gate), with 20 ps of hold uncertainty in the figure. Section
5.9 gave the same checks about 21 ps without it. The lean build meets every
check. The figures are listed below.

==================================== ========================= =========================
Figure                               Default build             Lean build
==================================== ========================= =========================
Cells in the synthesis netlist       357,905, 81,473.7 um2     341,157, 76,238.3 um2
Standard cells after layout          467,014                   437,461
Standard cell area                   60,198.8 um2              56,412.9 um2
Macros                               42, 31,145.4 um2          32, 28,336.4 um2
Core area, utilization               204,359.1 um2, 44.7 %     189,269.4 um2, 44.8 %
Setup at WC, worst                   +502.9 ps (core_clk)      +807.7 ps (core_clk)
TNS at WC, failing endpoints         0, 0                      0, 0
Hold at BC, worst                    -0.4 ps (func_clk10)      +13.0 ps (core_clk)
Hold at BC, core_clk                 +15.2 ps                  +13.0 ps
Setup at BC, core_clk                +1,097.4 ps               +1,124.6 ps
Hold at WC, core_clk                 +47.6 ps                  +29.2 ps
Recovery at WC and BC                +720.3 ps, +1,107.0 ps    +1,080.7 ps, +1,769.0 ps
Removal at WC and BC                 +73.8 ps, +20.0 ps        +67.5 ps, +20.3 ps
Routing DRC violations               0                         0
Synthesis run time, peak memory      349 s, 1,781 MB           189 s, 1,569 MB
Layout run time, peak memory         971 s, 5,553 MB           912 s, 5,530 MB
==================================== ========================= =========================

The worst slack of each scan port bus is given below in ps, for the default
build and then the lean build. Every one of the 1,088 scan ports was timed on
its own channel clocks in each check.

================== ============ ============ ============ ============
Ports              Setup WC     Hold WC      Setup BC     Hold BC
================== ============ ============ ============ ============
chan_scan_in       +1,426.2     +1,958.5     +1,475.0     +2,193.7
                   +1,433.6     +1,794.3     +1,468.5     +2,117.6
chan_scan_out      +2,300.1     +451.2       +2,693.2     +325.6
                   +2,204.8     +534.9       +2,638.6     +367.4
tile_scan_en       +1,468.2     +1,974.6     +1,481.0     +2,188.4
                   +1,589.8     +1,773.1     +1,533.0     +2,108.2
tile_scan_update   +1,447.3     +1,980.5     +1,470.7     +2,200.1
                   +1,546.7     +1,797.3     +1,514.6     +2,120.4
================== ============ ============ ============ ============

The latency of the channel clocks spread over 228.7 ps at WC and 105.3 ps at
BC in the default build, and over 420.7 ps and 202.8 ps in the lean build.
This was the second layout with a clock per channel, so the hold miss of the
default build is listed with its figure and was not chased further.

5.11 Run of the XOFF corrections
--------------------------------

The RTL with the received flow state at the forwarder input, the close in a
split word and the CLEAR set ahead of the spacing word of the forwarder was
laid out with the constraints and settings of section 5.10, both builds side
by side on four cores each. The lean build meets every check. The default
build misses hold at BC at the same clock gating check of the tile clock
switch as in section 5.10, now on five tiles: -6.9 ps (func_clk21), -6.2 ps
(func_clk26), -3.8 ps (func_clk6), -0.6 ps (func_clk27) and -0.4 ps
(func_clk8), with 20 ps of hold uncertainty in each figure. The hold repair
of the flow leaves these checks near their natural slack, between -6.9 and
+24.1 ps over the 32 tiles, so the figure moves with each placement. This was
the third layout with a clock per channel, and the miss is listed with its
figure. The figures are listed below.

==================================== ========================= =========================
Figure                               Default build             Lean build
==================================== ========================= =========================
Cells in the synthesis netlist       358,408, 81,538.3 um2     341,320, 76,245.7 um2
Standard cells after layout          465,535                   436,637
Standard cell area                   60,060.7 um2              56,282.7 um2
Macros                               42, 31,145.4 um2          32, 28,336.4 um2
Core area, utilization               204,432.4 um2, 44.6 %     189,292.9 um2, 44.7 %
Setup at WC, worst                   +549.4 ps (core_clk)      +329.8 ps (core_clk)
TNS at WC, failing endpoints         0, 0                      0, 0
Hold at BC, worst                    -6.9 ps (func_clk21)      +14.2 ps (core_clk)
Hold at BC, core_clk                 +9.4 ps                   +14.2 ps
Setup at BC, core_clk                +1,076.7 ps               +1,124.8 ps
Hold at WC, core_clk                 +51.5 ps                  +37.2 ps
Recovery at WC and BC                +938.4 ps, +1,105.6 ps    +329.8 ps, +1,304.9 ps
Removal at WC and BC                 +68.2 ps, +19.0 ps        +71.3 ps, +20.9 ps
Routing DRC violations               0                         0
Synthesis run time, peak memory      294 s, 1,717 MB           153 s, 1,888 MB
Layout run time, peak memory         508 s, 5,646 MB           507 s, 5,544 MB
==================================== ========================= =========================

The worst setup path of the lean build at WC is the recovery of the core
reset synchronizer's output at the channel-select table of the scan
distributor. The worst slack of each scan port bus is given below in ps, for
the default build and then the lean build, each port timed on its own
channel clocks.

================== ============ ============ ============ ============
Ports              Setup WC     Hold WC      Setup BC     Hold BC
================== ============ ============ ============ ============
chan_scan_in       +1,394.0     +1,917.0     +1,456.6     +2,182.7
                   +1,458.7     +1,852.0     +1,484.2     +2,124.1
chan_scan_out      +2,240.3     +419.6       +2,662.3     +318.2
                   +2,262.4     +455.0       +2,641.8     +339.6
tile_scan_en       +1,450.4     +1,935.9     +1,476.8     +2,186.3
                   +1,529.5     +1,836.8     +1,511.4     +2,117.5
tile_scan_update   +1,402.6     +1,968.7     +1,456.4     +2,197.5
                   +1,493.5     +1,844.1     +1,495.4     +2,122.0
================== ============ ============ ============ ============

The latency of the channel clocks spread over 284.3 ps at WC and 120.1 ps at
BC in the default build, and over 477.0 ps and 240.8 ps in the lean build.

5.12 Run of the synthesis aim
-----------------------------

The RTL with the busy flops of the tile clock switch and the zero flags of
the capture controller's counters was laid out from netlists synthesized at
the aim of section 1, by one call of ``make pnr`` on eight cores. The lean
build meets every check. The default build misses hold at BC by 0.4 ps
(func_clk22) and 0.3 ps (core_clk), at the clock gating checks of the tile
clock switch, with 20 ps of hold uncertainty in each figure. The hold repair
at the clock tree step ends with these checks at +0.2 ps and reports that it
cannot reach its margin, so they stay near their natural slack. After
routing, 12 of the 32 functional clocks have their worst hold above 18 ps and
the rest between -0.4 and +7.1 ps. The switch keeps its falling-edge enable
flops and the gate that joins each clock with its enable, so this check is
not changed by the RTL of this run. The figures are listed below.

==================================== ========================= =========================
Figure                               Default build             Lean build
==================================== ========================= =========================
Cells in the synthesis netlist       362,281, 81,995.7 um2     343,196, 76,460.7 um2
Standard cells after layout          473,254                   437,675
Standard cell area                   60,809.5 um2              56,382.1 um2
Macros                               42, 31,145.4 um2          32, 28,336.4 um2
Core area, utilization               205,630.5 um2, 44.7 %     189,786.5 um2, 44.6 %
Setup at WC, worst                   +603.2 ps (func_clk21)    +812.6 ps (core_clk)
TNS at WC, failing endpoints         0, 0                      0, 0
Hold at BC, worst                    -0.4 ps (func_clk22)      +14.8 ps (core_clk)
Hold at BC, core_clk                 -0.3 ps                   +14.8 ps
Setup at BC, core_clk                +1,081.8 ps               +1,110.8 ps
Hold at WC, core_clk                 +29.2 ps                  +41.6 ps
Recovery at WC and BC                +996.9 ps, +1,130.2 ps    +1,145.7 ps, +1,834.6 ps
Removal at WC and BC                 +71.1 ps, +20.2 ps        +70.8 ps, +19.6 ps
Routing DRC violations               0                         0
Synthesis run time, peak memory      303 s, 1,763 MB           128 s, 1,857 MB
Layout run time, peak memory         571 s, 5,766 MB           459 s, 5,517 MB
==================================== ========================= =========================

The latency of the channel clocks spread over 270.5 ps at WC and 122.3 ps at
BC in the default build, and over 516.7 ps and 249.9 ps in the lean build.

5.13 Run of the gated clock switch
----------------------------------

Each side of the tile clock switch now passes its clock through the PDK clock
gate cell, with the rising-edge request of its own clock as the enable, and
an OR joins the two gated clocks. The functional side has the switch's reset
at the clock pin of its gate. The enable of each side is then checked by the
cell against the rising edge of its clock, and the hold repair treats it like
a flop input. The functional side's reset gate joins a core-domain signal
with the functional clock, a crossing between asynchronous clock groups, so
it has no gating check. Both builds were laid out by one call of ``make pnr``
on eight cores, beside other runs, and every check is met. The lean build
has no tile clock switch. Its netlist has the cells and area of section 5.12,
and every timing figure is the same. The figures are listed below.

==================================== ========================= =========================
Figure                               Default build             Lean build
==================================== ========================= =========================
Cells in the synthesis netlist       363,398, 82,057.2 um2     343,196, 76,460.7 um2
Standard cells after layout          473,724                   437,675
Standard cell area                   60,892.8 um2              56,382.1 um2
Macros                               42, 31,145.4 um2          32, 28,336.4 um2
Core area, utilization               205,826.4 um2, 44.7 %     189,786.5 um2, 44.6 %
Setup at WC, worst                   +377.1 ps (core_clk)      +812.6 ps (core_clk)
Setup at WC, functional clocks       +674.3 ps (func_clk26)    none
TNS at WC, failing endpoints         0, 0                      0, 0
Hold at BC, worst                    +7.5 ps (core_clk)        +14.8 ps (core_clk)
Hold at BC, functional clocks        +18.4 ps (func_clk9)      none
Setup at BC, core_clk                +1,070.7 ps               +1,110.8 ps
Hold at WC, core_clk                 +53.7 ps                  +41.6 ps
Recovery at WC and BC                +377.1 ps, +1,107.0 ps    +1,145.7 ps, +1,834.6 ps
Removal at WC and BC                 +68.8 ps, +19.6 ps        +70.8 ps, +19.6 ps
Routing DRC violations               0                         0
Synthesis run time, peak memory      311 s, 1,760 MB           133 s, 1,906 MB
Layout run time, peak memory         656 s, 5,527 MB           714 s, 5,516 MB
==================================== ========================= =========================

The worst setup check of the default build is the recovery of the register
file flops from the core reset synchronizer, and its worst hold is the write
data of an RX buffer macro. The worst hold of each functional clock lies
between +18.4 and +22.5 ps, on the busy flop of the switch, with 20 ps of
hold uncertainty in each figure. An OpenSTA session on the routed database
of the default build, outside ``make pnr``, read the 64 enable checks of the
switch gates: hold at BC +35.9 to +69.3 ps and setup at WC +1,371.0 ps and
more. The latency of the channel clocks spread over 235.3 ps at WC and
101.7 ps at BC in the default build, and over 516.7 ps and 249.9 ps in the
lean build.

5.14 Not run
------------

The last repair pass and any check of the GDS outside the router (DRC by
KLayout, LVS) were not run. The lean build was not laid out on the RTL of the
sampling change alone (section 5.6). The timing in OpenSTA of section 5.4 was
not repeated on the later runs.
