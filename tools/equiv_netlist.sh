#!/usr/bin/env bash
# =============================================================================
# equiv_netlist.sh : eqcheck of a netlist against its reference
# =============================================================================
# usage: equiv_netlist.sh NAME GOLD GATE TOP OUTDIR [HINTS]
# GOLD is a reference of gatesyn ref (with GOLD.boxes beside it) or a netlist.
# EQUIV_GATE_TOP names the top of GATE where it differs from TOP.
# EQUIV_RESET names inputs held low for EQUIV_RESET_CYCLES ticks (1) at the
# start, so that the claim holds from the end of that reset.
# Prints one line and exits 0 when proved, 1 on a difference, 2 otherwise.
set -u
name=$1; gold=$2; gate=$3; top=$4; out=$5; hints=${6:-}
gate_top=${EQUIV_GATE_TOP:-$top}
for file in "$gold" "$gate"; do
  [ -s "$file" ] || { echo "$name: no answer, missing $file"; exit 2; }
done
mkdir -p "$out/in"
out=$(realpath "$out")
rm -rf "$out/in"/* "$out"/report.json "$out"/eqcheck.log "$out"/difference.vcd

# -----------------------------------------------------------------------------
# Inputs one folder below the working folder
# -----------------------------------------------------------------------------
# eqcheck refuses a path through a link and an input in its working folder.
cp "$gold" "$out/in/gold.v"
cp "$gate" "$out/in/gate.v"
if [ -f "$gold.boxes" ]; then
  cp "$gold.boxes" "$out/in/gold.v.boxes"
  inputs="  - ['in/gold.v', 'in/gold.v.boxes']
  - ['in/gate.v', 'in/gold.v.boxes']"
  golden="coarse_cells: true
golden_x: free"
else
  inputs="  - ['in/gold.v']
  - ['in/gate.v']"
  golden=""
fi
reset_lines=""
if [ -n "${EQUIV_RESET:-}" ]; then
  map=""
  for reset in $EQUIV_RESET; do map="$map${map:+, }$reset: 0"; done
  reset_lines="reset: {$map}
reset_cycles: ${EQUIV_RESET_CYCLES:-1}"
fi
hint_line=""
if [ -n "$hints" ]; then
  [ -d "$hints" ] || { echo "$name: no answer, missing $hints"; exit 2; }
  cp -r "$hints" "$out/in/hints"
  hint_line="hints: ['in/hints']"
fi

# -----------------------------------------------------------------------------
# Libraries and clocks
# -----------------------------------------------------------------------------
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=""
for lib in asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz fakeram7_256x256.lib fakeregfile_64x64.lib \
  fakeregfile_128x64.lib; do
  libs="$libs${libs:+, }'$lib_dir/$lib'"
done

# Every bit of an input named *clk or tck is a clock
clocks=$(awk -v top="$top" '
  $1 == "module" { inside = ($2 == top || index($2, top "(") == 1) }
  inside && $1 == "input" {
    line = $0; gsub(/[;,]/, " ", line); n = split(line, word, " ")
    port = word[n]
    if (port !~ /(clk|^tck)$/) next
    if (word[2] ~ /^\[[0-9]+:[0-9]+\]$/) {
      split(substr(word[2], 2, length(word[2]) - 2), range, ":")
      for (bit = range[2]; bit <= range[1]; bit++) {
        printf "%s'\''%s[%d]'\''", sep, port, bit
        sep = ", "
      }
    } else {
      printf "%s'\''%s'\''", sep, port
      sep = ", "
    }
  }
  inside && $1 == "endmodule" { exit }' "$out/in/gold.v")
[ -n "$clocks" ] || { echo "$name: no answer, no clock among the inputs of $top"; exit 2; }

# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------
# Several clocks need control_rule off, so glitches on clocks and resets are
# not looked for. The clock gates are library cells in both designs.
cat > "$out/job.yaml" <<EOT
input_paths:
$inputs
verilog_design1_top: '$top'
verilog_design2_top: '$gate_top'
liberty_files: [$libs]
mode: replace
$golden
clock: [$clocks]
control_rule: off
$reset_lines
$hint_line
report_json: report.json
log_file: eqcheck.log
trace_vcd: difference.vcd
threads: ${EQUIV_THREADS:-4}
budget_wall_s: ${EQUIV_WALL:-3600}
budget_rss_gb: ${EQUIV_MEM:-10}
EOT

start=$(date +%s)
(cd "$out" && /usr/bin/time -v -o eqcheck.time eqcheck --config job.yaml) > "$out/eqcheck.out" 2>&1
rc=$?
spent=$(( $(date +%s) - start ))
peak=$(awk '/Maximum resident set size/ { printf "%.2f GB", $NF / 1048576 }' "$out/eqcheck.time")
verdict=$(sed -n 's/.*Verdict: //p' "$out/eqcheck.out" | head -1)
case $rc in
  0) echo "$name: proved in $spent s, peak ${peak:-unknown}: $verdict"; exit 0 ;;
  1) echo "$name: differs after $spent s: $verdict"; exit 1 ;;
  *) echo "$name: no answer (exit $rc) after $spent s, peak ${peak:-unknown}: ${verdict:-$(tail -1 "$out/eqcheck.out")}"; exit 2 ;;
esac
