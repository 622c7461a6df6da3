#!/usr/bin/env bash
# =============================================================================
# vl_build.sh : Verilator build of the testbench with coverage, shared
# =============================================================================
# usage: vl_build.sh OBJDIR JOBS
# make test and make coverage run the same instrumented testbench, so it is
# built once. The build is reused only while its stamp, a hash of the options
# and of every source, testbench and coverage file, is unchanged.
set -u
obj=$1
jobs=${2:-2}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
mkdir -p "$obj"
obj=$(realpath "$obj")

# The instrumented testbench is over 40 MB of C++, which the default -Os takes
# far longer to compile, so the fast code is built at -O1 and the code that runs
# once at -O0.
flags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --coverage-line
  --coverage-user -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0")
sources=(dv/coverage/exclusions.vlt -f dv/coverage/cov.f --top-module tb)

stamp=$({
  verilator --version
  echo "${flags[*]} ${sources[*]}"
  find rtl dv/tb dv/model dv/sva dv/coverage -type f | LC_ALL=C sort | xargs sha1sum
} | sha1sum | cut -d' ' -f1)

if [ -x "$obj/tb" ] && [ "$(cat "$obj/stamp" 2>/dev/null)" = "$stamp" ]; then
  echo "verilator build reused: $obj (stamp $stamp)"
  exit 0
fi
rm -f "$obj/stamp" "$obj/tb"
if ! verilator "${flags[@]}" -j "$jobs" "${sources[@]}" -Mdir "$obj" -o tb >"$obj/build.log" 2>&1; then
  tail -n 20 "$obj/build.log"
  echo "verilator build failed: $obj/build.log"
  exit 1
fi
echo "$stamp" >"$obj/stamp"
echo "verilator build done: $obj (stamp $stamp)"
