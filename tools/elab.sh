#!/usr/bin/env bash
# =============================================================================
# elab.sh : structural check that also refuses reads past an array end
# =============================================================================
# gatesyn lint only warns of an index that can pass the end of its array
# (SV-276, or SV-250 for a constant one), where simulation gives x and the
# netlist any value. Such a warning fails the check here.
set -uo pipefail

log=$(mktemp)
gatesyn lint "$@" 2>&1 | tee "$log"
status=${PIPESTATUS[0]}

if grep -E '^Warning: \[SV-(250|276)\]' "$log" >/dev/null; then
  echo "elab: an array read can pass its end (SV-250, SV-276)" >&2
  [ "$status" -eq 0 ] && status=1
fi
rm -f "$log"
exit "$status"
