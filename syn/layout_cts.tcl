# =============================================================================
# layout_cts.tcl : reset and channel timing from the clock tree on
# =============================================================================

# -----------------------------------------------------------------------------
# Reset timing
# -----------------------------------------------------------------------------
# The constraints leave every asynchronous reset pin out of timing, as the
# reset nets have no buffer tree before placement. The exception is taken
# back here, ahead of the clock tree, so that the repair after the tree and
# every later step time recovery and removal of each reset synchronizer output.
set reset_pins [all_registers -async_pins]
unset_path_exceptions -to $reset_pins
puts "reset timing: [llength $reset_pins] asynchronous pins timed from the clock tree on"

# The run flop of each tile clock switch changes on the falling edge and keeps
# its reset value at the first falling edge after the core reset rises, so its
# release is checked at the second one, a whole core cycle after the launch.
set mux_run_pins {}
foreach pin $reset_pins {
  if {[string match {*mux_run_q*} [get_full_name $pin]]} {
    lappend mux_run_pins $pin
  }
}
if {[llength $mux_run_pins] != 0} {
  set_multicycle_path -setup 2 -to $mux_run_pins
  set_multicycle_path -hold 1 -to $mux_run_pins
}
puts "reset timing: [llength $mux_run_pins] tile clock switch run flops released over a whole cycle"

# -----------------------------------------------------------------------------
# Channel clocks
# -----------------------------------------------------------------------------
# The one scan clock of the constraints gives every chan_clk port the same
# latency. Each port gets a clock of its own here, with the period, delays and
# uncertainty of the scan clock, so that from the clock tree on the scan ports
# of a channel are timed with the latency of its own gate and wire. The enable
# and update of a tile reach the 16 chains of the tile and are checked against
# each of the tile's channel clocks.
set num_chans      512
set chans_per_tile 16
set scan_divider   2
set core_period    [get_property [get_clocks core_clk] period]
set scan_period    [expr {$scan_divider * $core_period}]
unset_input_delay -clock scan_clk [get_ports chan_scan_out*]
unset_output_delay -clock scan_clk [get_ports {chan_scan_in* tile_scan_en* tile_scan_update*}]
delete_generated_clock [get_clocks scan_clk]

set chan_clocks {}
for {set chan 0} {$chan < $num_chans} {incr chan} {
  create_generated_clock -name chan_clk$chan -source [get_ports core_clk] \
    -divide_by $scan_divider [get_ports "chan_clk\[$chan\]"]
  lappend chan_clocks chan_clk$chan
}
set chan_clocks [get_clocks $chan_clocks]

# Delays as in the constraints: chan_scan_out has the scan period, the scan
# outputs half of it
set in_max  [expr {0.40 * $scan_period}]
set in_min  [expr {0.05 * $scan_period}]
set out_max [expr {0.40 * $scan_period / 2}]
set out_min [expr {-0.05 * $scan_period / 2}]
for {set chan 0} {$chan < $num_chans} {incr chan} {
  set scan_in [get_ports "chan_scan_in\[$chan\]"]
  set scan_out [get_ports "chan_scan_out\[$chan\]"]
  set_input_delay -clock chan_clk$chan -max $in_max $scan_out
  set_input_delay -clock chan_clk$chan -min $in_min $scan_out
  set_output_delay -clock chan_clk$chan -max $out_max $scan_in
  set_output_delay -clock chan_clk$chan -min $out_min $scan_in
}
for {set tile 0} {$tile < $num_chans / $chans_per_tile} {incr tile} {
  set tile_ports [get_ports [list "tile_scan_en\[$tile\]" "tile_scan_update\[$tile\]"]]
  for {set chan [expr {$tile * $chans_per_tile}]} \
      {$chan < ($tile + 1) * $chans_per_tile} {incr chan} {
    set_output_delay -clock chan_clk$chan -max $out_max -add_delay $tile_ports
    set_output_delay -clock chan_clk$chan -min $out_min -add_delay $tile_ports
  }
}

# The uncertainty of the scan clock, with the core jitter in hold
set_clock_uncertainty -setup 40 $chan_clocks
set_clock_uncertainty -hold 40 $chan_clocks

# The channel clocks join the core clocks, asynchronous to every other clock
foreach clock [all_clocks] {
  set name [get_name $clock]
  if {[regexp {^(chan_clk|core_clk|tile_core_clk)} $name]} {
    continue
  }
  set_clock_groups -asynchronous -group $chan_clocks -group $clock
}
puts "channel timing: [llength $chan_clocks] channel clocks from the clock tree on"
