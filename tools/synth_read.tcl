# =============================================================================
# synth_read.tcl : libraries, sources and constraints of one build
# =============================================================================
# The caller sets defines (a list of macro names) and hier: 0 keeps the units,
# 1 keeps every module and flat keeps none.

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
# RVT slow corner, the RAM macros last, since the first file sets the units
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

if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
} else {
  set_thread_count 4
}
set read_options [list -top ppr_hstap]
foreach define $defines {
  lappend read_options -define $define
}
read_rtl {*}$read_options [list_files rtl/ppr_rtl.f]

# Units kept as modules with the ports of their text, each built in place with
# the times of the whole block, so that each unit of the netlist can be proved
# against its own RTL. The repeated units may come out in variants (m, m$1).
set units {}
set handle [open tools/units.txt]
foreach line [split [read $handle] "\n"] {
  if {[string trim $line] ne ""} {
    lappend units [string trim $line]
  }
}
close $handle
if {$hier eq "1"} {
  set_keep_hierarchy -all -across
} elseif {$hier ne "flat"} {
  set_keep_hierarchy -in_place {*}$units
}

set_design_rules -same_polarity
link_design ppr_hstap
read_sdc syn/ppr_hstap.sdc

# Synthesis aims at 80% of each period. Without that margin it maps for an
# estimate that counts on the repair of the layout, and the netlist misses
# core_clk with ideal clocks and wires by fan-out. The constraints are not
# changed, so every report still times the full period.
set_layout_estimate -figures {aim 0.8}
