# =============================================================================
# layout_report.tcl : slack by clock and corner, worst paths, cells and area
# =============================================================================
# Setup and hold are read at both corners on the extracted wires, and the
# failing endpoints at WC. A check without a timed path reads "none".
set path_limit 1000000

proc worst_slack {paths} {
  set worst ""
  foreach path $paths {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    return none
  }
  return [format %.1f $worst]
}

proc negative_total {paths} {
  set total 0.0
  set count 0
  foreach path $paths {
    set slack [get_property $path slack]
    if {$slack < 0} {
      set total [expr {$total + $slack}]
      incr count
    }
  }
  return [list [format %.1f $total] $count]
}

set report [open $::env(REPORTS_DIR)/6_layout.rpt w]

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
# The channel clocks capture only the scan ports and read as one line
puts $report "section clocks"
set clock_lines {}
foreach clock [all_clocks] {
  set name [get_name $clock]
  if {[string match chan_clk* $name]} {
    if {[lsearch -exact $clock_lines chan_clk*] < 0} {
      lappend clock_lines chan_clk*
    }
  } else {
    lappend clock_lines $name
  }
}
foreach name $clock_lines {
  set clocks [get_clocks $name]
  set registers 0
  foreach clock $clocks {
    incr registers [llength [all_registers -clock [get_name $clock]]]
  }
  set late [find_timing_paths -path_delay max -scenes WC -to $clocks \
    -group_path_count $path_limit -endpoint_path_count 1 -slack_max 0]
  lassign [negative_total $late] total failing
  set slacks {}
  foreach {delay corner} {max WC min BC max BC min WC} {
    lappend slacks [worst_slack [find_timing_paths -path_delay $delay -scenes $corner \
      -to $clocks]]
  }
  lassign $slacks setup_wc hold_bc setup_bc hold_wc
  puts $report [format "clock %s registers %d setup_wc %s tns_wc %s failing_wc %d hold_bc %s setup_bc %s hold_wc %s" \
    [regsub {\*$} $name {}] $registers $setup_wc $total $failing $hold_bc $setup_bc $hold_wc]
}

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------
# The worst endpoints of setup at WC and of hold at BC, one path each
set path_count 10
puts $report "section paths"
foreach {check delay corner} {setup max WC hold min BC} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner \
    -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
  foreach path [lrange $paths 0 [expr {$path_count - 1}]] {
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    set clock [get_property $path endpoint_clock]
    set clock [expr {$clock eq "" ? "none" : [get_name $clock]}]
    puts $report [format "path %s %s slack %.1f clock %s from %s to %s" $check $corner \
      [get_property $path slack] $clock $start $end]
  }
}

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# Worst setup at WC and hold at BC of the paths from each input bus and to
# each output bus. Clock ports are left out, and ports whose paths are false
# read "none".
puts $report "section ports"
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set buses {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {[lsearch -exact $clock_ports $name] >= 0} {
    continue
  }
  set bus [regsub {\[[0-9]+\]$} $name {}]
  if {![dict exists $buses $bus]} {
    dict set buses $bus {}
  }
  dict lappend buses $bus $port
}
dict for {bus ports} $buses {
  if {[get_property [lindex $ports 0] direction] eq "input"} {
    set direction input
    set ends -from
  } else {
    set direction output
    set ends -to
  }
  puts $report [format "port %s %s setup_wc %s hold_bc %s" $bus $direction \
    [worst_slack [find_timing_paths -path_delay max -scenes WC $ends $ports]] \
    [worst_slack [find_timing_paths -path_delay min -scenes BC $ends $ports]]]
}

# -----------------------------------------------------------------------------
# Scan ports
# -----------------------------------------------------------------------------
# Worst setup and hold of each scan port bus at both corners. A port counts as
# timed on its own clock when it has paths of the check and every one of them
# runs to or from the clock of its channel, or for a tile port from each of
# the 16 channel clocks of its tile and no other.
proc own_scan_clocks {name} {
  regexp {^([a-z_]+)\[([0-9]+)\]$} $name -> bus index
  if {![string match tile_* $bus]} {
    return [list chan_clk$index]
  }
  set own {}
  for {set chan [expr {$index * 16}]} {$chan < ($index + 1) * 16} {incr chan} {
    lappend own chan_clk$chan
  }
  return $own
}

puts $report "section scan"
set spreads {}
foreach bus {chan_scan_in chan_scan_out tile_scan_en tile_scan_update} {
  set ports [get_ports $bus*]
  set line [format "scan %s ports %d" $bus [llength $ports]]
  foreach {check delay corner} {setup max WC hold min WC setup max BC hold min BC} {
    if {$bus eq "chan_scan_out"} {
      set paths [find_timing_paths -path_delay $delay -scenes $corner -from $ports \
        -group_path_count $path_limit -endpoint_path_count 1]
      set port_property startpoint
      set clock_property startpoint_clock
    } else {
      set paths [find_timing_paths -path_delay $delay -scenes $corner -to $ports \
        -group_path_count $path_limit -endpoint_path_count 1]
      set port_property endpoint
      set clock_property endpoint_clock
    }
    set worst ""
    set seen [dict create]
    set foreign [dict create]
    set arrivals {}
    foreach path $paths {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
      if {$bus eq "chan_scan_out"} {
        lappend arrivals [get_property [lindex [get_property $path points] 0] arrival]
      }
      set port [get_full_name [get_property $path $port_property]]
      set clock [get_property $path $clock_property]
      set clock [expr {$clock eq "" ? "none" : [get_name $clock]}]
      if {[lsearch -exact [own_scan_clocks $port] $clock] >= 0} {
        dict set seen $port $clock 1
      } else {
        dict set foreign $port 1
      }
    }
    set own 0
    dict for {port clocks} $seen {
      if {![dict exists $foreign $port] && \
          [dict size $clocks] == [llength [own_scan_clocks $port]]} {
        incr own
      }
    }
    set worst [expr {$worst eq "" ? "none" : [format %.1f $worst]}]
    set corner [string tolower $corner]
    append line [format " %s_%s %s own %d" $check $corner $worst $own]

    # The input delay is the same on every channel, so the spread of the
    # start arrivals is the spread of the channel clock latencies
    if {[llength $arrivals] > 0} {
      set arrivals [lsort -real $arrivals]
      lappend spreads [format "%s_%s %.1f" $check $corner \
        [expr {[lindex $arrivals end] - [lindex $arrivals 0]}]]
    }
  }
  puts $report $line
}
puts $report "spread chan_clk [join $spreads]"

# -----------------------------------------------------------------------------
# Resets
# -----------------------------------------------------------------------------
set reset_pins [all_registers -async_pins]
puts $report "section resets"
puts $report "reset pins [llength $reset_pins]"
set timed [find_timing_paths -path_delay max -scenes WC -to $reset_pins \
  -group_path_count $path_limit -endpoint_path_count 1]
puts $report "reset timed [llength $timed]"
foreach corner {WC BC} {
  set recovery [find_timing_paths -path_delay max -scenes $corner -to $reset_pins]
  set removal [find_timing_paths -path_delay min -scenes $corner -to $reset_pins]
  puts $report [format "reset %s recovery %s removal %s" $corner \
    [worst_slack $recovery] [worst_slack $removal]]
}

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------
# Fill, decap and tap cells are counted apart from the logic. They are known
# by their LEF class, since the final step does not get the fill cell list.
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set physical {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
set others 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($units * $units)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[lsearch -exact $physical [$master getType]] >= 0} {
    incr others
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($units * $units)}]

puts $report "section cells"
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "physical $others"
puts $report [format "cell_area %.1f" $cell_area]
puts $report [format "macro_area %.1f" $macro_area]
puts $report [format "core_area %.1f" $core_area]
puts $report [format "utilization %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
puts $report "section end"
close $report
