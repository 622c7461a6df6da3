#!/usr/bin/env bash
# =============================================================================
# cost_ratio.sh : pruned against full record cost totals over the clips
# =============================================================================
# usage: cost_ratio.sh OUTDIR CLIPDIR JOBS
# Runs every line of dv/tests/ratio.list and sums the COST_TOTAL lines that
# the scoreboard prints from the records it compared. A run that fails or
# prints no total fails the measurement.
set -u
out=$1
clips=$(realpath -m "$2")
jobs=${3:-1}
limit=${RATIO_LIMIT:-1.03}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
mkdir -p "$out"
out=$(realpath "$out")
rm -f "$out"/*.log "$out/results.txt"

: "${SIM:?simulator command not set (include tools/tools.mk)}"
: "${SIM_TOP_OPT:?}" "${SIM_SEED_OPT:?}"

run_one() {
  read -r name seed rest <<<"$1"
  tag=$(sed -E 's/.*POLICY=([01]).*CLIP=([^ .]+).*/policy\1_\2/' <<<"$rest")
  log=$OUT/$tag.log
  # shellcheck disable=SC2086
  timeout 1200 $SIM $SIM_ARGS -f dv/tb/tb.f $SIM_TOP_OPT tb $SIM_SEED_OPT "$seed" \
    +TEST="$name" +CLIPDIR="$CLIPS" $rest >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -qE '^[1-9][0-9]* passed, 0 failed' "$log" &&
    [ "$(grep -c '^COST_TOTAL' "$log")" -eq 1 ]; then
    echo "PASS $tag"
  else
    echo "FAIL $tag (exit $rc) log: $log"
  fi
}
export -f run_one
export OUT=$out CLIPS=$clips

grep -v '^\s*#' dv/tests/ratio.list | awk 'NF' >"$out/runs.txt"
xargs -a "$out/runs.txt" -d '\n' -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} | tee "$out/results.txt"

runs=$(wc -l <"$out/runs.txt")
failed=$(grep -c '^FAIL' "$out/results.txt")
cat "$out"/policy*.log | awk -v runs="$runs" -v failed="$failed" -v limit="$limit" '
  /^COST_TOTAL/ {
    for (i = 2; i <= NF; i++) { split($i, kv, "="); f[kv[1]] = kv[2] }
    p = f["policy"]; mbs[p] += f["mbs"]; cost[p] += f["cost"]
    evals[p] += f["rd_evals"]; model[p] += f["model_cost"]; totals++
  }
  END {
    printf "%-8s %8s %16s %16s %14s\n", "policy", "MBs", "record cost", "model cost", "RD evals/MB"
    for (p in mbs)
      printf "%-8s %8d %16d %16d %14.1f\n", p, mbs[p], cost[p], model[p], evals[p] / mbs[p]
    if (failed > 0 || totals != runs || cost["full"] == 0 || mbs["pruned"] == 0) {
      printf "cost ratio not measured: %d of %d runs failed, %d totals printed\n", failed, runs, totals
      exit 1
    }
    ratio = cost["pruned"] / cost["full"]
    printf "pruned/full record cost ratio %.4f (limit %.2f)\n", ratio, limit
    exit (ratio <= limit) ? 0 : 1
  }'
