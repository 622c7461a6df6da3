#!/usr/bin/env python3
# =============================================================================
# coverage.py : line, branch and cover-point coverage of the RTL
# =============================================================================
"""Build the top-level and unit testbenches with line coverage, run the
regression, merge the databases and report coverage of rtl/core/."""

import argparse
import collections
import concurrent.futures
import os
import re
import subprocess
import sys
import time

ROOT = os.path.realpath(os.path.join(os.path.dirname(__file__), "..", ".."))
RTL_DIR = "rtl/core/"
SUMMARY = re.compile(r"^([A-Za-z_]+: )?([0-9]+) passed, ([0-9]+) failed")
COVER_LINE = re.compile(r"^tq_cov: (\S+) ([0-9]+)$")
VL_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--coverage-line", "--coverage-user", "--x-assign", "unique", "--x-initial", "unique",
]


def read_list(path):
    """Lines of a list file without comments and blank lines, split in words."""
    rows = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append(line.split())
    return rows


def build(filelist, top, out_dir, threads):
    os.makedirs(out_dir, exist_ok=True)
    binary = os.path.join(out_dir, top)
    if os.path.exists(binary):
        os.remove(binary)
    cmd = ["verilator"] + VL_FLAGS + ["-j", str(threads), "-f", filelist,
                                      "--top-module", top, "-Mdir", out_dir, "-o", top]
    with open(os.path.join(out_dir, "build.log"), "w") as log:
        result = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    return result.returncode == 0


def run(job):
    name, binary, args, seed, log_path, dat_path, timeout = job
    if not os.path.exists(binary):
        return name, False, "not built", 0.0
    cmd = [binary, f"+verilator+seed+{seed}", f"+verilator+coverage+file+{dat_path}"] + args
    if "+RANDINIT" in args:
        cmd.append("+verilator+rand+reset+2")
    start = time.time()
    with open(log_path, "w") as log:
        try:
            code = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    passed = False
    with open(log_path, errors="replace") as log:
        lines = [SUMMARY.match(line) for line in log]
    lines = [m for m in lines if m]
    if code == 0 and lines:
        last = lines[-1]
        passed = int(last.group(3)) == 0 and int(last.group(2)) > 0
    return name, passed, code, time.time() - start


def parse_dat(path):
    """Points of a coverage file as (fields, count)."""
    points = []
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rsplit("' ", 1)
            fields = {}
            for item in key.split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            points.append((fields, int(count)))
    return points


def read_exclusions(path):
    """Rows of file | kind | source text | reason. Every row needs a reason."""
    rows = []
    errors = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = [p.strip() for p in text.split("|")]
            if len(parts) != 4 or not all(parts) or parts[1] not in ("line", "branch", "all"):
                errors.append(f"{path}:{number}: expected 'file | line|branch|all | text | reason'")
                continue
            rows.append({"file": parts[0], "kind": parts[1], "text": parts[2], "reason": parts[3],
                         "where": f"{os.path.basename(path)}:{number}", "used": 0})
    return rows, errors


def line_ranges(spec):
    lines = set()
    for part in spec.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/cov")
    parser.add_argument("--clips", default="build/cov/clips")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--runs", nargs="+",
                        default=["dv/tests/regress.list", "dv/coverage/coverage.list"])
    parser.add_argument("--units", default="dv/unit/units.list")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions")
    parser.add_argument("--known", default="dv/tests/known_fail.list")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--skip-build", action="store_true")
    opts = parser.parse_args()

    os.chdir(ROOT)
    out = os.path.realpath(opts.build)
    clips = os.path.realpath(opts.clips)
    os.makedirs(out, exist_ok=True)
    began = time.time()
    failures = []

    # -------------------------------------------------------------------------
    # Builds
    # -------------------------------------------------------------------------
    units = read_list(opts.units)
    builds = {("dv/coverage/cov.f", "tb"): os.path.join(out, "tb")}
    for row in units:
        builds[(row[0], row[1])] = os.path.join(out, "unit_" + row[1])
    if not opts.skip_build:
        threads = max(1, opts.jobs // 2)
        with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
            futures = {pool.submit(build, fl, top, path, threads): (fl, top, path)
                       for (fl, top), path in builds.items()}
            for future in concurrent.futures.as_completed(futures):
                fl, top, path = futures[future]
                if not future.result():
                    failures.append(f"build of {top} failed, log {path}/build.log")
        print(f"builds done in {time.time() - began:.0f} s")

    # -------------------------------------------------------------------------
    # Runs
    # -------------------------------------------------------------------------
    runs_dir = os.path.join(out, "runs")
    os.makedirs(runs_dir, exist_ok=True)
    for name in os.listdir(runs_dir):
        os.remove(os.path.join(runs_dir, name))
    jobs = []
    for row in units:
        fl, top, seed, args = row[0], row[1], row[2], row[3:]
        name = f"{top}_s{seed}"
        binary = os.path.join(builds[(fl, top)], top)
        jobs.append((name, binary, args, seed, os.path.join(runs_dir, name + ".log"),
                     os.path.join(runs_dir, name + ".dat"), opts.timeout))
    rows = [row for path in opts.runs for row in read_list(path)]
    for row in rows:
        test, seed, args = row[0], row[1], row[2:]
        name = f"{test}_s{seed}"
        binary = os.path.join(builds[("dv/coverage/cov.f", "tb")], "tb")
        args = [f"+TEST={test}", f"+CLIPDIR={clips}"] + args
        jobs.append((name, binary, args, seed, os.path.join(runs_dir, name + ".log"),
                     os.path.join(runs_dir, name + ".dat"), opts.timeout))

    known = set()
    if os.path.exists(opts.known):
        known = {row[0] for row in read_list(opts.known)}
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        for name, passed, code, seconds in pool.map(run, jobs):
            results[name] = passed
            state = "PASS" if passed else "FAIL"
            print(f"{state} {name} ({seconds:.0f} s, exit {code})", flush=True)
            if not passed:
                test = name.rsplit("_s", 1)[0]
                if test in known:
                    print(f"known issue: {name}")
                else:
                    failures.append(f"run {name} failed, log {runs_dir}/{name}.log")

    # Failed runs do not count toward coverage
    dats = [os.path.join(runs_dir, n + ".dat") for n, ok in results.items() if ok]
    dats = [d for d in dats if os.path.exists(d)]
    if not dats:
        print("no coverage data")
        return 1
    merged = os.path.join(out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + dats, check=True)

    # -------------------------------------------------------------------------
    # Line and branch coverage
    # -------------------------------------------------------------------------
    exclusions, errors = read_exclusions(opts.exclusions)
    failures += errors
    sources = {}

    def source_line(path, number):
        if path not in sources:
            with open(path, errors="replace") as handle:
                sources[path] = handle.read().splitlines()
        lines = sources[path]
        return lines[number - 1] if 0 < number <= len(lines) else ""

    # Instances of one module share their points
    branch_hits = collections.defaultdict(int)
    line_hits = collections.defaultdict(int)
    for fields, count in parse_dat(merged):
        path = os.path.relpath(os.path.realpath(fields.get("f", "")), ROOT)
        if not path.startswith(RTL_DIR):
            continue
        kind = fields.get("t", "")
        if kind == "branch":
            key = (path, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branch_hits[key] += count
        elif kind == "line":
            for number in line_ranges(fields.get("S", fields.get("l", ""))):
                line_hits[(path, number)] += count

    # A row's text names one line, or a block from one line to the next match
    # of the text after "..".
    for row in exclusions:
        row["lines"] = set()
        if not os.path.exists(row["file"]):
            continue
        first, _, last = row["text"].partition(" .. ")
        lines = [""] + open(row["file"], errors="replace").read().splitlines()
        number = 1
        while number < len(lines):
            if first in lines[number]:
                row["lines"].add(number)
                if last:
                    while number + 1 < len(lines) and last not in lines[number]:
                        number += 1
                        row["lines"].add(number)
            number += 1

    def excluded(path, number, kind):
        for row in exclusions:
            if row["file"] == path and row["kind"] in (kind, "all") and number in row["lines"]:
                row["used"] += 1
                return True
        return False

    per_file = collections.defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    missed = collections.defaultdict(list)
    for (path, number), count in line_hits.items():
        entry = per_file[path]
        if excluded(path, number, "line"):
            entry[4] += 1
            continue
        entry[1] += 1
        if count:
            entry[0] += 1
        else:
            missed[path].append(f"line {number}")
    for (path, number, _, arm), count in branch_hits.items():
        entry = per_file[path]
        if excluded(path, number, "branch"):
            entry[5] += 1
            continue
        entry[3] += 1
        if count:
            entry[2] += 1
        else:
            missed[path].append(f"branch {number} {arm}")

    for row in exclusions:
        if not row["used"]:
            failures.append(f"exclusion {row['where']} matches no coverage point")

    def pct(hit, total):
        return 100.0 * hit / total if total else 100.0

    print()
    print(f"{'file':<28} {'lines':>15} {'branches':>15} {'excluded':>9}")
    totals = [0, 0, 0, 0, 0, 0]
    for path in sorted(per_file):
        entry = per_file[path]
        totals = [a + b for a, b in zip(totals, entry)]
        print(f"{os.path.basename(path):<28} {entry[0]:>5}/{entry[1]:<5} {pct(entry[0], entry[1]):5.1f}%"
              f" {entry[2]:>5}/{entry[3]:<5} {pct(entry[2], entry[3]):5.1f}% {entry[4] + entry[5]:>5}")
    line_pct = pct(totals[0], totals[1])
    branch_pct = pct(totals[2], totals[3])
    print(f"{'total':<28} {totals[0]:>5}/{totals[1]:<5} {line_pct:5.1f}% "
          f"{totals[2]:>5}/{totals[3]:<5} {branch_pct:5.1f}% {totals[4] + totals[5]:>5}")

    with open(os.path.join(out, "missed.txt"), "w") as handle:
        for path in sorted(missed):
            for item in sorted(missed[path], key=lambda s: int(s.split()[1])):
                handle.write(f"{path}: {item}: {source_line(path, int(item.split()[1])).strip()}\n")
    print(f"uncovered points listed in {os.path.join(out, 'missed.txt')}")

    if line_pct < opts.target:
        failures.append(f"line coverage {line_pct:.1f}% below {opts.target:.0f}%")
    if branch_pct < opts.target:
        failures.append(f"branch coverage {branch_pct:.1f}% below {opts.target:.0f}%")

    # -------------------------------------------------------------------------
    # Cover points of the test plan
    # -------------------------------------------------------------------------
    hits = collections.OrderedDict()
    for name, ok in results.items():
        if not ok:
            continue
        with open(os.path.join(runs_dir, name + ".log"), errors="replace") as handle:
            for line in handle:
                match = COVER_LINE.match(line.strip())
                if match:
                    hits[match.group(1)] = hits.get(match.group(1), 0) + int(match.group(2))
    print()
    if not hits:
        failures.append("no cover-point counts found in the top-level logs")
    for point, count in hits.items():
        print(f"cover {point:<32} {count:>10} {'hit' if count else 'MISSED'}")
        if not count:
            failures.append(f"cover point {point} missed")

    print()
    print(f"coverage run took {time.time() - began:.0f} s")
    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
