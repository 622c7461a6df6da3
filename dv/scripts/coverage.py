#!/usr/bin/env python3
# =============================================================================
# coverage.py : line, branch and cover-point figures of a coverage run
# =============================================================================
import glob
import re
import sys

out, exclusions, target, known_list = sys.argv[1], sys.argv[2], float(sys.argv[3]), sys.argv[4]
# counted sources, and whether the test plan names cover points for them
area = sys.argv[5] if len(sys.argv) > 5 else "rtl/core/"
plan_points = area == "rtl/core/"
errors = []

# runs, where a failing test of the known-issue list is reported and not counted
known = {line.split()[0] for line in open(known_list) if line.split() and line[0] != "#"}
results = [line.split() for line in open(f"{out}/results.txt") if line.strip()]
for state, name, *_ in results:
    if state != "PASS" and name.rsplit("_s", 1)[0] in known:
        print(f"known issue: run {name} failed")
    elif state != "PASS":
        errors.append(f"run {name} failed")
if not results:
    errors.append("no run")

# exclusions: the quoted text must open the range, and a reason must follow
for number, line in enumerate(open(exclusions), 1):
    match = re.match(r'coverage_off -file "(\S+)" -lines (\d+)\S*\s+// "([^"]+)" \w', line)
    if match:
        first = open(match[1]).read().splitlines()[int(match[2]) - 1]
        if match[3] not in first:
            errors.append(f"{exclusions}:{number}: line {match[2]} of {match[1]} has moved")
    elif line.startswith("coverage_off"):
        errors.append(f"{exclusions}:{number}: exclusion without its first line and reason")

# lcov records of the counted sources, written by verilator_coverage
found = {"DA": 0, "BRDA": 0}
hit = {"DA": 0, "BRDA": 0}
in_core = False
for line in open(f"{out}/coverage.info"):
    tag, _, value = line.strip().partition(":")
    if tag == "SF":
        in_core = area in value
    elif tag in found and in_core:
        found[tag] += 1
        hit[tag] += value.rsplit(",", 1)[1] not in ("0", "-")
    elif tag not in ("TN", "DA", "BRDA", "LF", "LH", "BRF", "BRH", "end_of_record"):
        errors.append(f"unparsed coverage line: {line.strip()}")
for tag, name in (("DA", "lines"), ("BRDA", "branches")):
    share = 100.0 * hit[tag] / found[tag] if found[tag] else 0.0
    print(f"{area.rstrip('/')} {name:<9} {hit[tag]:>6} of {found[tag]:<6} {share:5.1f}%")
    if share < target:
        errors.append(f"{name} {share:.1f}% below {target:.0f}%")

# test-plan cover points, summed over the passing runs
points = {}
for state, name, *_ in results:
    for point, count in re.findall(r"^tq_cov: (\S+) (\d+)$", open(f"{out}/runs/{name}.log").read(),
                                   re.M):
        points[point] = points.get(point, 0) + int(count) * (state == "PASS")
missed = [point for point, count in points.items() if count == 0]
if plan_points:
    print(f"cover points hit {len(points) - len(missed)} of {len(points)}")
    errors += [f"cover point missed: {point}" for point in missed]
    if not points:
        errors.append("no cover-point counts in the run logs")
else:
    print("cover points: none named in the test plan")

for error in errors:
    print(f"FAIL: {error}")
sys.exit(1 if errors else 0)
