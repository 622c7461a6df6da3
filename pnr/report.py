#!/usr/bin/env python3
# =============================================================================
# report.py : sign-off figures of one unit layout
# =============================================================================
"""Read the reports of one run of the flow and check its sign-off figures.

  report.py REPORTS_DIR LOGS_DIR [--drc]

Fails if a figure is missing or misses: an unrouted net, a violation left by
the detailed router, or negative setup or hold slack at any corner. With
--drc, the KLayout DRC report of the final GDS must also be there and clean.
"""

import os
import re
import sys
import xml.etree.ElementTree as ElementTree

CORNERS = ("WC", "BC")


def fail(message):
    sys.exit("report.py: " + message)


def read(folder, name):
    path = os.path.join(folder, name)
    if not os.path.exists(path):
        fail("%s is missing" % path)
    with open(path) as handle:
        return handle.read()


def number(pattern, text, source):
    match = re.findall(pattern, text, re.M)
    if not match:
        fail("no line '%s' in %s" % (pattern, source))
    return float(match[-1])


def klayout_drc(folder):
    """Violations per rule in the KLayout report, and the number of rules run."""
    path = os.path.join(folder, "6_drc.lyrdb")
    if not os.path.exists(path):
        fail("%s is missing" % path)
    try:
        root = ElementTree.parse(path).getroot()
    except ElementTree.ParseError as error:
        fail("%s does not parse: %s" % (path, error))
    rules = root.findall("./categories/category")
    if root.tag != "report-database" or not rules:
        fail("%s lists no DRC rules" % path)
    counts = {}
    for item in root.iter("item"):
        rule = (item.findtext("category") or "?").strip("'")
        counts[rule] = counts.get(rule, 0) + 1
    return counts, len(rules)


def main():
    args = [arg for arg in sys.argv[1:] if arg != "--drc"]
    with_drc = "--drc" in sys.argv[1:]
    if len(args) != 2:
        fail("usage: report.py REPORTS_DIR LOGS_DIR [--drc]")
    reports, logs = args
    unit = os.path.basename(os.path.dirname(os.path.normpath(reports)))

    # Slack by corner and routed nets
    signoff = read(reports, "6_signoff.rpt")
    slack = {}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack[corner, check] = number(r"^slack %s\s+%s\s+(-?[\d.]+|-?inf)$" % (corner, check),
                                          signoff, "6_signoff.rpt")
    needed = int(number(r"^nets needed (\d+)$", signoff, "6_signoff.rpt"))
    routed = int(number(r"^nets routed (\d+)$", signoff, "6_signoff.rpt"))

    # Violations left by the detailed router
    drc = len(re.findall(r"^\s*violation type:", read(reports, "5_route_drc.rpt"), re.M))

    # Cells and area of the final design, fill and tap cells left out
    final = read(logs, "6_report.log")
    area = number(r"^Design area ([\d.]+) um\^2", final, "6_report.log")
    cells = int(number(r"^\s*Total\s+(\d+)\s+[\d.]+\s*$", final, "6_report.log"))
    for kind in ("Fill cell", "Tap cell"):
        cells -= int(number(r"^\s*%s\s+(\d+)\s+[\d.]+\s*$" % kind, final, "6_report.log"))

    lines = ["Layout of %s, ASAP7, clock period 1876 ps" % unit, ""]
    lines.append("%-34s %d" % ("cells (fill and taps left out)", cells))
    lines.append("%-34s %.0f" % ("area of cells and macros (um2)", area))
    lines.append("%-34s %d of %d" % ("routed nets", routed, needed))
    lines.append("%-34s %d" % ("router DRC violations", drc))
    if with_drc:
        drc_rules, rules_run = klayout_drc(reports)
        layout_drc = sum(drc_rules.values())
        lines.append("%-34s %d in %d rules" % ("KLayout DRC violations", layout_drc, rules_run))
        for rule, count in sorted(drc_rules.items()):
            lines.append("  %-32s %d" % (rule, count))
    for corner in CORNERS:
        for check in ("setup", "hold"):
            lines.append("%-34s %.1f" % ("worst %s slack, %s (ps)" % (check, corner),
                                         slack[corner, check]))

    problems = []
    if routed < needed:
        problems.append("%d nets are not routed" % (needed - routed))
    if drc:
        problems.append("%d router DRC violations" % drc)
    if with_drc and layout_drc:
        problems.append("%d KLayout DRC violations" % layout_drc)
    for (corner, check), value in sorted(slack.items()):
        if value < 0:
            problems.append("%s slack at %s is %.1f ps" % (check, corner, value))
    lines.append("")
    lines += ["FAIL: %s: %s" % (unit, problem) for problem in problems] or [
        "PASS: %s: every net routed, no %sDRC violation, no negative slack at %s"
        % (unit, "router or KLayout " if with_drc else "router ", " or ".join(CORNERS))]
    print("\n".join(lines))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
