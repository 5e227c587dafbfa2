# =============================================================================
# synth_paths.tcl : synthesis of one build with its failing paths
# =============================================================================
# usage: gatesyn tools/synth_paths.tcl BUILD [hier] [DEFINE ..]
set build   [lindex $argv 0]
set defines [lrange $argv 1 end]
set hier    0
if {[lindex $defines 0] eq "hier"} {
  set hier    1
  set defines [lrange $defines 1 end]
}
source tools/synth_read.tcl

# What the constraints reach
foreach clock [all_clocks] {
  puts "clock [get_name $clock] period [get_property $clock period] sources [llength [get_property $clock sources]]"
}
foreach pattern {rx_data* tx_data* chan_clk* chan_scan_in* chan_scan_out* tile_scan_en* rx_rst_n* func_rst_n*} {
  puts "ports $pattern: [llength [get_ports $pattern]]"
}
puts "asynchronous pins: [llength [all_registers -async_pins]]"

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------
synthesize
puts "build $build"
report_results
report_estimate -path_count 4
report_checks -path_count 5000 -format end -slack_max 0
report_checks -path_count 10
foreach clock [all_clocks] {
  puts "worst slack of [get_name $clock]"
  report_checks -to [get_clocks [get_name $clock]] -format end -path_count 1
}
report_checks -to [get_ports {chan_scan_in[479]}]
report_checks -from [get_ports trst_n]

# Paths within a tenth of the period of their clock, in full. Generated clocks
# read no period, so every endpoint they capture is listed.
set path_limit 20000
foreach clock [all_clocks] {
  set name   [get_name $clock]
  set period [get_property $clock period]
  if {$period > 0} {
    set limit [format %.1f [expr {0.1 * $period}]]
    puts "near paths of $name under $limit ps"
    report_checks -to [get_clocks $name] -slack_max $limit -path_count $path_limit
  } else {
    puts "near paths of $name, every endpoint"
    report_checks -to [get_clocks $name] -path_count $path_limit
  }
}
puts "near paths end"
report_cell_usage
