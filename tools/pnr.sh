#!/usr/bin/env bash
# =============================================================================
# pnr.sh : synthesis and layout of one build to GDS
# =============================================================================
# usage: pnr.sh BUILD OUTDIR [-D DEFINE ..]
set -u
build=$1; out=$(realpath -m "$2")/$build; shift 2
defines=()
while [ $# -gt 0 ]; do
  [ "$1" = "-D" ] && [ $# -ge 2 ] || { echo "pnr: usage: pnr.sh BUILD OUTDIR [-D DEFINE ..]"; exit 1; }
  defines+=("$2"); shift 2
done
: "${FLOW_HOME:?FLOW_HOME must name the flow scripts folder}"
cores=${NUM_CORES:-$(nproc)}
router=$(command -v laypnr) || { echo "pnr $build: laypnr not found"; exit 1; }
[ -x /usr/bin/time ] || { echo "pnr $build: /usr/bin/time not found, the peak memory can't be measured"; exit 1; }
rm -rf "$out"
mkdir -p "$out"

# Peak resident memory of the largest process of a step, in MB
peak() {
  awk '/^[0-9]+$/ { printf "%d", $1 / 1024 }' "$1"
}

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# The same script as make synth. Its estimate of the layout is not a gate
# here, since the layout is timed in full below.
start=$(date +%s)
TMPDIR=/tmp /usr/bin/time -f %M -o "$out/synth.peak" \
  gatesyn tools/synth_build.tcl "$build" "$out" "${defines[@]}" > "$out/synth.report" 2> "$out/synth.log" \
  || { tail -20 "$out/synth.log"; echo "pnr $build: synthesis failed, see $out/synth.log"; exit 1; }
[ -s "$out/$build.v" ] || { echo "pnr $build: no netlist in $out"; exit 1; }
synthesized=$(date +%s)

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
/usr/bin/time -f %M -o "$out/layout.peak" \
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" FLOW_VARIANT="$build" \
  WORK_HOME="$out" SYNTH_NETLIST_FILES="$out/$build.v" OPENROAD_EXE="$router" \
  NUM_CORES="$cores" > "$out/flow.log" 2>&1
status=$?
finished=$(date +%s)
{
  echo "synthesis_seconds $((synthesized - start))"
  echo "layout_seconds $((finished - synthesized))"
  echo "cores $cores"
  echo "synthesis_peak_mb $(peak "$out/synth.peak")"
  echo "layout_peak_mb $(peak "$out/layout.peak")"
} > "$out/run.rpt"
if [ $status -ne 0 ]; then
  tail -30 "$out/flow.log"
  echo "pnr $build: the layout flow failed, see $out/flow.log"
  exit 1
fi
echo "pnr $build: GDS written, figures by syn/layout_summary.sh"
