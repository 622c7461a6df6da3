#!/usr/bin/env bash
# =============================================================================
# cost_ratio.sh : pruned against full record cost totals over the clips
# =============================================================================
# usage: cost_ratio.sh OUTDIR CLIPDIR JOBS
# Runs every line of each list in RATIO_LISTS (the tuning clips of
# dv/tests/ratio.list and the held-out clips of dv/tests/ratio_holdout.list)
# and sums the COST_TOTAL lines that the scoreboard prints from the records it
# compared, per list. A run that fails or prints no total fails the
# measurement, and so does a list whose ratio is above the limit.
set -u
out=$1
clips=$(realpath -m "$2")
jobs=${3:-1}
limit=${RATIO_LIMIT:-1.03}
lists=${RATIO_LISTS:-dv/tests/ratio.list dv/tests/ratio_holdout.list}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
mkdir -p "$out"
out=$(realpath "$out")
rm -f "$out"/*.log "$out"/*.txt

: "${SIM:?simulator command not set (include tools/tools.mk)}"
: "${SIM_TOP_OPT:?}" "${SIM_SEED_OPT:?}"

run_one() {
  read -r set name seed rest <<<"$1"
  tag=$(sed -E 's/.*POLICY=([01]).*CLIP=([^ ]+)\.yuv.*/policy\1_\2/' <<<"$rest")
  log=$OUT/$set.$tag.log
  # shellcheck disable=SC2086
  timeout 1200 $SIM $SIM_ARGS -f dv/tb/tb.f $SIM_TOP_OPT tb $SIM_SEED_OPT "$seed" \
    +TEST="$name" +CLIPDIR="$CLIPS" $rest >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -qE '^[1-9][0-9]* passed, 0 failed' "$log" &&
    [ "$(grep -c '^COST_TOTAL' "$log")" -eq 1 ]; then
    echo "PASS $set.$tag"
  else
    echo "FAIL $set.$tag (exit $rc) log: $log"
  fi
}
export -f run_one
export OUT=$out CLIPS=$clips

: >"$out/runs.txt"
for list in $lists; do
  if [ ! -s "$list" ]; then
    echo "cost ratio not measured: no list $list"
    exit 1
  fi
  set=$(basename "$list" .list)
  grep -v '^\s*#' "$list" | awk -v set="$set" 'NF {print set, $0}' >>"$out/runs.txt"
done
xargs -a "$out/runs.txt" -d '\n' -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} | tee "$out/results.txt"

# one column per list, then the verdict
status=0
report=$out/report.txt
: >"$report"
for list in $lists; do
  set=$(basename "$list" .list)
  runs=$(grep -c "^$set " "$out/runs.txt")
  failed=$(grep -c "^FAIL $set\." "$out/results.txt")
  cat "$out"/"$set".policy*.log 2>/dev/null | awk -v set="$set" -v runs="$runs" \
    -v failed="$failed" -v limit="$limit" '
    /^COST_TOTAL/ {
      for (i = 2; i <= NF; i++) { split($i, kv, "="); f[kv[1]] = kv[2] }
      p = f["policy"]; mbs[p] += f["mbs"]; cost[p] += f["cost"]
      evals[p] += f["rd_evals"]; totals++
    }
    END {
      if (failed > 0 || totals != runs || cost["full"] == 0 || mbs["pruned"] == 0) {
        printf "%s: cost ratio not measured: %d of %d runs failed, %d totals printed\n", set, failed, runs, totals
        exit 1
      }
      ratio = cost["pruned"] / cost["full"]
      printf "%s %d %d %d %d %.1f %.1f %.4f %s\n", set, mbs["full"], mbs["pruned"], cost["full"],
        cost["pruned"], evals["full"] / mbs["full"], evals["pruned"] / mbs["pruned"], ratio,
        (ratio <= limit) ? "met" : "missed"
      exit (ratio <= limit) ? 0 : 2
    }' >>"$report" || status=1
done
awk -v limit="$limit" '
  NF == 9 {
    n++; name[n] = $1; mf[n] = $2; mp[n] = $3; cf[n] = $4; cp[n] = $5; ef[n] = $6; ep[n] = $7
    r[n] = $8; v[n] = $9
  }
  NF != 9 { print }
  END {
    if (n == 0) exit
    printf "%-26s", ""; for (i = 1; i <= n; i++) printf " %16s", name[i]; printf "\n"
    printf "%-26s", "MBs per policy"; for (i = 1; i <= n; i++) printf " %16d", mf[i]; printf "\n"
    printf "%-26s", "full record cost"; for (i = 1; i <= n; i++) printf " %16d", cf[i]; printf "\n"
    printf "%-26s", "pruned record cost"; for (i = 1; i <= n; i++) printf " %16d", cp[i]; printf "\n"
    printf "%-26s", "RD evals/MB, full"; for (i = 1; i <= n; i++) printf " %16.1f", ef[i]; printf "\n"
    printf "%-26s", "RD evals/MB, pruned"; for (i = 1; i <= n; i++) printf " %16.1f", ep[i]; printf "\n"
    printf "%-26s", "pruned/full cost ratio"; for (i = 1; i <= n; i++) printf " %16.4f", r[i]; printf "\n"
    printf "%-26s", sprintf("limit %.2f", limit); for (i = 1; i <= n; i++) printf " %16s", v[i]; printf "\n"
  }' "$report"
exit $status
