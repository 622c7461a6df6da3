#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run unit and top-level tests, summarize
# =============================================================================
# usage: run_tests.sh OUTDIR CLIPDIR JOBS [TEST_FILTER]
# Unit tests come from dv/unit/units.list (filelist top seed [plusargs]), top-level
# tests from dv/tests/regress.list (test seed [plusargs]), and the Verilator subset
# from dv/tests/regress_vl.list. Tests named in dv/tests/known_fail.list still run;
# their failures are reported but do not fail the run.
set -u
out=$1
clips=$(realpath -m "$2")
jobs=${3:-1}
filter=${4:-}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
mkdir -p "$out"
out=$(realpath "$out")

: "${SIM:?simulator command not set (include tools/tools.mk)}"
: "${SIM_TOP_OPT:?}" "${SIM_SEED_OPT:?}"

known=$(grep -v '^\s*#' dv/tests/known_fail.list 2>/dev/null | awk 'NF{print $1}' | sort -u)

# one job line: kind|name|filelist|top|seed|plusargs
jobs_file=$out/jobs.txt
: >"$jobs_file"
if [ -z "$filter" ] && [ -f dv/unit/units.list ]; then
  grep -v '^\s*#' dv/unit/units.list | awk 'NF' | while read -r fl top seed rest; do
    echo "unit|${top}_s${seed}|$fl|$top|$seed|$rest" >>"$jobs_file"
  done
fi
if [ -f dv/tests/regress.list ]; then
  grep -v '^\s*#' dv/tests/regress.list | awk 'NF' | while read -r name seed rest; do
    if [ -n "$filter" ] && [ "$name" != "$filter" ]; then continue; fi
    echo "top|${name}_s${seed}|dv/tb/tb.f|tb|$seed|+TEST=$name +CLIPDIR=$clips $rest" >>"$jobs_file"
  done
fi
if [ ! -s "$jobs_file" ]; then
  echo "no test to run"
  echo "0 passed, 1 failed"
  exit 1
fi

run_one() {
  IFS='|' read -r kind name fl top seed plus <<<"$1"
  log=$OUT/$name.log
  extra=""
  case "$plus" in
    *+RANDINIT*) extra=${SIM_RANDINIT//@SEED@/$seed} ;;
  esac
  # shellcheck disable=SC2086
  timeout 1200 $SIM $SIM_ARGS -f "$fl" $SIM_TOP_OPT "$top" $SIM_SEED_OPT "$seed" $extra $plus \
    >"$log" 2>&1
  rc=$?
  line=$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  p=$(sed -E 's/^([A-Za-z_]+: )?([0-9]+) passed, ([0-9]+) failed.*/\2/' <<<"$line")
  f=$(sed -E 's/^([A-Za-z_]+: )?([0-9]+) passed, ([0-9]+) failed.*/\3/' <<<"$line")
  if [ $rc -eq 0 ] && [ -n "$line" ] && [ "${f:-1}" -eq 0 ] && [ "${p:-0}" -gt 0 ]; then
    echo "PASS $name"
  else
    echo "FAIL $name (exit $rc, '${line:-no summary line}') log: $log"
  fi
}
export -f run_one
export OUT=$out

xargs -a "$jobs_file" -d '\n' -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} | tee "$out/results.txt"

# Verilator builds and runs the same testbench, with the coverage build that
# make coverage shares (VL_DIR, set by dv/coverage/coverage.mk)
if [ -z "$filter" ] && [ -f dv/tests/regress_vl.list ]; then
  vdir=${VL_DIR:-$out/vl}
  if bash dv/scripts/vl_build.sh "$vdir/obj" "$jobs" >"$out/vl_build.txt" 2>&1; then
    cat "$out/vl_build.txt"
    bash dv/scripts/vl_runs.sh "$vdir/obj" "$vdir/runs" "$clips" "$jobs" dv/tests/regress_vl.list |
      sed -E 's/^(PASS|FAIL) /\1 vl_/' | tee -a "$out/results.txt"
  else
    cat "$out/vl_build.txt"
    echo "FAIL vl_build log: $vdir/obj/build.log" | tee -a "$out/results.txt"
  fi
fi

pass=0
fail=0
kfail=0
while read -r status name _; do
  base=${name#vl_}
  base=${base%_s*}
  if [ "$status" = PASS ]; then
    pass=$((pass + 1))
  elif grep -qx "$base" <<<"$known"; then
    kfail=$((kfail + 1))
    echo "known issue: $name"
  else
    fail=$((fail + 1))
  fi
done <"$out/results.txt"
echo "known failures: $kfail"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
