#!/usr/bin/env bash
# =============================================================================
# cost_ratio_model.sh : pruned against full model cost over the clips
# =============================================================================
# usage: cost_ratio_model.sh OUTDIR CLIPDIR JOBS [PLUSARGS]
# Runs the model alone once per clip of dv/tests/ratio.list, in both policies,
# with the recommended thresholds and any +T_* options in PLUSARGS.
set -u
out=$1
clips=$(realpath -m "$2")
jobs=${3:-1}
plusargs=${4:-}
limit=${RATIO_LIMIT:-1.03}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
mkdir -p "$out"
out=$(realpath "$out")
rm -f "$out"/*.log "$out/results.txt"

: "${SIM:?simulator command not set (include tools/tools.mk)}"
: "${SIM_TOP_OPT:?}" "${SIM_SEED_OPT:?}"

run_one() {
  tag=$(sed -E 's/.*CLIP=([^ .]+).*/\1/' <<<"$1")
  log=$OUT/$tag.log
  # shellcheck disable=SC2086
  timeout 1200 $SIM $SIM_ARGS -f dv/model/tb_ratio_model.f $SIM_TOP_OPT tb_ratio_model \
    $SIM_SEED_OPT 1 +CLIPDIR="$CLIPS" $1 $PLUSARGS >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -qE '^[1-9][0-9]* passed, 0 failed' "$log" &&
    [ "$(grep -c '^MODEL_TOTAL' "$log")" -eq 2 ]; then
    echo "PASS $tag"
  else
    echo "FAIL $tag (exit $rc) log: $log"
  fi
}
export -f run_one
export OUT=$out CLIPS=$clips PLUSARGS=$plusargs

# one run per clip, both policies in it
grep -v '^\s*#' dv/tests/ratio.list | awk 'NF' |
  grep -oE '\+CLIP=[^ ]+ \+W=[0-9]+ \+H=[0-9]+' | sort -u >"$out/runs.txt"
xargs -a "$out/runs.txt" -d '\n' -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} | tee "$out/results.txt"

runs=$(wc -l <"$out/runs.txt")
failed=$(grep -c '^FAIL' "$out/results.txt")
cat "$out"/*.log | awk -v runs="$runs" -v failed="$failed" -v limit="$limit" '
  /^MODEL_TOTAL/ {
    for (i = 2; i <= NF; i++) { split($i, kv, "="); f[kv[1]] = kv[2] }
    p = f["policy"]; mbs[p] += f["mbs"]; cost[p] += f["cost"]; evals[p] += f["rd_evals"]
    if (p == "pruned") setting = sprintf("T_MAD %d, T_MADH %d, T_MADV %d, T_CLOSE %d, early %d, neighbor %d",
                                         f["mad"], f["madh"], f["madv"], f["close"], f["early"], f["neighbor"])
    totals++
  }
  END {
    printf "%-8s %8s %16s %14s\n", "policy", "MBs", "model cost", "RD evals/MB"
    for (p in mbs) printf "%-8s %8d %16d %14.1f\n", p, mbs[p], cost[p], evals[p] / mbs[p]
    if (failed > 0 || totals != 2 * runs || cost["full"] == 0 || mbs["pruned"] == 0) {
      printf "cost ratio not measured: %d of %d runs failed, %d totals printed\n", failed, runs, totals
      exit 1
    }
    printf "pruned policy: %s\n", setting
    printf "pruned/full model cost ratio %.4f (limit %.2f)\n", cost["pruned"] / cost["full"], limit
    exit (cost["pruned"] / cost["full"] <= limit) ? 0 : 1
  }'
