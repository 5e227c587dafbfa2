#!/usr/bin/env bash
# =============================================================================
# equiv_top.sh : eqcheck of the top level with the units as boxes
# =============================================================================
# usage: equiv_top.sh BUILD NETLIST OUTDIR [-D DEFINE ..]
# The logic of ppr_hstap outside its units is proved against the top RTL, the
# units of tools/units.txt being black boxes matched at their pins in both.
set -u
build=$1; netlist=$2; out=$3; shift 3
options=()
while [ $# -gt 0 ]; do
  [ "$1" = "-D" ] && [ $# -ge 2 ] || { echo "equiv_top: usage: equiv_top.sh BUILD NETLIST OUTDIR [-D DEFINE ..]"; exit 1; }
  options+=(-D "$2"); shift 2
done
: "${FLOW_HOME:?FLOW_HOME must name the flow scripts folder}"
export TMPDIR=/tmp
top=ppr_hstap
name=${build}_top
[ -s "$netlist" ] || { echo "$name: no answer, missing $netlist"; exit 2; }
units=$(cat tools/units.txt)
rm -rf "$out"
mkdir -p "$out"

# -----------------------------------------------------------------------------
# Top RTL without the parameters of its units
# -----------------------------------------------------------------------------
# gatesyn refuses a black box that is given a type parameter (SV-037). Every
# unit takes the parameters of the top as its defaults, so the copy of the top
# drops them, after checking that each value given is the unit's default.
top_file=rtl/top/ppr_hstap.sv
grep -qx "$top_file" rtl/ppr_rtl.f || { echo "$name: no answer, $top_file is not in rtl/ppr_rtl.f"; exit 2; }
awk -v units="$units" '
  BEGIN { n = split(units, list); for (i = 1; i <= n; i++) unit[list[i]] = 1 }
  skip && /^ *\) *u_[A-Za-z0-9_]+ *\($/ {
    instance = $0; sub(/^ *\) */, "", instance)
    print indent module " " instance
    skip = 0; next
  }
  skip {
    line = $0; gsub(/[ ,]/, "", line)
    print module, line > "/dev/stderr"
    next
  }
  ($1 in unit) && $2 == "#(" { skip = 1; module = $1; indent = $0; sub(/[^ ].*$/, "", indent); next }
  { print }' "$top_file" > "$out/ppr_hstap_boxes.sv" 2> "$out/dropped.txt"

default_of() {
  # The default of parameter $2 in the header of module $1
  local file
  file=$(grep -l -E "^module $1\b" rtl/*/*.sv | head -1)
  awk -v module="$1" -v parameter="$2" '
    $1 == "module" && $2 == module { inside = 1 }
    inside && $0 ~ ("parameter .*[^A-Za-z0-9_]" parameter " *=") {
      value = $0; sub(/^.*= */, "", value); sub(/ *,? *$/, "", value); print value; exit
    }
    inside && /\) *\(/ { exit }' "$file"
}
top_cfg=$(default_of ppr_hstap CFG)
bad=0
while read -r module setting; do
  [ -n "$module" ] || continue
  parameter=${setting#.}; parameter=${parameter%%(*}
  value=${setting#*(}; value=${value%)}
  [ "$value" = "CFG" ] && value=$top_cfg
  default=$(default_of "$module" "$parameter")
  if [ "$value" != "$default" ]; then
    echo "$name: no answer, $module gets $parameter = $value where its default is ${default:-missing}"; bad=1
  fi
done < "$out/dropped.txt"
[ $bad -eq 0 ] || exit 2
sed "s|^$top_file\$|$out/ppr_hstap_boxes.sv|" rtl/ppr_rtl.f > "$out/rtl.f"

# -----------------------------------------------------------------------------
# Reference with the units as boxes
# -----------------------------------------------------------------------------
. "$(dirname "$0")/ref_libs.sh"
boxes=()
for unit in $units; do
  boxes+=(--blackbox "$unit")
done
if ! gatesyn ref --top "$top" "${libs[@]}" "${boxes[@]}" "${options[@]}" -o "$out/$top.ref.v" \
    --findings "$out/ref.findings" -f "$out/rtl.f" > "$out/ref.log" 2>&1; then
  echo "$name: no answer, reference failed (see $out/ref.log)"; exit 2
fi
grep -E '^(x|z|undriven|full_case|parallel_case|latch) ' "$out/ref.findings" | sed "s/^/  reference finding: /"

# -----------------------------------------------------------------------------
# Top module of the netlist alone
# -----------------------------------------------------------------------------
# A variant of a unit (m$1, m__hash) is proved against the unit by
# equiv_units.sh, so here it stands for the unit's box.
awk -v top="$top" -v units="$units" '
  BEGIN { n = split(units, list); for (i = 1; i <= n; i++) unit[list[i]] = 1 }
  $1 == "module" { name = $2; sub(/\(.*$/, "", name); inside = (name == top) }
  inside {
    base = $1; sub(/\$.*$/, "", base); sub(/__[0-9a-f]+$/, "", base)
    if (NF >= 2 && (base in unit)) { $1 = base; print "  " $0 } else print
  }
  inside && $1 == "endmodule" { exit }' "$netlist" > "$out/$top.gate.v"
for unit in $units; do
  grep -q "^  $unit " "$out/$top.gate.v" || { echo "$name: no answer, $top of $netlist has no instance of $unit"; exit 2; }
done

tools/equiv_netlist.sh "$name" "$out/$top.ref.v" "$out/$top.gate.v" "$top" "$out/proof"
