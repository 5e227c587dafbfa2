#!/usr/bin/env bash
# =============================================================================
# layout_summary.sh : timing, area and routing figures of the layouts
# =============================================================================
# usage: layout_summary.sh OUTDIR BUILD ..
set -u
[ $# -ge 2 ] || { echo "usage: layout_summary.sh OUTDIR BUILD .."; exit 1; }
out=$1; shift

summary() {
  local build=$1
  local reports=$out/$build/reports/asap7/ppr_hstap/$build
  local layout=$reports/6_layout.rpt
  local drc=$reports/5_route_drc.rpt
  local run=$out/$build/run.rpt
  local file violations
  for file in "$layout" "$drc" "$run"; do
    [ -f "$file" ] || { echo "layout $build: missing report $file"; return 1; }
  done

  # Each violation of the router's report opens with its type
  violations=$(grep -c '^ *violation type:' "$drc")

  awk -v build="$build" -v violations="$violations" -v files="$layout, $run" '
  function fail(text) { print "layout " build ": " text " (" files ")"; failed = 1; exit 1 }
  function number(text) { return text ~ /^-?[0-9]+(\.[0-9]+)?$/ }
  function slack(text) { return number(text) || text == "none" }
  function negative(text) { return text != "none" && text < 0 }

  FILENAME ~ /run\.rpt$/ {
    if ($0 ~ /^(synthesis_seconds|layout_seconds|cores|synthesis_peak_mb|layout_peak_mb) [0-9]+$/) {
      run[$1] = $2; next
    }
    fail("unread line in the run record: " $0)
  }

  /^section (clocks|paths|ports|scan|resets|cells)$/ { section = $2; seen[section] = 1; next }
  /^section end$/                        { section = ""; seen["end"] = 1; next }
  section == ""                          { fail("line outside the sections: " $0) }

  section == "clocks" {
    if (NF == 16 && $1 == "clock" && $3 == "registers" && $5 == "setup_wc" && $7 == "tns_wc" && \
        $9 == "failing_wc" && $11 == "hold_bc" && $13 == "setup_bc" && $15 == "hold_wc") {
      clock = $2
      order[++count] = clock
      regs[clock] = $4; tns[clock] = $8; failing[clock] = $10
      setup_wc[clock] = $6; hold_bc[clock] = $12; setup_bc[clock] = $14; hold_wc[clock] = $16
      if (!number(regs[clock]) || !number(tns[clock]) || !number(failing[clock])) fail("unread clock line: " $0)
      if (!slack($6) || !slack($12) || !slack($14) || !slack($16)) fail("unread clock line: " $0)
      next
    }
    fail("unread line in the clocks: " $0)
  }

  section == "paths" {
    if (NF == 11 && $1 == "path" && ($2 == "setup" || $2 == "hold") && $4 == "slack" && number($5) && \
        $6 == "clock" && $8 == "from" && $10 == "to") {
      paths[$2] = paths[$2] sprintf("    %8.1f %-14s %s -> %s\n", $5, $7, $9, $11)
      next
    }
    fail("unread line in the paths: " $0)
  }

  section == "ports" {
    if (NF == 7 && $1 == "port" && ($3 == "input" || $3 == "output") && $4 == "setup_wc" && \
        $6 == "hold_bc" && slack($5) && slack($7)) {
      port_order[++port_count] = $2
      port_dir[$2] = $3; port_setup[$2] = $5; port_hold[$2] = $7
      next
    }
    fail("unread line in the ports: " $0)
  }

  # Worst slack and the ports timed on their own clocks, per check and corner
  section == "scan" {
    if (NF == 20 && $1 == "scan" && $3 == "ports" && number($4) && $5 == "setup_wc" && \
        $9 == "hold_wc" && $13 == "setup_bc" && $17 == "hold_bc") {
      scan_order[++scan_count] = $2
      scan_ports[$2] = $4
      for (i = 5; i <= 17; i += 4) {
        if (!slack($(i + 1)) || $(i + 2) != "own" || !number($(i + 3))) fail("unread scan line: " $0)
        scan_slack[$2, $i] = $(i + 1); scan_own[$2, $i] = $(i + 3)
      }
      next
    }
    if (NF == 10 && $1 == "spread" && $2 == "chan_clk" && $3 == "setup_wc" && $5 == "hold_wc" && \
        $7 == "setup_bc" && $9 == "hold_bc" && number($4) && number($6) && number($8) && number($10)) {
      spread = sprintf("%s ps setup WC, %s ps hold WC, %s ps setup BC, %s ps hold BC", $4, $6, $8, $10)
      next
    }
    fail("unread line in the scan ports: " $0)
  }

  section == "resets" {
    if ($0 ~ /^reset pins [0-9]+$/)  { reset_pins = $3; next }
    if ($0 ~ /^reset timed [0-9]+$/) { reset_timed = $3; next }
    if (NF == 6 && $1 == "reset" && ($2 == "WC" || $2 == "BC") && $3 == "recovery" && $5 == "removal") {
      if (!number($4) || !number($6)) fail("untimed reset check: " $0)
      recovery[$2] = $4; removal[$2] = $6
      next
    }
    fail("unread line in the resets: " $0)
  }

  section == "cells" {
    if ($0 ~ /^(cells|macros|physical) [0-9]+$/) { figure[$1] = $2; next }
    if ($0 ~ /^(cell_area|macro_area|core_area|utilization) [0-9.]+$/) { figure[$1] = $2; next }
    fail("unread line in the cells: " $0)
  }

  END {
    if (failed) exit 1
    split("clocks paths ports scan resets cells end", names, " ")
    for (i in names) if (!seen[names[i]]) fail("report section " names[i] " is missing")
    if (count == 0) fail("no clock in the report")
    if (!("WC" in recovery) || !("BC" in recovery)) fail("reset checks missing at a corner")
    if (reset_pins == "" || reset_timed == "") fail("reset pin counts missing")
    split("cells macros physical cell_area macro_area core_area utilization", names, " ")
    for (i in names) if (!(names[i] in figure)) fail(names[i] " missing from the cells")
    split("synthesis_seconds layout_seconds cores synthesis_peak_mb layout_peak_mb", names, " ")
    for (i in names) if (!(names[i] in run)) fail(names[i] " missing from the run record")

    printf "layout %s: %d cells, %d macros, cell area %.1f um2, macro area %.1f um2, utilization %.1f%% of %.1f um2\n", \
      build, figure["cells"], figure["macros"], figure["cell_area"], figure["macro_area"], figure["utilization"], figure["core_area"]
    printf "  %-16s %9s %10s %12s %8s %10s %10s %10s\n", \
      "clock", "registers", "setup WC", "TNS WC", "failing", "hold BC", "setup BC", "hold WC"
    missed = ""
    for (i = 1; i <= count; i++) {
      c = order[i]
      printf "  %-16s %9d %10s %12.1f %8d %10s %10s %10s\n", \
        c, regs[c], setup_wc[c], tns[c], failing[c], hold_bc[c], setup_bc[c], hold_wc[c]
      if (regs[c] > 0 && (setup_wc[c] == "none" || hold_bc[c] == "none")) \
        fail(c " clocks " regs[c] " registers but has no timed path")
      if (negative(setup_wc[c]) || tns[c] < 0) missed = missed " " c "(setup WC)"
      if (negative(hold_bc[c]))                missed = missed " " c "(hold BC)"
      if (negative(setup_bc[c]))               missed = missed " " c "(setup BC)"
      if (negative(hold_wc[c]))                missed = missed " " c "(hold WC)"
    }
    # A functional clock reaches registers only through the capture
    # controllers, whose tile clock switches the constraints must have found.
    tiles = 0; functional = 0
    for (i = 1; i <= count; i++) {
      if (order[i] ~ /^tile_core_clk/) tiles++
      if (order[i] ~ /^func_clk/ && regs[order[i]] > 0) functional++
    }
    if (functional > 0 && tiles == 0) fail(functional " functional clocks clock registers but no tile clock was declared")
    printf "  worst setup paths at WC (slack ps, clock, from -> to)\n%s", paths["setup"]
    printf "  worst hold paths at BC (slack ps, clock, from -> to)\n%s", paths["hold"]
    printf "  %-16s %9s %10s %10s\n", "port", "direction", "setup WC", "hold BC"
    for (i = 1; i <= port_count; i++) {
      p = port_order[i]
      printf "  %-16s %9s %10s %10s\n", p, port_dir[p], port_setup[p], port_hold[p]
      if (negative(port_setup[p])) missed = missed " " p "(setup WC)"
      if (negative(port_hold[p]))  missed = missed " " p "(hold BC)"
    }
    if (scan_count != 4) fail("expected four scan port buses, found " scan_count + 0)
    if (spread == "") fail("latency spread of the channel clocks missing")
    printf "  %-16s %6s %19s %19s %19s %19s\n", "scan ports", "ports", \
      "setup WC (own)", "hold WC (own)", "setup BC (own)", "hold BC (own)"
    split("setup_wc hold_wc setup_bc hold_bc", checks, " ")
    for (i = 1; i <= scan_count; i++) {
      b = scan_order[i]
      printf "  %-16s %6d", b, scan_ports[b]
      for (k = 1; k <= 4; k++) {
        printf " %10s (%5d)", scan_slack[b, checks[k]], scan_own[b, checks[k]]
        if (scan_slack[b, checks[k]] == "none" || negative(scan_slack[b, checks[k]]))
          missed = missed " " b "(" checks[k] ")"
        else if (scan_own[b, checks[k]] != scan_ports[b])
          missed = missed " " b "(" checks[k] ", " scan_ports[b] - scan_own[b, checks[k]] " ports off their own clocks)"
      }
      printf "\n"
    }
    printf "  channel clock latency spread: %s\n", spread
    printf "  reset pins %d, %d timed, recovery WC %s BC %s, removal WC %s BC %s (ps)\n", \
      reset_pins, reset_timed, recovery["WC"], recovery["BC"], removal["WC"], removal["BC"]
    split("WC BC", corners, " ")
    for (i in corners) {
      if (recovery[corners[i]] < 0) missed = missed " recovery(" corners[i] ")"
      if (removal[corners[i]] < 0)  missed = missed " removal(" corners[i] ")"
    }
    printf "  routing DRC violations %d\n", violations
    printf "  run time %d s synthesis and %d s layout on %d cores, peak %d MB and %d MB\n", \
      run["synthesis_seconds"], run["layout_seconds"], run["cores"], run["synthesis_peak_mb"], run["layout_peak_mb"]
    if (missed != "") printf "layout %s: missed:%s\n", build, missed
    if (violations != 0) printf "layout %s: %d routing DRC violations\n", build, violations
    if (missed != "" || violations != 0) exit 1
    printf "layout %s: every clock met at both corners, no routing DRC violation\n", build
  }
  ' "$run" "$layout"
}

# -----------------------------------------------------------------------------
# Every build
# -----------------------------------------------------------------------------
status=0
failed=""
for build in "$@"; do
  summary "$build" || { status=1; failed="$failed $build"; }
  echo
done
if [ $status -ne 0 ]; then
  echo "layout: missed in$failed"
else
  echo "layout: met in every build ($*)"
fi
exit $status
