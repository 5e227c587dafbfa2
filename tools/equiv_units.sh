#!/usr/bin/env bash
# =============================================================================
# equiv_units.sh : eqcheck of each unit module of a netlist
# =============================================================================
# usage: equiv_units.sh BUILD NETLIST OUTDIR [-D DEFINE ..] [-- UNIT ..]
# NETLIST keeps the units of tools/units.txt as modules. Every module that its
# top instantiates is proved against the RTL of its unit, a variant (m$1,
# m__hash) as well as the module of that name.
set -u
build=$1; netlist=$2; out=$3; shift 3
options=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  [ "$1" = "-D" ] && [ $# -ge 2 ] || { echo "equiv_units: usage: equiv_units.sh BUILD NETLIST OUTDIR [-D DEFINE ..] [-- UNIT ..]"; exit 1; }
  options+=(-D "$2"); shift 2
done
[ "${1:-}" = "--" ] && shift
: "${FLOW_HOME:?FLOW_HOME must name the flow scripts folder}"
export TMPDIR=/tmp
top=ppr_hstap
[ -s "$netlist" ] || { echo "${build}_units: no answer, missing $netlist"; exit 2; }
units=$(cat tools/units.txt)
wanted=${*:-$units}

# Units proved from their core reset. The command unit's state machines are
# recoded by synthesis, and a code outside the RTL's can only be ruled out
# from reset.
reset_units="ppr_cmd"

. "$(dirname "$0")/ref_libs.sh"

# -----------------------------------------------------------------------------
# Modules below the top
# -----------------------------------------------------------------------------
# Each module of the netlist that the top instantiates, once, with its unit
mkdir -p "$out"
defined=$(awk '$1 == "module" { name = $2; sub(/\(.*$/, "", name); print name }' "$netlist" | sort -u)
instances=$(awk -v top="$top" '
  $1 == "module" { name = $2; sub(/\(.*$/, "", name); inside = (name == top); next }
  inside && $1 == "endmodule" { exit }
  inside && NF >= 2 && $1 ~ /^[A-Za-z_][A-Za-z0-9_$]*$/ && $1 !~ /^(wire|input|output|inout|assign|reg)$/ { print $1 }' "$netlist" | sort -u)
modules=$(comm -12 <(printf '%s\n' $defined) <(printf '%s\n' $instances))
status=0
for module in $modules; do
  unit=${module%%\$*}
  unit=${unit%%__*}
  if ! printf '%s\n' $units | grep -qx "$unit"; then
    echo "${build}_units: no answer, $top instantiates $module, which is no unit"; status=2
  fi
done
for unit in $units; do
  if ! printf '%s\n' $modules | sed 's/\$.*//; s/__.*//' | grep -qx "$unit"; then
    echo "${build}_units: no answer, $unit is not a module below $top in $netlist"; status=2
  fi
done

# -----------------------------------------------------------------------------
# One proof per module
# -----------------------------------------------------------------------------
# The reference of a unit is written once a run and serves all its variants
declare -A made
for module in $modules; do
  unit=${module%%\$*}
  unit=${unit%%__*}
  printf '%s\n' $wanted | grep -qx "$unit" || continue
  dir=$out/${build}_${unit#ppr_}
  if [ -z "${made[$unit]:-}" ]; then
    made[$unit]=1
    rm -rf "$dir"
    mkdir -p "$dir"
    if ! gatesyn ref --top "$unit" "${libs[@]}" "${options[@]}" -o "$dir/$unit.ref.v" \
        --findings "$dir/ref.findings" -f rtl/ppr_rtl.f > "$dir/ref.log" 2>&1; then
      echo "${build}_${unit#ppr_}: no answer, reference failed (see $dir/ref.log)"; status=1; continue
    fi
    grep -E '^(x|z|undriven|full_case|parallel_case|latch) ' "$dir/ref.findings" | sed "s/^/  reference finding: /"
  fi

  # The module with the modules below it, apart from the rest of the netlist
  gate=$dir/${module//\$/_}.v
  awk -v root="$module" '
    FNR == 1 { pass++ }
    $1 == "module" { name = $2; sub(/\(.*$/, "", name); if (pass == 1) defined[name] = 1 }
    pass == 1 && name != "" && NF >= 2 && $1 ~ /^[A-Za-z_][A-Za-z0-9_$]*$/ && !(($1, name) in pair) {
      pair[$1, name] = 1; used[name] = used[name] " " $1
    }
    pass == 2 && FNR == 1 {
      keep[root] = 1; queue[1] = root; head = 1; tail = 1
      while (head <= tail) {
        n = split(used[queue[head++]], words, " ")
        for (i = 1; i <= n; i++)
          if ((words[i] in defined) && !(words[i] in keep)) { keep[words[i]] = 1; queue[++tail] = words[i] }
      }
    }
    pass == 2 && (name in keep) { print }
    $1 == "endmodule" { name = "" }' "$netlist" "$netlist" > "$gate"
  reset=""
  case " $reset_units " in *" $unit "*) reset=core_rst_n ;; esac
  EQUIV_GATE_TOP=$module EQUIV_RESET=$reset tools/equiv_netlist.sh "${build}_${module#ppr_}" "$dir/$unit.ref.v" \
    "$gate" "$unit" "$dir/proof_${module//\$/_}" || status=1
done
exit $status
