#!/usr/bin/env bash
# =============================================================================
# synth_equiv.sh : netlist, stages and clock table of one build
# =============================================================================
# usage: synth_equiv.sh BUILD OUTDIR [-D DEFINE ..]
# EQUIV_WHOLE=1 adds the reference of the whole block.
set -u
build=$1; out=$2; shift 2
options=()
while [ $# -gt 0 ]; do
  [ "$1" = "-D" ] && [ $# -ge 2 ] || { echo "synth_equiv: usage: synth_equiv.sh BUILD OUTDIR [-D DEFINE ..]"; exit 1; }
  options+=(-D "$2"); shift 2
done
: "${FLOW_HOME:?FLOW_HOME must name the flow scripts folder}"
mkdir -p "$out"
export TMPDIR=/tmp

# Netlist with its stages, the same netlist that make synth writes. A missed
# clock is no reason to stop the proofs, a failed synthesis is.
rm -rf "$out/$build.stages" "$out/$build.v"
SYNTH_STAGES=$out/$build.stages tools/synth.sh "$build" "$out" "${options[@]}"
[ $? -ne 2 ] && [ -s "$out/$build.v" ] || { echo "synth_equiv $build: no netlist"; exit 1; }
[ -d "$out/$build.stages" ] || { echo "synth_equiv $build: no stages"; exit 1; }
[ "${EQUIV_WHOLE:-}" = "1" ] || exit 0

# Reference of the whole RTL, with the same libraries and the macros as cells
. "$(dirname "$0")/ref_libs.sh"
gatesyn ref --top ppr_hstap "${libs[@]}" "${options[@]}" -o "$out/$build.ref.v" \
  --findings "$out/$build.ref.findings" -f rtl/ppr_rtl.f > "$out/$build.ref.log" 2>&1 \
  || { tail -20 "$out/$build.ref.log"; echo "synth_equiv $build: reference failed, see $out/$build.ref.log"; exit 1; }

# Findings of unknown values that the proof must know of
grep -E '^(x|z|undriven|full_case|parallel_case|latch|timing) ' "$out/$build.ref.findings" | sed "s/^/synth_equiv $build: reference finding: /"
