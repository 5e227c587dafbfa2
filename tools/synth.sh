#!/usr/bin/env bash
# =============================================================================
# synth.sh : synthesis of one build at the slow corner
# =============================================================================
# usage: synth.sh BUILD OUTDIR [-D DEFINE ..]
# Exits 2 when synthesis fails and 1 on a missed clock or an unread report.
# SYNTH_STAGES names a folder for the stages of eqcheck, SYNTH_FLAT=1 keeps no
# unit as a module and SYNTH_THREADS sets the threads (4).
set -u
build=$1; out=$2; shift 2
defines=()
while [ $# -gt 0 ]; do
  [ "$1" = "-D" ] && [ $# -ge 2 ] || { echo "synth: usage: synth.sh BUILD OUTDIR [-D DEFINE ..]"; exit 1; }
  defines+=("$2"); shift 2
done
: "${FLOW_HOME:?FLOW_HOME must name the flow scripts folder}"
mkdir -p "$out"
report=$out/$build.report
log=$out/$build.log
floor_file=syn/synth_floor.txt
floor=$(awk -v build="$build" '$1 == build { print $2, $3 }' "$floor_file" 2>/dev/null)
[ -n "$floor" ] || { echo "synth $build: no release figures for the build in $floor_file"; exit 1; }
TMPDIR=/tmp gatesyn tools/synth_build.tcl "$build" "$out" "${defines[@]}" > "$report" 2> "$log" \
  || { tail -20 "$log"; echo "synth $build: synthesis failed, see $log"; exit 2; }

# -----------------------------------------------------------------------------
# Table of the clocks
# -----------------------------------------------------------------------------
# Before repair: report_checks per clock, ideal clocks and wires by fan-out.
# After repair: the layout estimate of FLOW-040, which names the clock with the
# least slack for its period and up to eight others that miss, timed against
# the aim of synthesis that synth_read.tcl sets. The reports go
# to standard output and the notes to standard error, which is the log. Every
# line of the two report sections must be read, and both sections and the note
# must be there.
awk -v build="$build" -v floor="$floor" -v logfile="$report, $log" '
function fail(text) { print "synth " build ": " text " (" logfile ")"; failed = 1; exit 1 }
function signed(value) { return sprintf("%+.1f", value) }

/^Note: \[FLOW-040\]/ {
  notes++
  note = $0
  next
}
/^section results$/ { section = "results"; seen["results"] = 1; next }
/^section clocks$/  { section = "clocks";  seen["clocks"] = 1;  next }
/^section end$/     { section = "";        seen["end"] = 1;     next }
section == "" { next }

section == "results" {
  if ($0 ~ /^cells [0-9]+$/)                    { cells = $2; next }
  if ($0 ~ /^registers [0-9]+$/)                { registers = $2; next }
  if ($0 ~ /^area [0-9.]+$/)                    { area = $2; next }
  if ($0 ~ /^worst slack (-?[0-9.]+|none)$/)    { next }
  if ($0 ~ /^total negative slack -?[0-9.]+$/)  { total = $4; next }
  if ($0 ~ /^slacks are by ideal clocks and wires by fan-out alone, before any repair; FLOW-040 counts an estimate of the layout$/) { next }
  if ($0 ~ /^cpu [0-9.]+ s$/)                   { next }
  if ($0 ~ /^peak memory [0-9]+ MB$/)           { next }
  fail("unread line in the results: " $0)
}

section == "clocks" {
  if ($0 ~ /^clock [^ ]+ period [0-9.]+ generated [01] registers [0-9]+$/) {
    clock = $2
    order[++count] = clock
    period[clock] = ($6 == 1) ? "-" : sprintf("%d", $4)
    regs[clock] = $8
    next
  }
  if (clock == "" || (clock in before)) fail("unread line in the clocks: " $0)
  if ($0 ~ /^Endpoint .*, slack -?[0-9.]+(, from .*)?$/) {
    value = $0
    sub(/^Endpoint .*, slack /, "", value)
    sub(/,.*$/, "", value)
    before[clock] = value + 0
    ends[clock] = 1
    next
  }
  if ($0 == "no path is found") {
    if (regs[clock] > 0) fail(clock " clocks " regs[clock] " registers but has no timed endpoint")
    before[clock] = ""
    next
  }
  fail("unread line in the clocks: " $0)
}

END {
  if (failed) exit 1
  if (!seen["results"] || !seen["clocks"] || !seen["end"]) fail("a report section is missing")
  if (notes != 1) fail("expected one FLOW-040 note, found " notes + 0)
  if (cells == "" || registers == "" || area == "") fail("cells, registers or area missing from the results")
  if (count == 0) fail("no clock in the clocks section")
  for (i = 1; i <= count; i++) if (!(order[i] in before)) fail("no endpoint line for " order[i])

  # The note: "; the clock of P ps is met with S ps to spare[, at C]" or
  # "; the clock of P ps is missed by S ps[, at C[, C2 by S2 ps ..]]", then
  # ", by an estimate of the layout (..)". Where the named slacks come from a
  # timing of the whole with ideal clocks, the slack with clock trees follows.
  text = note
  if (text !~ /^Note: \[FLOW-040\] [0-9]+ cells, [0-9]+ of them registers, area [0-9.]+; the clock of [0-9]+ ps is /)
    fail("unread FLOW-040 note: " note)
  split(text, head, /[ ,;]+/)
  if (head[3] != cells || head[5] != registers || head[10] != sprintf("%.1f", area))
    fail("FLOW-040 and the results disagree: " note)
  sub(/^.*; the clock of /, "", text)
  tail = ", by an estimate of the layout \\(wires, clock tree, buffers at the ports\\)"
  trees = ""
  if (text ~ (tail "; that is with ideal clocks, and with their trees the slack comes to -?[0-9]+ ps$")) {
    trees = text; sub(/^.* comes to /, "", trees); sub(/ ps$/, "", trees)
  } else if (text !~ (tail "$")) {
    fail("unread FLOW-040 note: " note)
  }
  sub(tail ".*$", "", text)
  worst_period = text; sub(/ ps is .*$/, "", worst_period)
  sub(/^[0-9]+ ps is /, "", text)
  named = 0
  if (text ~ /^met with [0-9]+ ps to spare(, at [^ ,]+)?$/) {
    state = "met"
    spare = text; sub(/^met with /, "", spare); sub(/ ps.*$/, "", spare)
    if (text ~ /, at /) { at = text; sub(/^.*, at /, "", at); after[at] = "+" spare; named = 1 }
  } else if (text ~ /^missed by [0-9]+ ps(, at [^ ,]+(, [^ ,]+ by [0-9]+ ps)*)?$/) {
    state = "missed"
    miss = text; sub(/^missed by /, "", miss); sub(/ ps.*$/, "", miss)
    if (text ~ /, at /) {
      rest = text; sub(/^.*, at /, "", rest)
      n = split(rest, parts, /, /)
      after[parts[1]] = "-" miss
      for (i = 2; i <= n; i++) {
        split(parts[i], words, / /)
        after[words[1]] = "-" words[3]
      }
      named = n
    }
  } else {
    fail("unread FLOW-040 note: " note)
  }
  for (name in after) if (!(name in regs)) fail("FLOW-040 names an unknown clock " name)

  # Clocks the note leaves out met, unless it names all it can or none
  printf "synth %s: %d cells, %d registers, area %.1f um2 (ASAP7 RVT slow corner)\n", build, cells, registers, area
  printf "  %-16s %9s %9s %14s %14s\n", "clock", "period", "registers", "before repair", "after repair"
  missed = ""
  unknown = ""
  for (i = 1; i <= count; i++) {
    c = order[i]
    b = (before[c] == "") ? "no endpoint" : signed(before[c])
    if (c in after)                                  a = after[c]
    else if (state == "met")                         a = "met"
    else if (named == 0 || named >= 9)               a = "not named"
    else                                             a = "met"
    printf "  %-16s %9s %9d %14s %14s\n", c, period[c], regs[c], b, a
    if ((before[c] != "" && before[c] < 0) || a ~ /^-/) missed = missed " " c
    else if (a == "not named") unknown = unknown " " c
  }
  if (state == "met")
    printf "synth %s: estimate met with %d ps to spare at the aim of the %d ps clock", build, spare, worst_period
  else
    printf "synth %s: estimate missed by %d ps at the aim of the %d ps clock", build, miss, worst_period
  if (trees != "") printf " with ideal clocks, slack %d ps with clock trees", trees
  printf "\n"
  if (missed != "") printf "synth %s: missed clocks:%s\n", build, missed

  # core_clk against release 1.0, worst and total negative slack
  split(floor, release_figures, " ")
  if (!("core_clk" in before) || before["core_clk"] == "" || total == "") fail("no core_clk slack or total negative slack to compare with release 1.0")
  worse = (before["core_clk"] < release_figures[1] || total < release_figures[2])
  printf "synth %s: core_clk before repair %s ps, total negative slack %.1f ns, release 1.0 %s ps and %.1f ns: %s\n", build, signed(before["core_clk"]), total / 1000, signed(release_figures[1]), release_figures[2] / 1000, worse ? "worse" : "no worse"
  if (worse) missed = missed " (worse than release 1.0)"
  if (unknown != "") printf "synth %s: %d clocks that the estimate does not name\n", build, split(unknown, list, " ")
  if (missed != "" || unknown != "" || state != "met") exit 1
  printf "synth %s: every clock met\n", build
}
' "$report" "$log"
