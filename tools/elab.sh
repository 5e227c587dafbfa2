#!/usr/bin/env bash
# =============================================================================
# elab.sh : design read that refuses values left to synthesis
# =============================================================================
# usage: elab.sh GATESYN_LINT_COMMAND ..
# The lint run passes two kinds of text with a warning only, although its
# netlist can then disagree with simulation: a read that can pass the end of an
# array (SV-276) and a function or task that reads a module signal instead of
# an argument (SV-222). Either one fails the check.
set -u
log=$(mktemp)
trap 'rm -f "$log"' EXIT

"$@" > "$log" 2>&1
rc=$?
cat "$log"
[ $rc -eq 0 ] || exit $rc

found=$(grep -cE '\[SV-(276|222)\]' "$log")
if [ "$found" -ne 0 ]; then
  echo "elab: $found read past an array end or subroutine read of a module signal (SV-276, SV-222)"
  exit 1
fi
