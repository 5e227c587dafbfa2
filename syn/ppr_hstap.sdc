# =============================================================================
# ppr_hstap.sdc : clocks, crossings and port delays of the block
# =============================================================================
# Times are in picoseconds, the unit of the ASAP7 libraries.

# -----------------------------------------------------------------------------
# Periods
# -----------------------------------------------------------------------------
set core_period   2560
set rx_period     2560
set func_period   1667
set tck_period    20000
set scan_divider  2
set num_lanes     4
set num_groups    32
set block_bits    66

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
create_clock -name core_clk -period $core_period [get_ports core_clk]

for {set lane 0} {$lane < $num_lanes} {incr lane} {
  create_clock -name rx_clk$lane -period $rx_period [get_ports "rx_clk\[$lane\]"]
}

for {set group 0} {$group < $num_groups} {incr group} {
  create_clock -name func_clk$group -period $func_period [get_ports "func_clk\[$group\]"]
}

create_clock -name tck -period $tck_period [get_ports tck]

# The channel clocks are core_clk gated on whole scan cycles of D core cycles.
# The fastest setting, D = 2, is timed. Before the clock tree the channel
# clocks are ideal and all alike, so one clock stands for every chan_clk port.
# The clock tree hook of the layout (layout_cts.tcl) replaces it by a clock on
# each port, which carries the latency of that channel's gate and wire.
create_generated_clock -name scan_clk -source [get_ports core_clk] \
  -divide_by $scan_divider [get_ports chan_clk*]

# Tile clock switches
# The clock mux of a tile passes either the core clock or the tile's functional
# clock, and its output drives only the clock pin of the tile's clock gate cell.
# Both clocks are declared at that pin, which puts the mux on the clock path of
# each. The lean build has no capture controllers, so no tile has a gate, and a
# build with some but not all of them is refused. The scan distributor is a
# module of its own in a netlist that keeps the unit boundaries, and the gate
# is then found below it.
set tile_core_clocks {}
set tile_func_clocks {}
for {set group 0} {$group < $num_groups} {incr group} {
  set mux_out {}
  foreach separator {. /} {
    set mux_out [get_pins -quiet \
      "u_scan_dist${separator}u_shift.u_sequencer.g_capture.g_tile\[$group\].u_capture.u_gate.u_cell/CLK"]
    if {[llength $mux_out] != 0} {
      break
    }
  }
  if {[llength $mux_out] == 0} {
    continue
  }
  create_generated_clock -name tile_core_clk$group -source [get_ports core_clk] \
    -divide_by 1 $mux_out
  create_generated_clock -name tile_func_clk$group -source [get_ports "func_clk\[$group\]"] \
    -master_clock func_clk$group -divide_by 1 -add $mux_out
  lappend tile_core_clocks tile_core_clk$group
  lappend tile_func_clocks tile_func_clk$group
}
if {[llength $tile_core_clocks] != 0 && [llength $tile_core_clocks] != $num_groups} {
  error "ppr_hstap.sdc: [llength $tile_core_clocks] of $num_groups tile clock gates found"
}

# -----------------------------------------------------------------------------
# Crossings and resets
# -----------------------------------------------------------------------------
set core_clocks [concat core_clk scan_clk $tile_core_clocks]

# Every path between these groups passes a synchronizer wrapper
set_clock_groups -asynchronous \
  -group [get_clocks $core_clocks] \
  -group [get_clocks rx_clk0] \
  -group [get_clocks rx_clk1] \
  -group [get_clocks rx_clk2] \
  -group [get_clocks rx_clk3] \
  -group [get_clocks tck]

for {set group 0} {$group < $num_groups} {incr group} {
  set func_group [list func_clk$group]
  if {[lsearch -exact $tile_func_clocks tile_func_clk$group] >= 0} {
    lappend func_group tile_func_clk$group

    # The mux never passes both clocks of a tile at once
    set_clock_groups -physically_exclusive \
      -group [get_clocks tile_core_clk$group] -group [get_clocks tile_func_clk$group]
  }

  # Every path between a tile's functional clock and the core passes a synchronizer wrapper
  set_clock_groups -asynchronous -group [get_clocks $func_group] \
    -group [get_clocks [concat $core_clocks tck]]
}

# Reset ports assert asynchronously and are released through a synchronizer in each domain
set_false_path -from [get_ports {core_rst_n rx_rst_n* func_rst_n*}]

# The register file's core side takes trst_n through a reset synchronizer
set_false_path -from [get_ports trst_n] -to [get_clocks $core_clocks]

# trst_n turns tdo_en off asynchronously, as it resets the TAP, and its
# release reaches the pad enable only through the falling-edge flop
set_false_path -from [get_ports trst_n] -to [get_ports tdo_en]

# Reset nets have no buffer tree before placement, so only data pins are timed until then
set_false_path -to [all_registers -async_pins]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Inputs take 40% of the window outside the block at most and 5% at least,
# outputs leave 40% and 5% to the receiver. The window is the clock period,
# unless a port has only part of it.
proc port_delays {clock window inputs outputs} {
  set max [expr {0.40 * $window}]
  set min [expr {0.05 * $window}]
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -max $max $inputs
    set_input_delay -clock $clock -min $min $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -max $max $outputs
    set_output_delay -clock $clock -min [expr {-$min}] $outputs
  }
}

port_delays core_clk $core_period [get_ports core_rst_n] [get_ports tx_data*]

# rx_data is flat in the netlist, lane l holding bits 66l to 66l + 65
for {set lane 0} {$lane < $num_lanes} {incr lane} {
  set lane_inputs [list "rx_rst_n\[$lane\]"]
  for {set bit 0} {$bit < $block_bits} {incr bit} {
    lappend lane_inputs "rx_data\[[expr {$lane * $block_bits + $bit}]\]"
  }
  port_delays rx_clk$lane $rx_period [get_ports $lane_inputs] {}
}

for {set group 0} {$group < $num_groups} {incr group} {
  port_delays func_clk$group $func_period [get_ports "func_rst_n\[$group\]"] {}
}

# Scan ports
# The sequencer changes the scan outputs on the core edge at the falling scan
# edge, so they reach the tiles half a scan cycle before the rising edge. Their
# budget is set against that half cycle.
set scan_period  [expr {$scan_divider * $core_period}]
set scan_outputs [get_ports {chan_scan_in* tile_scan_en* tile_scan_update*}]
port_delays scan_clk $scan_period [get_ports chan_scan_out*] {}
port_delays scan_clk [expr {$scan_period / 2}] {} $scan_outputs

# The default hold check launches the scan outputs on the core edge at the
# rising scan edge, where the sequencer never changes them. Move the hold
# launch one core cycle on, to the falling scan edge after the capture.
set_multicycle_path -hold 1 -from [get_clocks core_clk] -to $scan_outputs

# The collector samples chan_scan_out at the core edge that raises the next
# scan edge, D core cycles after the scan edge that launched it, so setup is
# checked two core cycles on. Hold stays at the launching edge, because the
# chain output changes only after that same edge. Both count core cycles at
# the capture end, because a hold multiplier at the launch end counts scan
# clock periods and would put the check a core cycle before the launch.
set_multicycle_path -setup -end 2 -from [get_ports chan_scan_out*] -to [get_clocks core_clk]
set_multicycle_path -hold -end 1 -from [get_ports chan_scan_out*] -to [get_clocks core_clk]

# TMS and TDI are sampled on the rising edge of TCK. TDO and its enable leave
# on the falling edge and are sampled on the next rising edge, so their delays
# are given at the rising edge over half a TCK period.
#
# trst_n gets no TCK delay, because it is asynchronous to TCK and reaches only
# reset pins, reset synchronizers and the gate of tdo_en. With a TCK delay on
# it, the layout estimate of synthesis timed trst_n to tdo_en against a budget
# of a few tens of picoseconds, although the false path above covers it, and
# the default build reported that miss at the 1,667 ps period.
port_delays tck $tck_period [get_ports {tms tdi}] {}
port_delays tck [expr {$tck_period / 2}] {} [get_ports {tdo tdo_en}]

# -----------------------------------------------------------------------------
# Uncertainty, loads and transitions
# -----------------------------------------------------------------------------
# Setup uncertainty is the period jitter of the clock plus 20 ps of on-chip
# variation, which the flow does not derate. The transmit PLL word clock
# (core_clk and every clock derived from it), the tile clocks and TCK are
# given 20 ps of jitter. The recovered rx_clk is given one unit interval of
# the 25.78125 Gb/s line (38.8 ps, taken as 40 ps), the phase step of the
# receiver's clock recovery, which lands whole on one word clock period.
set variation   20
set pll_jitter  20
set cdr_jitter  40
set rx_clocks   [get_clocks rx_clk*]
set_clock_uncertainty -setup [expr {$pll_jitter + $variation}] [all_clocks]
set_clock_uncertainty -setup [expr {$cdr_jitter + $variation}] $rx_clocks

# A hold check launches and captures on one edge, where period jitter
# cancels, so hold keeps the variation only. The scan outputs are the
# exception: their hold launch is one core cycle after the scan clock edge, so
# the scan clock also carries the core clock's jitter for hold.
set_clock_uncertainty -hold $variation [all_clocks]
set_clock_uncertainty -hold [expr {$pll_jitter + $variation}] [get_clocks scan_clk]

# Every port sees a driver or a receiver at the edge of the block. Inputs are
# given the 40 ps slew of a small buffer (BUFx2 at the slow corner driving
# about 5 fF), and outputs a load of 4 fF, that of a receiving buffer pin and
# about 15 um of wire to it.
set_input_transition 40 [all_inputs]
set_load 4 [all_outputs]
