#!/usr/bin/env bash
# =============================================================================
# synth.sh : synthesis of one build at the slow corner
# =============================================================================
# usage: synth.sh BUILD OUTDIR [defines]
set -u
build=$1; out=$2; shift 2
lib=${FLOW_HOME:?FLOW_HOME must name the flow scripts folder}/platforms/asap7/lib/NLDM
mkdir -p "$out"
log=$out/$build.log
gatesyn --top ppr_hstap \
  --lib "$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" \
  --lib "$lib/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz" \
  --lib "$lib/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz" \
  --lib "$lib/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz" \
  --lib "$lib/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz" \
  --lib "$lib/fakeram7_256x256.lib" \
  --lib "$lib/fakeregfile_64x64.lib" \
  --lib "$lib/fakeregfile_128x64.lib" \
  --sdc syn/ppr_hstap.sdc --threads 4 --same-polarity \
  --blackbox ppr_clock_gate \
  --stat "$out/$build.cells" -o "$out/$build.v" "$@" -f rtl/ppr_rtl.f > "$log" 2>&1 || { tail -20 "$log"; exit 1; }

# Summary line from the timing estimate
summary=$(grep 'FLOW-040' "$log") || { echo "synth: no timing estimate in $log"; exit 1; }
cells=$(echo "$summary" | sed -n 's/.*] \([0-9]*\) cells, \([0-9]*\) of them registers.*/\1 \2/p')
slack=$(echo "$summary" | sed -n 's/.*met with \(-\?[0-9]*\) ps to spare.*/\1/p')
missed=$(echo "$summary" | sed -n 's/.*missed by \([0-9]*\) ps.*/\1/p')
[ -n "$cells" ] || { echo "synth: unparsed line: $summary"; exit 1; }
set -- $cells
if [ -n "$slack" ]; then
  echo "synth $build: $1 cells, $2 registers, 2560 ps clock met with $slack ps of slack (slow corner, layout estimate)"
elif [ -n "$missed" ]; then
  echo "synth $build: $1 cells, $2 registers, 2560 ps clock missed by $missed ps (slow corner, layout estimate)"
  exit 1
else
  echo "synth: unparsed line: $summary"; exit 1
fi
