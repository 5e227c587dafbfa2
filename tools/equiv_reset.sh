#!/usr/bin/env bash
# =============================================================================
# equiv_reset.sh : equivalence of two netlists from a common reset
# =============================================================================
# usage: equiv_reset.sh GOLD.v GATE.v TOP OUTDIR
# Clocks are the inputs named *clk or tck, resets the inputs named *rst_n.
# Prints one line and exits 0 when proved, 1 on a difference, 2 otherwise.
set -u
gold=$(realpath "$1"); gate=$(realpath "$2"); top=$3; out=$4
mkdir -p "$out/in"
out=$(realpath "$out")

# eqcheck refuses inputs in its working folder, so they sit one folder below
cp "$gold" "$out/in/gold.v"
cp "$gate" "$out/in/gate.v"

# Clocks and resets from the port list
ports=$(awk '/^ *input / { gsub(/;/, ""); print $NF }' "$out/in/gold.v")
clocks=$(printf '%s\n' $ports | grep -E '(clk|^tck)$' | paste -sd, -)
resets=$(printf '%s\n' $ports | grep -E 'rst_n$' | sed 's/$/: 0/' | paste -sd, -)
[ -n "$clocks" ] && [ -n "$resets" ] || { echo "no clock or reset found"; exit 2; }

# With several clocks the job drops the pulse and crossing rules, which judge
# the clocking of a netlist rather than what a mutant changes.
several=
if [ "$(printf '%s\n' "$clocks" | tr ',' '\n' | wc -l)" -gt 1 ]; then
  several=$'control_rule: off\ncrossings: best_effort'
fi

cat > "$out/job.yaml" <<EOT
input_paths: [in/gold.v, in/gate.v]
verilog_design1_top: $top
verilog_design2_top: $top
mode: reset
clock: [$clocks]
reset: {$resets}
reset_cycles: 1
fine_cells: both
report_json: report.json
log_file: eqcheck.log
trace_vcd: difference.vcd
threads: ${EQUIV_THREADS:-2}
budget_wall_s: ${EQUIV_WALL:-900}
$several
EOT

(cd "$out" && eqcheck --config job.yaml) > "$out/eqcheck.out" 2>&1
rc=$?
verdict=$(sed -n 's/.*Verdict: //p' "$out/eqcheck.out" | head -1)
case $rc in
  0) echo "proved from reset: $verdict"; exit 0 ;;
  1) echo "differs from reset: $verdict"; exit 1 ;;
  *) echo "no answer (exit $rc): $verdict"; exit 2 ;;
esac
