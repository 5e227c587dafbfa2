#!/usr/bin/env bash
# =============================================================================
# layout_summary.sh : timing, area and routing figures of one layout
# =============================================================================
# usage: layout_summary.sh BUILD OUTDIR
set -u
build=$1; out=$2
reports=$out/reports/asap7/ppr_hstap/$build
layout=$reports/6_layout.rpt
drc=$reports/5_route_drc.rpt
run=$out/run.rpt
for file in "$layout" "$drc" "$run"; do
  [ -f "$file" ] || { echo "layout $build: missing report $file"; exit 1; }
done

# Each violation of the router's report opens with its type
violations=$(grep -c '^ *violation type:' "$drc")

awk -v build="$build" -v violations="$violations" -v files="$layout, $run" '
function fail(text) { print "layout " build ": " text " (" files ")"; failed = 1; exit 1 }
function number(text) { return text ~ /^-?[0-9]+(\.[0-9]+)?$/ }

FILENAME ~ /run\.rpt$/ {
  if ($0 ~ /^(synthesis_seconds|layout_seconds|cores) [0-9]+$/) { run[$1] = $2; next }
  fail("unread line in the run record: " $0)
}

/^section (clocks|resets|cells)$/ { section = $2; seen[section] = 1; next }
/^section end$/                  { section = ""; seen["end"] = 1; next }
section == ""                    { fail("line outside the sections: " $0) }

section == "clocks" {
  if (NF == 12 && $1 == "clock" && $3 == "registers" && $5 == "setup_wc" && $7 == "tns_wc" && \
      $9 == "failing_wc" && $11 == "hold_bc") {
    clock = $2
    order[++count] = clock
    regs[clock] = $4; setup[clock] = $6; tns[clock] = $8; failing[clock] = $10; hold[clock] = $12
    if (!number(regs[clock]) || !number(tns[clock]) || !number(failing[clock])) fail("unread clock line: " $0)
    if (!number(setup[clock]) && setup[clock] != "none") fail("unread clock line: " $0)
    if (!number(hold[clock]) && hold[clock] != "none") fail("unread clock line: " $0)
    next
  }
  fail("unread line in the clocks: " $0)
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
  if (!seen["clocks"] || !seen["resets"] || !seen["cells"] || !seen["end"]) fail("a report section is missing")
  if (count == 0) fail("no clock in the report")
  if (!("WC" in recovery) || !("BC" in recovery)) fail("reset checks missing at a corner")
  if (reset_pins == "" || reset_timed == "") fail("reset pin counts missing")
  split("cells macros physical cell_area macro_area core_area utilization", names, " ")
  for (i in names) if (!(names[i] in figure)) fail(names[i] " missing from the cells")
  split("synthesis_seconds layout_seconds cores", names, " ")
  for (i in names) if (!(names[i] in run)) fail(names[i] " missing from the run record")

  printf "layout %s: %d cells, %d macros, cell area %.1f um2, macro area %.1f um2, utilization %.1f%% of %.1f um2\n", \
    build, figure["cells"], figure["macros"], figure["cell_area"], figure["macro_area"], figure["utilization"], figure["core_area"]
  printf "  %-16s %9s %12s %12s %9s %12s\n", "clock", "registers", "setup WC", "TNS WC", "failing", "hold BC"
  missed = ""
  for (i = 1; i <= count; i++) {
    c = order[i]
    printf "  %-16s %9d %12s %12.1f %9d %12s\n", c, regs[c], setup[c], tns[c], failing[c], hold[c]
    if (regs[c] > 0 && (setup[c] == "none" || hold[c] == "none")) fail(c " clocks " regs[c] " registers but has no timed path")
    if ((setup[c] != "none" && setup[c] < 0) || tns[c] < 0) missed = missed " " c "(setup)"
    if (hold[c] != "none" && hold[c] < 0) missed = missed " " c "(hold)"
  }
  printf "  reset pins %d, %d timed; recovery WC %s BC %s, removal WC %s BC %s (ps)\n", \
    reset_pins, reset_timed, recovery["WC"], recovery["BC"], removal["WC"], removal["BC"]
  for (corner in recovery) {
    if (recovery[corner] < 0) missed = missed " recovery(" corner ")"
    if (removal[corner] < 0) missed = missed " removal(" corner ")"
  }
  printf "  routing DRC violations %d\n", violations
  printf "  run time %d s synthesis and %d s layout on %d cores\n", run["synthesis_seconds"], run["layout_seconds"], run["cores"]
  if (missed != "") printf "layout %s: negative slack:%s\n", build, missed
  if (violations != 0) printf "layout %s: %d routing DRC violations\n", build, violations
  if (missed != "" || violations != 0) exit 1
  printf "layout %s: every clock met at both corners, no routing DRC violation\n", build
}
' "$run" "$layout"
