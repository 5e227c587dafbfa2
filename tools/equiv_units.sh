#!/usr/bin/env bash
# =============================================================================
# equiv_units.sh : eqcheck of one build unit by unit
# =============================================================================
# usage: equiv_units.sh BUILD OUTDIR [-D DEFINE ..] [-- UNIT ..]
# Each unit is synthesized as a top of its own, with the parameters that the
# top level gives it, which are its defaults, and proved against its RTL.
set -u
build=$1; out=$2; shift 2
options=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  [ "$1" = "-D" ] && [ $# -ge 2 ] || { echo "equiv_units: usage: equiv_units.sh BUILD OUTDIR [-D DEFINE ..] [-- UNIT ..]"; exit 1; }
  options+=(-D "$2"); shift 2
done
[ "${1:-}" = "--" ] && shift
: "${FLOW_HOME:?FLOW_HOME must name the flow scripts folder}"
export TMPDIR=/tmp

# Units below the top level, largest last
units="ppr_reset_sync ppr_pulse_queue ppr_resp_mux ppr_resp_buffer ppr_status ppr_regs ppr_tap
  ppr_bridge ppr_framer ppr_forward ppr_tx ppr_lane_rx ppr_rx_buffer ppr_cmd ppr_scan_collect
  ppr_deskew ppr_scan_dist"
units=${*:-$units}

# Units proved from their core reset. The command unit's state machines are
# recoded by synthesis, and a code outside the RTL's can only be ruled out
# from reset.
reset_units="ppr_cmd"

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for lib in asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz fakeram7_256x256.lib fakeregfile_64x64.lib \
  fakeregfile_128x64.lib; do
  libs+=(--lib "$lib_dir/$lib")
done

# -----------------------------------------------------------------------------
# One proof per unit
# -----------------------------------------------------------------------------
# Without the constraints of the block, which name its ports, every clock of a
# unit is timed at the core clock period.
status=0
for unit in $units; do
  name=${build}_${unit#ppr_}
  dir=$out/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  started=$(date +%s)
  if ! gatesyn --top "$unit" "${libs[@]}" "${options[@]}" --period 2560 --same-polarity --threads 2 \
      --stages "$dir/stages" -o "$dir/$unit.v" --stat "$dir/$unit.cells" -f rtl/ppr_rtl.f \
      > "$dir/synth.log" 2>&1; then
    echo "$name: no answer, synthesis failed (see $dir/synth.log)"; status=1; continue
  fi
  if ! gatesyn ref --top "$unit" "${libs[@]}" "${options[@]}" -o "$dir/$unit.ref.v" \
      --findings "$dir/ref.findings" -f rtl/ppr_rtl.f > "$dir/ref.log" 2>&1; then
    echo "$name: no answer, reference failed (see $dir/ref.log)"; status=1; continue
  fi
  cells=$(sed -n 's/^Note: \[FLOW-040\] \([0-9]*\) cells.*/\1/p' "$dir/synth.log")
  echo "$name: ${cells:-?} cells, synthesized in $(( $(date +%s) - started )) s"
  grep -E '^(x|z|undriven|full_case|parallel_case|latch) ' "$dir/ref.findings" | sed "s/^/  reference finding: /"
  reset=""
  case " $reset_units " in *" $unit "*) reset=core_rst_n ;; esac
  EQUIV_RESET=$reset tools/equiv_netlist.sh "$name" "$dir/$unit.ref.v" "$dir/$unit.v" "$unit" "$dir/proof" "$dir/stages" \
    || status=1
done
exit $status
