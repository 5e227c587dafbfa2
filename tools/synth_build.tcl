# =============================================================================
# synth_build.tcl : synthesis of one build with its clock slacks
# =============================================================================
# usage: gatesyn tools/synth_build.tcl BUILD OUTDIR [DEFINE ..]
set build   [lindex $argv 0]
set out_dir [lindex $argv 1]
set defines [lrange $argv 2 end]
set hier    0
if {[info exists ::env(SYNTH_FLAT)] && $::env(SYNTH_FLAT) eq "1"} {
  set hier flat
}
source tools/synth_read.tcl

# The stages guide eqcheck and leave the netlist unchanged
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}
write_netlist $out_dir/$build.v
report_cell_usage > $out_dir/$build.cells

# -----------------------------------------------------------------------------
# Reports read by synth.sh
# -----------------------------------------------------------------------------
# Each clock line is followed by the worst endpoint that the clock captures,
# or by the tool's line for none. Generated clocks read a period of 0.
puts "section results"
report_results
puts "section clocks"
foreach clock [all_clocks] {
  set name [get_name $clock]
  puts [format "clock %s period %s generated %s registers %d" $name \
    [get_property $clock period] [get_property $clock is_generated] \
    [llength [all_registers -clock $name]]]
  report_checks -to [get_clocks $name] -format end -path_count 1
}
puts "section end"
