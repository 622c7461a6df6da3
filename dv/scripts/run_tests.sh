#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run unit and top-level tests, summarize
# =============================================================================
# usage: run_tests.sh OUTDIR CLIPDIR JOBS [TEST_FILTER]
# Unit tests come from dv/unit/units.list (filelist top seed [plusargs]), top-level
# tests from dv/tests/regress.list (test seed [plusargs]), the joined engine and
# coder from dv/cabac/tests/join.list (test seed [plusargs]), and the Verilator
# subset from dv/tests/regress_vl.list. Tests named in dv/tests/known_fail.list still run;
# their failures are reported but do not fail the run. UNITS_LIST, REGRESS_LIST, TB_F,
# TB_TOP, JOIN_LIST and VL_LIST name other lists and testbench (the coder's, say), and
# NAME_PREFIX goes before their test names in the results and known_fail.list.
# A run with +TARGETS must also print "target: N passed, M failed", which becomes
# a second result, NAME_target_sSEED; the run's own result comes from its main
# summary line alone.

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

units_list=${UNITS_LIST:-dv/unit/units.list}
regress_list=${REGRESS_LIST:-dv/tests/regress.list}
tb_f=${TB_F:-dv/tb/tb.f}
tb_top=${TB_TOP:-tb}
join_list=${JOIN_LIST:-dv/cabac/tests/join.list}
vl_list=${VL_LIST:-dv/tests/regress_vl.list}
prefix=${NAME_PREFIX:-}

known=$(grep -v '^\s*#' dv/tests/known_fail.list 2>/dev/null | awk 'NF{print $1}' | sort -u)

# one job line: kind|name|filelist|top|seed|plusargs
jobs_file=$out/jobs.txt
: >"$jobs_file"
if [ -z "$filter" ] && [ -f "$units_list" ]; then
  grep -v '^\s*#' "$units_list" | awk 'NF' | while read -r fl top seed rest; do
    echo "unit|${top}_s${seed}|$fl|$top|$seed|$rest" >>"$jobs_file"
  done
fi
if [ -f "$regress_list" ]; then
  grep -v '^\s*#' "$regress_list" | awk 'NF' | while read -r name seed rest; do
    if [ -n "$filter" ] && [ "$name" != "$filter" ]; then continue; fi
    echo "top|${prefix}${name}_s${seed}|$tb_f|$tb_top|$seed|+TEST=$name +CLIPDIR=$clips +RUNDIR=$out/${prefix}${name}_s${seed} $rest" >>"$jobs_file"
  done
fi
# engine and coder joined by the record stream (test seed [plusargs])
if [ -f "$join_list" ]; then
  grep -v '^\s*#' "$join_list" | awk 'NF' | while read -r name seed rest; do
    if [ -n "$filter" ] && [ "$name" != "$filter" ]; then continue; fi
    echo "top|${name}_s${seed}|dv/cabac/join/tb_join.f|tb_join|$seed|+CLIPDIR=$clips +RUNDIR=$out/${name}_s${seed} $rest" >>"$jobs_file"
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
  line=$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | grep -v '^target: ' | tail -1)
  p=$(sed -E 's/^([A-Za-z_]+: )?([0-9]+) passed, ([0-9]+) failed.*/\2/' <<<"$line")
  f=$(sed -E 's/^([A-Za-z_]+: )?([0-9]+) passed, ([0-9]+) failed.*/\3/' <<<"$line")

  # Cycle targets go to a result of their own. A missing or garbled target
  # line fails the run as well.
  target=""
  missing=""
  if [[ " $plus " =~ [[:space:]]\+TARGETS[[:space:]] ]] || grep -q '^target: ' "$log"; then
    tname=${name%_s"$seed"}_target_s$seed
    tline=$(grep '^target: ' "$log" | tail -1)
    if [[ $tline =~ ^target:\ ([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
      if [ "${BASH_REMATCH[2]}" -eq 0 ] && [ "${BASH_REMATCH[1]}" -gt 0 ]; then
        target="PASS $tname"
      else
        target="FAIL $tname ('$tline') log: $log"
      fi
    else
      missing="no parsable target line"
      target="FAIL $tname ($missing) log: $log"
    fi
  fi

  if [ $rc -eq 0 ] && [ -n "$line" ] && [ "${f:-1}" -eq 0 ] && [ "${p:-0}" -gt 0 ] &&
    [ -z "$missing" ]; then
    echo "PASS $name"
  else
    echo "FAIL $name (exit $rc, '${line:-no summary line}'${missing:+, $missing}) log: $log"
  fi
  [ -z "$target" ] || echo "$target"
}
export -f run_one
export OUT=$out

xargs -a "$jobs_file" -d '\n' -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} | tee "$out/results.txt"

# Verilator builds and runs the same testbench. The engine's build is the one
# that make coverage shares (VL_DIR, set by dv/coverage/coverage.mk).
if [ -z "$filter" ] && [ -f "$vl_list" ] && [ "$tb_f" = dv/tb/tb.f ]; then
  vdir=${VL_DIR:-$out/vl}
  if bash dv/scripts/vl_build.sh "$vdir/obj" "$jobs" >"$out/vl_build.txt" 2>&1; then
    cat "$out/vl_build.txt"
    bash dv/scripts/vl_runs.sh "$vdir/obj" "$vdir/runs" "$clips" "$jobs" "$vl_list" |
      sed -E "s/^(PASS|FAIL) /\1 vl_${prefix}/" | tee -a "$out/results.txt"
  else
    cat "$out/vl_build.txt"
    echo "FAIL vl_${prefix}build log: $vdir/obj/build.log" | tee -a "$out/results.txt"
  fi
elif [ -z "$filter" ] && [ -f "$vl_list" ]; then
  vdir=$out/vl
  mkdir -p "$vdir"
  if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$jobs" \
      -f "$tb_f" --top-module "$tb_top" -Mdir "$vdir" -o tb >"$vdir/build.log" 2>&1; then
    grep -v '^\s*#' "$vl_list" | awk 'NF' | while read -r name seed rest; do
      log=$vdir/${name}_s$seed.log
      # shellcheck disable=SC2086
      timeout 1200 "$vdir/tb" +verilator+seed+"$seed" +TEST="$name" +CLIPDIR="$clips" \
        +RUNDIR="$vdir/${name}_s$seed" $rest \
        >"$log" 2>&1
      rc=$?
      if [ $rc -eq 0 ] && grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' "$log" |
        grep -v '^target: ' | tail -1 | grep -qE '^([A-Za-z_]+: )?[1-9][0-9]* passed, 0 failed'; then
        echo "PASS vl_${prefix}${name}_s$seed"
      else
        echo "FAIL vl_${prefix}${name}_s$seed (exit $rc) log: $log"
      fi
    done | tee -a "$out/results.txt"
  else
    echo "FAIL vl_${prefix}build log: $vdir/build.log" | tee -a "$out/results.txt"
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
