#!/usr/bin/env bash
# =============================================================================
# vl_runs.sh : top-level runs of the Verilator build, with coverage data
# =============================================================================
# usage: vl_runs.sh OBJDIR RUNDIR CLIPDIR JOBS LIST...
# Prints PASS or FAIL and the run name for every line of the lists. A run
# passes on exit 0 with a closing "N passed, 0 failed" line and N above zero.
# A passing run of the same build (same stamp) and options, with its coverage
# data, is not run again, so make coverage takes the runs that make test has made.
set -u
obj=$(realpath "$1")
runs=$2
clips=$(realpath -m "$3")
jobs=${4:-2}
shift 4
mkdir -p "$runs"
runs=$(realpath "$runs")
stamp=$(cat "$obj/stamp" 2>/dev/null) || { echo "FAIL vl_build no stamp in $obj"; exit 1; }

one() {
  set -- $1
  test=$1
  seed=$2
  shift 2
  name=${test}_s$seed
  log=$RUNS/$name.log
  key="$STAMP $*"
  if [ "$(cat "$RUNS/$name.stamp" 2>/dev/null)" = "$key" ] && [ -s "$RUNS/$name.dat" ] &&
    grep -E "^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed" "$log" 2>/dev/null | grep -v '^target: ' |
    tail -1 | grep -qE "^([A-Za-z_]+: )?[1-9][0-9]* passed, 0 failed"; then
    echo "PASS $name (reused)"
    return
  fi
  rm -f "$RUNS/$name.stamp" "$RUNS/$name.dat"
  case "$*" in *+RANDINIT*) set -- "$@" +verilator+rand+reset+2 ;; esac
  timeout 1200 "$OBJ/tb" +verilator+seed+"$seed" +verilator+coverage+file+"$RUNS/$name.dat" \
    +TEST="$test" +CLIPDIR="$CLIPS" "$@" >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -E "^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed" "$log" |
    grep -v '^target: ' | tail -1 | grep -qE "^([A-Za-z_]+: )?[1-9][0-9]* passed, 0 failed"; then
    echo "$key" >"$RUNS/$name.stamp"
    echo "PASS $name"
  else
    echo "FAIL $name exit $rc log $log"
  fi
}
export -f one
export OBJ=$obj RUNS=$runs CLIPS=$clips STAMP=$stamp

grep -hv '^\s*#' "$@" | awk 'NF' | xargs -P "$jobs" -I{} bash -c 'one "$@"' _ {}
