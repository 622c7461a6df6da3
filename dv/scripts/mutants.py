#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================
"""Draw one-line RTL faults into dv/mutants/mutants.tsv, or run them on copies of rtl/."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time

ROOT = os.path.realpath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.environ.get("MUTANT_TABLE", os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
UNITS_LIST = os.environ.get("MUTANT_UNITS_LIST", os.path.join(ROOT, "dv", "unit", "units.list"))
REGRESS_LIST = os.path.join(ROOT, "dv", "tests", "regress.list")
PROOFS = os.environ.get("MUTANT_PROOFS", os.path.join(ROOT, "dv", "mutants", "proofs.tsv"))

WRAPPERS = ("tq_ram_sp.v", "tq_rst_sync.v")
UNITS = ("cost", "inter", "ipred", "nbr", "out", "pool", "pre", "regs", "top", "tqr")
COLUMNS = ("id", "file", "line", "old", "new", "unit", "kind", "operator", "test")
SEED = "tambaqui-md mutants"

# Top-level test for units or files that no unit test reads
TOP_TEST = {
    "cost": "top:rand_intra:1",
    "inter": "top:rand_inter:1",
    "ipred": "top:rand_intra:1",
    "nbr": "top:rand_intra:1",
    "out": "top:rand_inter:1",
    "pool": "top:rand_inter:1",
    "pre": "top:rand_inter:1",
    "regs": "top:regs:1",
    "top": "top:rand_inter:1",
    "tqr": "top:rand_intra:1",
}

HEADER = """\
# =============================================================================
# mutants.tsv : deliberate test bugs for the mutant run
# =============================================================================
# Every row is a fault planted on purpose to see whether its test fails. A row
# is only ever applied to a copy of the RTL (dv/scripts/mutants.py run), never
# to the design itself. Rows are drawn once; a row leaves the table only if it
# does not build or its line is gone, and later draws only add rows.
# Columns: id, file, line, old text, new text, unit, kind (control or data),
# operator, test (unit:FILELIST from dv/unit/units.list or top:NAME:SEED from
# dv/tests/regress.list).
"""

# -----------------------------------------------------------------------------
# Line classification
# -----------------------------------------------------------------------------
CONTROL_WORDS = re.compile(
    r"(state|fsm|valid|ready|busy|start|done|req\b|req_|ack|grant|count|cnt|ptr|"
    r"phase|issue|pending|flush|abort|commit|retire|stall|full|empty|credit|"
    r"tvalid|tready|tlast|last|first|(^|_)en(_|\b)|enable|(^|_)we(_|\b)|"
    r"(^|_)wr(_|\b)|(^|_)rd(_|\b)|sel|idx|index|rst_n|slot|free|hold|wait|run|go\b)")
SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|localparam|parameter|`|reg\b|integer|"
    r"genvar|for\b|end\b|end$|begin|endcase|endgenerate|generate|else$|"
    r"else begin|default:\s*begin|case|\)|\(|\.|function|endfunction|task|endtask|"
    r"initial|always)")


def unit_of(path):
    name = os.path.basename(path)[3:-2]
    return name.split("_")[0]


def code_lines(path):
    """Yield (number, text, in_reset) for lines that may carry a fault."""
    in_block_comment = False
    in_reset = False
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, raw in enumerate(lines, 1):
        text = raw.strip()
        if in_block_comment:
            if "*/" in text:
                in_block_comment = False
            continue
        if text.startswith("/*"):
            in_block_comment = "*/" not in text
            continue
        if re.match(r"if \(!rst_n\)", text):
            in_reset = True
            continue
        if in_reset and text.startswith("end"):
            in_reset = False
        if not text or text.startswith("//") or "\t" in raw:
            continue
        code = text.split("//")[0].rstrip()
        if SKIP_START.match(code) or "begin :" in code:
            continue
        if re.match(r"^(wire|reg)\b", code) and "=" not in code:
            continue
        yield number, code, in_reset


def kind_of(code, in_reset):
    """Control for state, handshakes, counters and enables; data for the rest."""
    if in_reset:
        return "control"
    target = code
    if not re.match(r"^(else )?if \(", code):
        match = re.search(r"(?<![=!<>])(<=|=)(?!=)", code)
        if match:
            target = code[:match.start()]
    return "control" if CONTROL_WORDS.search(target.lower()) else "data"


# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
def paren_depth_at(code, index):
    return code[:index].count("(") - code[:index].count(")")


def closing(code, start, open_char, close_char):
    depth = 0
    for index in range(start, len(code)):
        depth += (code[index] == open_char) - (code[index] == close_char)
        if depth == 0:
            return index
    return len(code)


def width_spans(code):
    """Spans that only set widths: declared ranges and replication counts."""
    spans = []
    declared = re.match(r"^(wire|reg)\s+(signed\s+)?\[", code)
    if declared:
        spans.append((0, closing(code, declared.end() - 1, "[", "]")))
    for match in re.finditer(r"\{\s*\(", code):
        spans.append((match.start(), closing(code, match.end() - 1, "(", ")")))
    return spans


def in_width(code, index):
    return any(start <= index <= end for start, end in width_spans(code))


def op_replace(pattern, replacement, need_parens=False):
    def apply(code, in_reset):
        for match in re.finditer(pattern, code):
            if need_parens and paren_depth_at(code, match.start()) <= 0:
                continue
            if in_width(code, match.start()):
                continue
            return code[:match.start()] + replacement + code[match.end():]
        return None
    return apply


def op_const(code, in_reset):
    for match in re.finditer(r"\b(\d+)'d(\d+)\b", code):
        if in_width(code, match.start()):
            continue
        width, value = int(match.group(1)), int(match.group(2))
        value = value + 1 if value + 1 < (1 << width) else value - 1
        return code[:match.start()] + "%d'd%d" % (width, value) + code[match.end():]
    return None


def op_cond(code, in_reset):
    match = re.match(r"^((?:else )?if \()(.*)(\)( begin)?)$", code)
    if not match or paren_depth_at(match.group(2), len(match.group(2))) != 0:
        return None
    return "%s!(%s)%s" % (match.group(1), match.group(2), match.group(3))


def op_index(code, in_reset):
    for match in re.finditer(r"(\w)\[(\d+)\]", code):
        if in_width(code, match.start()):
            continue
        value = int(match.group(2))
        value = value - 1 if value > 0 else value + 1
        return code[:match.start() + 1] + "[%d]" % value + code[match.end():]
    return None


def op_reset(code, in_reset):
    if not in_reset or "<=" not in code:
        return None
    for pattern, replacement in ((r"1'b0\b", "1'b1"), (r"1'b1\b", "1'b0"),
                                 (r"\b(\d+)'d0\b", r"\1'd1")):
        head, tail = code.split("<=", 1)
        new_tail, count = re.subn(pattern, replacement, tail, count=1)
        if count:
            return head + "<=" + new_tail
    return None


OPERATORS = (
    ("eq_to_ne", op_replace(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne_to_eq", op_replace(r"!=(?!=)", "==")),
    ("land_to_lor", op_replace(r"&&", "||")),
    ("lor_to_land", op_replace(r"\|\|", "&&")),
    ("and_to_or", op_replace(r"(?<=\w|\)|\]) & (?=[\w(~{!])", " | ")),
    ("or_to_and", op_replace(r"(?<=\w|\)|\]) \| (?=[\w(~{!])", " & ")),
    ("add_to_sub", op_replace(r"(?<=\w|\)|\]) \+ (?=[\w({])", " - ")),
    ("sub_to_add", op_replace(r"(?<=\w|\)|\]) - (?=[\w({])", " + ")),
    ("const_plus_one", op_const),
    ("cond_invert", op_cond),
    ("index_shift", op_index),
    ("reset_value", op_reset),
    ("lt_to_le", op_replace(r"(?<=\w|\)|\]) < (?=[\w(])", " <= ", need_parens=True)),
    ("le_to_lt", op_replace(r"(?<=\w|\)|\]) <= (?=[\w(])", " < ", need_parens=True)),
    ("ge_to_gt", op_replace(r"(?<=\w|\)|\]) >= (?=[\w(])", " > ", need_parens=True)),
    ("gt_to_ge", op_replace(r"(?<=\w|\)|\]) > (?=[\w(])", " >= ", need_parens=True)),
)


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
def shuffled(items, salt):
    """Order items with shuf, from a fixed random source."""
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        source.write(("%s %s\n" % (SEED, salt)).encode() * 20000)
        source_name = source.name
    try:
        result = subprocess.run(
            ["shuf", "--random-source=" + source_name],
            input="".join("%d\n" % i for i in range(len(items))),
            capture_output=True, text=True, check=True)
    finally:
        os.unlink(source_name)
    return [items[int(i)] for i in result.stdout.split()]


def unit_test_files():
    """Map each RTL file to the unit test file lists that read it."""
    tests = {}
    unit_dir = os.path.join(ROOT, "dv", "unit")
    for folder in sorted(os.listdir(unit_dir)):
        path = os.path.join(unit_dir, folder)
        if not os.path.isdir(path):
            continue
        for name in sorted(os.listdir(path)):
            if not name.endswith(".f"):
                continue
            filelist = "dv/unit/%s/%s" % (folder, name)
            with open(os.path.join(path, name)) as handle:
                for line in handle:
                    line = line.strip()
                    if line.startswith("rtl/core/"):
                        tests.setdefault(line, filelist)
    return tests


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip() or line.startswith("id\t"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit("mutants.tsv: malformed row: %s" % line.strip())
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def draw(args):
    rows = read_table()
    if rows and not args.add:
        sys.exit("mutants.tsv already holds %d rows; a later draw only adds rows (--add)"
                 % len(rows))
    taken = {(row["file"], row["line"]) for row in rows}
    taken |= {(row["file"], row["old"]) for row in rows}
    first_id = len(rows) + 1
    salt = "draw%d" % first_id

    candidates = {}
    core = os.path.join(ROOT, "rtl", "core")
    for name in sorted(os.listdir(core)):
        if not name.endswith(".v") or name in WRAPPERS:
            continue
        rel = "rtl/core/" + name
        for number, code, in_reset in code_lines(os.path.join(core, name)):
            if (rel, str(number)) in taken or (rel, code) in taken:
                continue
            if not any(op(code, in_reset) for _, op in OPERATORS):
                continue
            key = (unit_of(rel), kind_of(code, in_reset))
            candidates.setdefault(key, []).append((rel, number, code, in_reset))

    # Quota: control and data alternate across units, half of each overall
    units = [unit for unit in UNITS if any(key[0] == unit for key in candidates)]
    per_unit = max(1, args.count // len(units))
    quota = []
    for index, unit in enumerate(units):
        control = (per_unit + 1) // 2 if index % 2 == 0 else per_unit // 2
        quota += [[unit, "control"]] * control + [[unit, "data"]] * (per_unit - control)
    quota = [list(slot) for slot in quota]
    spare = shuffled(units, salt + "spare")
    while len(quota) < args.count:
        kind = "control" if sum(k == "control" for _, k in quota) * 2 < args.count else "data"
        quota.append([spare[len(quota) % len(spare)], kind])

    # A unit short of lines of one kind trades that slot with another unit
    def short(unit, kind):
        need = sum(1 for slot in quota if slot == [unit, kind])
        return len(candidates.get((unit, kind), [])) < need

    other = {"control": "data", "data": "control"}
    for slot in quota:
        unit, kind = slot
        if not short(unit, kind):
            continue
        slot[1] = other[kind]
        for partner in spare:
            swap = [partner, other[kind]]
            if partner != unit and swap in quota:
                quota[quota.index(swap)] = [partner, kind]
                if not short(partner, kind):
                    break
                quota[quota.index([partner, kind])] = swap

    if len(quota) > args.count:
        quota = sorted(quota, key=lambda slot: spare.index(slot[0]))[:args.count]
    if args.unit:
        quota = [[args.unit, args.kind]] * args.count

    # Operators are taken in turn, each on the next line of the pool that takes it
    order = {key: shuffled(lines, "%s/%s/%s" % (salt, key[0], key[1]))
             for key, lines in candidates.items()}
    operator_order = shuffled(list(range(len(OPERATORS))), salt + "ops")
    test_of_file = unit_test_files()
    chosen = []
    turn = 0
    for unit, kind in quota:
        pool = order.get((unit, kind), [])
        pick = None
        for step in range(len(OPERATORS)):
            name, op = OPERATORS[operator_order[(turn + step) % len(OPERATORS)]]
            for index, (rel, number, code, in_reset) in enumerate(pool):
                new = op(code, in_reset)
                if new and new != code:
                    pick = pool.pop(index)
                    break
            if pick:
                turn += step + 1
                break
        if not pick:
            continue
        rel, number, code, in_reset = pick
        test = test_of_file.get(rel)
        test = "unit:" + test if test else TOP_TEST[unit]
        chosen.append({"id": "m%02d" % (first_id + len(chosen)), "file": rel,
                       "line": str(number), "old": code, "new": new, "unit": unit,
                       "kind": kind, "operator": name, "test": test})

    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "a" if rows else "w") as handle:
        if not rows:
            handle.write(HEADER)
            handle.write("\t".join(COLUMNS) + "\n")
        for row in chosen:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")
    print("drew %d rows into %s" % (len(chosen), os.path.relpath(TABLE, ROOT)))


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
def resolve_test(test, clips):
    """Return (filelist, top, seed, plusargs) for a row's test."""
    kind, _, rest = test.partition(":")
    if kind == "unit":
        if not os.path.exists(UNITS_LIST):
            return None, "%s is missing" % UNITS_LIST
        with open(UNITS_LIST) as handle:
            for line in handle:
                fields = line.split()
                if fields and not fields[0].startswith("#") and fields[0] == rest:
                    return (fields[0], fields[1], fields[2], fields[3:]), None
        return None, "%s is not in %s" % (rest, UNITS_LIST)
    if kind == "top":
        name, _, seed = rest.partition(":")
        with open(REGRESS_LIST) as handle:
            for line in handle:
                fields = line.split()
                if fields and fields[0] == name and fields[1] == seed:
                    plus = ["+TEST=" + name, "+CLIPDIR=" + clips] + fields[2:]
                    return ("dv/tb/tb.f", "tb", seed, plus), None
        return None, "%s seed %s is not in dv/tests/regress.list" % (name, seed)
    return None, "unknown test %s" % test


def sim_command(filelist, top, seed, plusargs):
    env = os.environ
    command = env["SIM"].split() + env.get("SIM_ARGS", "").split()
    command += ["-f", filelist, env["SIM_TOP_OPT"], top, env["SIM_SEED_OPT"], seed]
    if "+RANDINIT" in plusargs:
        command += env.get("SIM_RANDINIT", "").replace("@SEED@", seed).split()
    return command + list(plusargs)


def passed(log_text, code):
    lines = re.findall(r"^(?:[A-Za-z_]+: )?(\d+) passed, (\d+) failed", log_text, re.M)
    if code != 0 or not lines:
        return False
    good, bad = (int(x) for x in lines[-1])
    return bad == 0 and good > 0


def make_copy(folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, "rtl"))
    os.symlink(os.path.join(ROOT, "dv"), os.path.join(folder, "dv"))


def apply_row(folder, row):
    """Apply the fault; a line that moved is found again by its text if it is unique."""
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return None, "file gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    codes = [line.strip().split("//")[0].rstrip() for line in lines]
    number = int(row["line"]) - 1
    if number >= len(codes) or codes[number] != row["old"]:
        matches = [i for i, code in enumerate(codes) if code == row["old"]]
        if len(matches) != 1:
            return None, "line gone" if not matches else "line ambiguous"
        number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return number + 1, None


def run_sim(folder, spec, timeout, log):
    command = sim_command(*spec)
    start = time.time()
    with open(log, "w") as handle:
        handle.write("# %s\n" % " ".join(command))
        handle.flush()
        try:
            code = subprocess.run(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            code = None
    with open(log) as handle:
        text = handle.read()
    return code, text, time.time() - start


def build_ok(folder, log):
    command = ["slang", "-f", "rtl/tq_top.f", "--top", "tq_top", "-q"]
    with open(log, "w") as handle:
        code = subprocess.run(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                              stdin=subprocess.DEVNULL).returncode
    return code == 0


def run_row(row, out, spec, timeout):
    folder = os.path.join(out, row["id"])
    make_copy(folder)
    line, problem = apply_row(folder, row)
    if problem:
        return "gone", problem
    moved = "" if str(line) == row["line"] else ", line now %d" % line
    if not build_ok(folder, os.path.join(folder, "build.log")):
        return "no-build", "see %s/build.log%s" % (row["id"], moved)
    code, text, seconds = run_sim(folder, spec, timeout, os.path.join(folder, "sim.log"))
    if code is None:
        return "timeout", "wall clock %d s%s" % (timeout, moved)
    if code < 0 or code >= 128:
        return "crash", "simulator exit %d%s" % (code, moved)
    if passed(text, code):
        return "survived", "%.0f s%s" % (seconds, moved)
    return "killed", "exit %d, %.0f s%s" % (code, seconds, moved)


def run(args):
    for name in ("SIM", "SIM_TOP_OPT", "SIM_SEED_OPT"):
        if not os.environ.get(name):
            sys.exit("mutants.py: %s is not set (include tools/tools.mk)" % name)
    rows = read_table()
    if not rows:
        sys.exit("mutants.py: dv/mutants/mutants.tsv holds no rows")
    units = set(re.split(r"[,\s]+", args.units.strip())) if args.units.strip() else set(UNITS)
    if units - set(UNITS):
        sys.exit("mutants.py: unknown units %s" % ", ".join(sorted(units - set(UNITS))))
    out = os.path.realpath(args.out)
    clips = os.path.realpath(args.clips)
    os.makedirs(out, exist_ok=True)

    # Every test must pass on the unchanged copy first
    specs = {}
    results = {}
    selected = [row for row in rows if row["unit"] in units]
    for row in selected:
        if row["test"] not in specs:
            specs[row["test"]] = resolve_test(row["test"], clips)
    base = os.path.join(out, "base")
    make_copy(base)
    baseline = {}
    limits = {}
    for test, (spec, problem) in sorted(specs.items()):
        if problem:
            baseline[test] = problem
            continue
        log = os.path.join(base, re.sub(r"\W", "_", test) + ".log")
        code, text, seconds = run_sim(base, spec, args.timeout, log)
        baseline[test] = None if passed(text, code) else "fails without a fault, see %s" % log
        # A fault that hangs the simulation ends at ten times the clean run
        limits[test] = min(args.timeout, max(120, int(10 * seconds)))

    work = []
    for row in rows:
        if row["unit"] not in units:
            results[row["id"]] = ("not-selected", "unit %s not in this run" % row["unit"])
        elif baseline.get(row["test"]):
            results[row["id"]] = ("not-run", baseline[row["test"]])
        else:
            work.append(row)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_row, row, out, specs[row["test"]][0], limits[row["test"]]): row
                   for row in work}
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]["id"]] = future.result()

    with open(os.path.join(out, "results.tsv"), "w") as handle:
        handle.write("id\tunit\tkind\ttest\tresult\tdetail\n")
        for row in rows:
            result, detail = results[row["id"]]
            handle.write("\t".join((row["id"], row["unit"], row["kind"], row["test"], result,
                                    detail)) + "\n")
            print("%-4s %-6s %-8s %-34s %-12s %s" % (row["id"], row["unit"], row["kind"],
                                                    row["test"], result, detail))
    counts = {}
    for result, _ in results.values():
        counts[result] = counts.get(result, 0) + 1
    print(", ".join("%s %d" % item for item in sorted(counts.items())))
    killed = counts.get("killed", 0)
    failed = sum(n for r, n in counts.items() if r not in ("killed", "not-selected"))
    print("%d passed, %d failed" % (killed, failed))
    return 0 if failed == 0 and killed > 0 else 1


# -----------------------------------------------------------------------------
# Equivalence proof of a survivor
# -----------------------------------------------------------------------------
EQY_SIDE = """[{side}]
read_slang -I {include} {files} --top {top}
prep -top {top}
"""

EQY_TAIL = """[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
"""


def prove(args):
    """Prove a row equal to the design with eqy, as dv/mutants/proofs.tsv describes it."""
    rows = {row["id"]: row for row in read_table()}
    proofs = {}
    with open(PROOFS) as handle:
        for line in handle:
            if line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            proofs[fields[0]] = {"top": fields[1], "nomatch": fields[2].split()}
    if args.id not in rows or args.id not in proofs:
        sys.exit("mutants.py: %s needs a row in mutants.tsv and in proofs.tsv" % args.id)
    row, proof = rows[args.id], proofs[args.id]
    folder = os.path.realpath(os.path.join(args.out, args.id + "_proof"))
    make_copy(folder)
    _, problem = apply_row(folder, row)
    if problem:
        sys.exit("mutants.py: %s: %s" % (args.id, problem))
    include = os.path.join(ROOT, "rtl", "include")
    text = ""
    for side, base in (("gold", ROOT), ("gate", folder)):
        text += EQY_SIDE.format(side=side, include=include, top=proof["top"],
                                files=os.path.join(base, row["file"])) + "\n"
    text += "[match %s]\n" % proof["top"]
    for name in proof["nomatch"]:
        text += "gold-nomatch %s\ngate-nomatch %s\n" % (name, name)
    text += "\n" + EQY_TAIL
    script = os.path.join(folder, args.id + ".eqy")
    with open(script, "w") as handle:
        handle.write(text)
    with open(os.path.join(folder, "eqy.log"), "w") as handle:
        code = subprocess.run(["eqy", "-f", script, "-d", os.path.join(folder, "eqy")],
                              cwd=folder, stdout=handle, stderr=subprocess.STDOUT).returncode
    print("%s %s (eqy exit %d, log %s/eqy.log)" % (args.id, "equivalent" if code == 0 else
                                                  "not proved", code, folder))
    return 0 if code == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--add", action="store_true")
    draw_parser.add_argument("--unit", choices=UNITS, help="draw in this unit only")
    draw_parser.add_argument("--kind", choices=("control", "data"), default="data")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("out")
    run_parser.add_argument("clips")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run_parser.add_argument("--timeout", type=int, default=600)
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("out")
    prove_parser.add_argument("id")
    args = parser.parse_args()
    if args.command == "prove":
        return prove(args)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
