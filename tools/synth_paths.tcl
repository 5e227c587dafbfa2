# =============================================================================
# synth_paths.tcl : synthesis of one build with its failing paths
# =============================================================================
# usage: gatesyn tools/synth_paths.tcl BUILD [hier] [DEFINE ..]
set build [lindex $argv 0]
set words [lrange $argv 1 end]
set hier  0
if {[lindex $words 0] eq "hier"} {
  set hier  1
  set words [lrange $words 1 end]
}

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
proc list_files {list_file} {
  set files {}
  set handle [open $list_file]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend files {*}[list_files [string trim [string range $line 3 end]]]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib {
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  fakeram7_256x256.lib
  fakeregfile_64x64.lib
  fakeregfile_128x64.lib
} {
  read_liberty $lib_dir/$lib
}

set_thread_count 4
set read_options [list -top ppr_hstap -blackbox ppr_clock_gate]
foreach define $words {
  lappend read_options -define $define
}
read_rtl {*}$read_options [list_files rtl/ppr_rtl.f]

# Hierarchical run for the consumers by module
if {$hier} {
  set_keep_hierarchy -all -across
}

set_design_rules -same_polarity
link_design ppr_hstap
read_sdc syn/ppr_hstap.sdc

# What the constraints reach
foreach clock [all_clocks] {
  puts "clock [get_name $clock] period [get_property $clock period] sources [llength [get_property $clock sources]]"
}
foreach pattern {rx_data* tx_data* chan_clk* chan_scan_in* chan_scan_out* tile_scan_en* rx_rst_n* func_rst_n*} {
  puts "ports $pattern: [llength [get_ports $pattern]]"
}

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------
synthesize
puts "build $build"
report_results
report_estimate -path_count 4
report_checks -path_count 5000 -format end -slack_max 0
report_checks -path_count 10
foreach clock {core_clk scan_clk rx_clk0 func_clk0 tck} {
  puts "worst slack of $clock"
  report_checks -to [get_clocks $clock] -format end -path_count 1
}
report_checks -to [get_ports {chan_scan_in[479]}]
report_checks -from [get_ports trst_n]
report_cell_usage
