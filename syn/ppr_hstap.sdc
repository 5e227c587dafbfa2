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
# The fastest setting, D = 2, is timed.
create_generated_clock -name scan_clk -source [get_ports core_clk] \
  -divide_by $scan_divider [get_ports chan_clk*]

# -----------------------------------------------------------------------------
# Crossings
# -----------------------------------------------------------------------------
# Every path between these groups passes a synchronizer wrapper: the elastic
# buffers carry gray-coded pointers that change one bit per write, the register
# handshake holds its data stable until the acknowledge returns, and the
# capture handshake is four-phase with a tag. None of them needs a timed path
# between the domains.
set func_clocks {}
for {set group 0} {$group < $num_groups} {incr group} {
  lappend func_clocks [get_clocks func_clk$group]
}
set_clock_groups -asynchronous \
  -group [get_clocks {core_clk scan_clk}] \
  -group [get_clocks rx_clk0] \
  -group [get_clocks rx_clk1] \
  -group [get_clocks rx_clk2] \
  -group [get_clocks rx_clk3] \
  -group [get_clocks tck]
foreach clock $func_clocks {
  set_clock_groups -asynchronous -group $clock -group [get_clocks {core_clk scan_clk tck}]
}

# Reset assertion is asynchronous and every release passes a reset
# synchronizer in its own domain, so the reset ports are not timed as data.
set_false_path -from [get_ports {core_rst_n rx_rst_n* func_rst_n*}]

# trst_n is timed against TCK, which samples its release. It also resets the
# register file, whose core_clk side takes it through a reset synchronizer, so
# that path is not timed.
set_false_path -from [get_ports trst_n] -to [get_clocks {core_clk scan_clk}]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Inputs take 40% of the period outside the block at most and 5% at least,
# outputs leave 40% and 5% to the receiver.
proc port_delays {clock period inputs outputs {edge ""}} {
  set max [expr {0.40 * $period}]
  set min [expr {0.05 * $period}]
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -max $max {*}$edge $inputs
    set_input_delay -clock $clock -min $min {*}$edge $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -max $max {*}$edge $outputs
    set_output_delay -clock $clock -min [expr {-$min}] {*}$edge $outputs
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

port_delays scan_clk [expr {$scan_divider * $core_period}] \
  [get_ports chan_scan_out*] \
  [get_ports {chan_scan_in* tile_scan_en* tile_scan_update*}]

# TMS, TDI and the release of TRST_n are sampled on the rising edge of TCK,
# and TDO leaves on the falling edge.
port_delays tck $tck_period [get_ports {tms tdi trst_n}] {}
port_delays tck $tck_period {} [get_ports {tdo tdo_en}] {-clock_fall}
