#!/usr/bin/env python3
# =============================================================================
# mutants.py : run or draw the deliberate test bugs
# =============================================================================
"""usage: mutants.py run OUTDIR CLIPDIR [JOBS]
       mutants.py prove OUTDIR ID...
       mutants.py draw COUNT control|data FILE..."""

import contextlib, os, re, shutil, subprocess, sys, threading
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.realpath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.environ.get("MUTANT_TABLE", os.path.join(ROOT, "dv/mutants/mutants.tsv"))
PROOFS = os.path.join(ROOT, "dv/mutants/proofs.tsv")
WAITING = os.path.join(ROOT, "dv/mutants/waiting.tsv")
COLUMNS = ("id", "file", "line", "old", "new", "unit", "kind", "operator", "test")
SEED = "tambaqui-md mutants"
UNIT_LISTS = ("dv/unit/units.list", "dv/cabac/unit/units.list")
CABAC_TESTS = "dv/cabac/tests/regress.list"
CABAC_BENCH = ("dv/cabac/tb/tb_cabac.f", "tb_cabac")


def read(path, columns):
    lines = [l.rstrip("\n").split("\t") for l in open(path) if l.strip() and l[0] != "#"]
    return [dict(zip(columns, fields)) for fields in lines[1:]]


def listed(folder, *paths):
    """Split lines of the run lists that exist under folder."""
    paths = [os.path.join(folder, p) for p in paths if os.path.exists(os.path.join(folder, p))]
    return [l.split() for p in paths for l in open(p) if l.strip() and l[0] != "#"]


def code(text):
    return text.split("//")[0].strip()


def sh(command, cwd, log, seconds=900):
    with open(log, "w") as handle:
        return subprocess.run(["timeout", str(seconds)] + command, cwd=cwd, stdout=handle,
                              stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL).returncode


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
def sim(filelist, top, *more):
    env = os.environ
    return (env["SIM"].split() + env.get("SIM_ARGS", "").split() + ["-f", filelist,
            env["SIM_TOP_OPT"], top] + list(more))


def listed_runs(kind, name, seed, folder, clips):
    """Runs of a test as (filelist, top, seed, plusargs...), all seeds or the one named."""
    if kind == "unit":
        runs = [r for r in listed(folder, *UNIT_LISTS) if r[0] == name]
    elif kind == "cabac":
        runs = [list(CABAC_BENCH) + [r[1], "+TEST=" + name, "+CLIPDIR=" + clips,
                "+RUNDIR=%s/%s_s%s" % (folder, name, r[1])] + r[2:]
                for r in listed(folder, CABAC_TESTS) if r[0] == name]
    else:
        lines = [l.split() for l in open(os.path.join(folder, "dv/tests/regress.list"))
                 if l[0] != "#"]
        runs = [["dv/tb/tb.f", "tb", r[1], "+TEST=" + name, "+CLIPDIR=" + clips] + r[2:]
                for r in lines if r and r[0] == name]
    return [r for r in runs if seed is None or r[2] == seed]


def test(name, folder, clips):
    """Build and run one test: pass, fail, timeout, error (crash or no result) or no-build.
    NAME is top:TEST, cabac:TEST or unit:FILELIST, with :SEED to run that seed of the list alone."""
    kind, name, *seed = name.split(":")
    runs = listed_runs(kind, name, seed[0] if seed else None, folder, clips)
    build = sim(runs[0][0], runs[0][1], *os.environ["SIM_BUILD_OPT"].split()) if runs else None
    if not build or sh(build, folder, os.path.join(folder, "build.log")) != 0:
        return "no-build"
    codes = []
    for filelist, top, seed, *plusargs in runs:
        if "+RANDINIT" in plusargs:
            randinit = "CABAC_SIM_RANDINIT" if kind == "cabac" else "SIM_RANDINIT"
            plusargs += os.environ.get(randinit, "").replace("@SEED@", seed).split()
        log = os.path.join(folder, "%s_s%s.log" % (top, seed))
        rc = sh(sim(filelist, top, os.environ["SIM_SEED_OPT"], seed, *plusargs), folder, log)
        summary = re.findall(r"^(?:\w+: )?(\d+) passed, (\d+) failed", open(log).read(), re.M)
        codes.append(rc or (0 if summary and summary[-1][0] != "0" and summary[-1][1] == "0"
                            else 1))
    if any(rc != 124 and 0 < rc < 128 for rc in codes):
        return "fail"
    return "timeout" if 124 in codes else "pass" if codes and not any(codes) else "error"


PROOF_COLUMNS = ("id", "method", "top", "boxes", "nomatch", "harness", "reason")


def rtl_files(row, folder):
    flist = "rtl/tq_cabac.f" if row["file"].startswith("rtl/cabac/") else "rtl/tq_top.f"
    return [l.strip() for l in open(os.path.join(folder, flist)) if l.startswith("rtl/")]


def prove(row, folder, jobs=4):
    """Settle a survivor from proofs.tsv: an eqy proof, a sequential miter, or a waiver."""
    proofs = {p["id"]: p for p in read(PROOFS, PROOF_COLUMNS)}
    proof = proofs.get(row["id"])
    if not proof or proof["method"] in ("waived", "known"):
        return {"waived": "waived", "known": "survived (known)"}[proof["method"]] if proof \
            else "survived"
    # A black box or cut that holds the mutated line would hide the fault from both copies
    defined = re.findall(r"^module\s+(\w+)", open(os.path.join(folder, row["file"])).read(), re.M)
    if set(defined) & set(proof["boxes"].split(",")):
        return "error (the proof cuts out the mutated module)"
    if proof["method"] == "seq":
        return seq_prove(row, folder, proof)
    top, boxes, nomatch = proof["top"], proof["boxes"].split(","), proof["nomatch"].split()
    files = rtl_files(row, folder)
    text = ""
    for side, base in (("gold", os.path.join(os.path.dirname(folder), "source")), ("gate", folder)):
        text += "[%s]\nread_slang -I %s/rtl/include %s --top %s %s\nprep -top %s\n\n" % (
            side, base, " ".join(os.path.join(base, f) for f in files), top,
            " ".join("--blackboxed-module " + box for box in boxes if box != "-"), top)
    text += "[match %s]\n" % top + "".join("gold-nomatch %s\ngate-nomatch %s\n" % (n, n)
                                          for n in nomatch if n != "-")
    text += "\n[strategy sat]\nuse sat\ndepth 2\n"
    open(os.path.join(folder, "proof.eqy"), "w").write(text)
    rc = sh(["eqy", "-f", "proof.eqy", "-d", "eqy", "-j", str(jobs)], folder, folder + "/eqy.log",
            1800)
    return "equivalent" if rc == 0 else "timeout (proof)" if rc == 124 else "survived"


# -----------------------------------------------------------------------------
# Sequential miter: both copies from one reset, proved by ABC's dprove
# -----------------------------------------------------------------------------
# Each copy of the top is flattened. An instance of a module named in boxes is
# cut out: its outputs become inputs that both copies share, and its inputs
# become outputs that are compared, so that equal inputs of the box stand for
# equal outputs. Every register starts at zero in both copies, reset is low in
# the first cycle and free after it, and every output is compared in every
# cycle outside reset (the inputs of a cut module in reset too). A harness (dv/mutants/harness/) may name env_ok, the
# rule that the inputs of a cycle keep, and mask_PORT, the cycles in which
# output PORT is compared; it reads the inputs by name and each copy's outputs
# as gold_PORT and gate_PORT. Once env_ok has been low, nothing is compared.
#
# A row that names registers in nomatch gets a speculatively reduced miter
# instead. Every other register of the mutated copy is taken to equal the
# register of the same name in the design, and is read from it, and the miter
# gains a check that the next values of each such pair agree in every cycle
# that is still compared. This is needed where a register may differ only in
# states in which it is not read (a reset value that is loaded before use),
# because induction cannot merge the registers that depend on it and PDR
# then has to learn every pair's equality on its own. A wrong guess makes
# a check fail, so it can cost a proof but never give one.
def side_script(side, base, files, top, boxes, uncut=None):
    if "rtl/cabac/tq_cabac.v" in files:
        lines = ["read_slang -I %s/rtl/include %s --top %s %s" % (
            base, " ".join(os.path.join(base, f) for f in files), top,
            " ".join("--blackboxed-module " + box for box in boxes))]
    else:
        # The Verilog-2005 frontend builds a part-select write of the working set
        # as a short shift, where read_slang's negative shift amount maps to a
        # shifter over the whole range. Modules are elaborated only as needed.
        cut = [f for f in files if os.path.basename(f)[:-2] in boxes]
        lines = ["read_verilog -defer -I %s/rtl/include %s" % (
            base, " ".join(os.path.join(base, f) for f in files if f not in cut))]
        lines += ["read_verilog -lib -I %s/rtl/include %s" % (base, os.path.join(base, f))
                  for f in cut]
    lines += ["hierarchy -top %s" % top, "proc", "flatten"]
    lines += ["write_json %s" % uncut] if uncut else []
    lines += ["expose -evert -sep __ t:%s" % box for box in boxes]
    lines += ["select -clear", "rename %s tq_%s" % (top, side), "design -stash %s" % side]
    return "\n".join(lines) + "\n"


def ports(json_file, module):
    import json
    found = json.load(open(json_file))["modules"][module]["ports"]
    return [(name, port["direction"], len(port["bits"])) for name, port in found.items()]


def ident(name):
    """A Verilog name for a port, escaped where the cut gave it dots or brackets."""
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else "\\%s " % name


def miter_text(top_ports, env_ports, uncut):
    width = lambda n: "[%d:0] " % (n - 1) if n > 1 else ""
    ins = [(n, w) for n, d, w in top_ports if d == "input"]
    outs = [(n, w) for n, d, w in top_ports if d == "output"]
    text = "module tq_seq_miter (\n%s,\n    output bad\n);\n" % ",\n".join(
        "    input %s%s" % (width(w), ident(n)) for n, w in ins)
    for n, w in outs:
        text += "  wire %s%s, %s;\n" % (width(w), ident("gold_" + n), ident("gate_" + n))
    for side in ("gold", "gate"):
        text += "  tq_%s u_%s (\n%s\n  );\n" % (side, side, ",\n".join(
            ["      .%s(%s)" % (ident(n), ident(n)) for n, _ in ins] +
            ["      .%s(%s)" % (ident(n), ident(side + "_" + n)) for n, _ in outs]))
    names = {n for n, _, _ in env_ports}
    masks = {n[5:] for n in names if n.startswith("mask_")}
    unknown = names - {n for n, _ in ins} - {"gold_" + n for n, _ in outs} - {
        "gate_" + n for n, _ in outs} - {"mask_" + n for n in masks} - {"env_ok"}
    if unknown or masks - {n for n, _ in outs}:
        sys.exit("harness ports that name no port of the top: %s" % sorted(
            unknown | (masks - {n for n, _ in outs})))
    for n in sorted(masks):
        text += "  wire %s;\n" % ident("mask_" + n)
    text += "  wire env_ok;\n"
    if env_ports:
        text += "  tq_seq_env u_env (\n%s\n  );\n" % ",\n".join(
            "      .%s(%s)" % (ident(n), ident(n)) for n, _, _ in env_ports)
    if "env_ok" not in names:
        text += "  assign env_ok = 1'b1;\n"
    text += "  reg started = 1'b0;\n  reg broken = 1'b0;\n"
    text += "  wire keep = env_ok && (started || !rst_n);\n"
    text += "  always @(posedge clk) begin\n    started <= 1'b1;\n"
    text += "    broken  <= broken || !keep;\n  end\n"
    # The inputs of a cut module are compared in reset too, because a RAM keeps
    # what it is given then.
    for group, names in (("differ", [n for n, _ in outs if n in uncut]),
                         ("differ_box", [n for n, _ in outs if n not in uncut])):
        text += "  wire %s = %s;\n" % (group, " ||\n      ".join(
            ["(%s(%s != %s))" % ("%s && " % ident("mask_" + n) if n in masks else "",
                                 ident("gold_" + n), ident("gate_" + n)) for n in names]
            or ["1'b0"]))
    text += "  assign bad = !broken && keep && (rst_n && differ || differ_box);\nendmodule\n"
    return text


def flop_names(module):
    """Each flop of the two copies by side, register name and bit."""
    names, readers = {}, {}
    for name, net in module["netnames"].items():
        for i, b in enumerate(net["bits"]):
            if not net.get("hide_name") and isinstance(b, int):
                names.setdefault(b, []).append((name, i))
    for cell in module["cells"].values():
        for port, bits in cell["connections"].items():
            if cell["port_directions"].get(port) == "input":
                for b in bits:
                    readers.setdefault(b, []).append(cell)
    flops = {}
    for _, cell in sorted(module["cells"].items()):
        if cell["type"] != "$_DFF_P_":
            continue
        q = cell["connections"]["Q"][0]
        # a register with reset is named after the reset mux that async2sync adds
        found = names.get(q) or [n for c in readers.get(q, []) if c["type"] == "$_MUX_"
                                 for n in names.get(c["connections"]["Y"][0], [])]
        for name, i in found:
            side, _, reg = name.partition(".")
            if side in ("u_gold", "u_gate"):
                flops.setdefault((side, reg, i), cell)
    return flops


def speculate(source, target, nomatch):
    """Write the speculatively reduced miter, or return why it cannot be built."""
    import json
    design = json.load(open(source))
    module = design["modules"]["tq_seq_miter"]
    cells, nets = module["cells"], module["netnames"]
    flops = flop_names(module)
    regs = {reg.split("[")[0] for side, reg, _ in flops}
    if set(nomatch) - regs:
        return "nomatch names no register: %s" % " ".join(sorted(set(nomatch) - regs))

    # pairs by name, each gate flop once and none that a nomatch name reaches
    held = {id(cell) for (side, reg, _), cell in flops.items() if reg.split("[")[0] in nomatch}
    pairs, seen, unmatched = [], set(), set()
    for (side, reg, i), gate in sorted(flops.items(), key=lambda f: f[0]):
        gold = flops.get(("u_gold", reg, i))
        if side != "u_gate" or id(gate) in seen:
            continue
        if gold and id(gate) not in held and id(gold) not in held:
            seen.add(id(gate))
            pairs.append((gold, gate))
        else:
            unmatched.add(reg)
    swap = {gate["connections"]["Q"][0]: gold["connections"]["Q"][0] for gold, gate in pairs}
    for cell in cells.values():
        for port, bits in cell["connections"].items():
            if cell["port_directions"].get(port) == "input":
                cell["connections"][port] = [swap.get(b, b) for b in bits]
    for port in module["ports"].values():
        if port["direction"] == "output":
            port["bits"] = [swap.get(b, b) for b in port["bits"]]

    # a check on the next values of every pair while the miter still compares
    last = [max(b for bits in [n["bits"] for n in nets.values()] + [
        p for c in cells.values() for p in c["connections"].values()]
        for b in bits if isinstance(b, int))]

    def add(kind, **inputs):
        last[0] += 1
        cells["spec_%d" % last[0]] = {
            "hide_name": 1, "type": kind, "parameters": {}, "attributes": {},
            "port_directions": dict({p: "input" for p in inputs}, Y="output"),
            "connections": dict(inputs, Y=[last[0]])}
        return last[0]

    checks = [add("$_XOR_", A=gold["connections"]["D"], B=gate["connections"]["D"])
              for gold, gate in pairs if gold["connections"]["D"] != gate["connections"]["D"]]
    if not checks or "keep" not in nets or "broken" not in nets:
        return "no register pairs to check"
    differ = checks[0]
    for check in checks[1:]:
        differ = add("$_OR_", A=[differ], B=[check])
    live = add("$_AND_", A=nets["keep"]["bits"], B=[add("$_NOT_", A=nets["broken"]["bits"])])
    bad = add("$_OR_", A=module["ports"]["bad"]["bits"], B=[add("$_AND_", A=[live], B=[differ])])
    nets["bad_outputs"] = {"hide_name": 0, "bits": module["ports"]["bad"]["bits"],
                           "attributes": {}}
    module["ports"]["bad"]["bits"] = nets["bad"]["bits"] = [bad]
    json.dump(design, open(target, "w"))
    with open(os.path.join(os.path.dirname(target), "pairs.txt"), "w") as handle:
        handle.write("%d flop pairs, %d checked\nnot matched: %s\n" % (
            len(pairs), len(checks), " ".join(sorted(unmatched))))
    return None


def seq_build(row, folder, proof):
    """Write the miter of a row as seq/miter.aig, or return why it could not be built."""
    source = os.path.join(os.path.dirname(folder), "source")
    top, files = proof["top"], rtl_files(row, folder)
    boxes = [b for b in proof["boxes"].split(",") if b != "-"]
    work = os.path.join(folder, "seq")
    os.makedirs(work, exist_ok=True)
    harness = proof["harness"] if proof["harness"] != "-" else None
    script = side_script("gold", source, files, top, boxes, "%s/uncut.json" % work)
    script += "design -load gold\n"
    script += "write_json %s/gold.json\n" % work
    if harness:
        script += "design -reset\nread_verilog -sv %s\nhierarchy -top tq_seq_env\nproc\n" % (
            os.path.join(source, harness))
        script += "write_json %s/env.json\n" % work
    open(os.path.join(work, "ports.ys"), "w").write(script)
    if sh(["yosys", "-q", "ports.ys"], work, os.path.join(work, "ports.log")) != 0:
        return "error (miter ports)"
    env = ports(os.path.join(work, "env.json"), "tq_seq_env") if harness else []
    uncut = {name for name, _, _ in ports(os.path.join(work, "uncut.json"), top)}
    open(os.path.join(work, "miter.v"), "w").write(
        miter_text(ports(os.path.join(work, "gold.json"), "tq_gold"), env, uncut))
    script = side_script("gold", source, files, top, boxes)
    script += side_script("gate", folder, files, top, boxes)
    script += "design -copy-from gold -as tq_gold tq_gold\n"
    script += "design -copy-from gate -as tq_gate tq_gate\n"
    script += "read_verilog -sv miter.v %s\n" % (os.path.join(source, harness) if harness else "")
    script += "\n".join(("hierarchy -top tq_seq_miter", "proc", "flatten", "memory_map",
                         "opt_clean", "async2sync", "techmap", "dffunmap",
                         "opt_clean", "setundef -undriven -zero", "setundef -init -zero")) + "\n"
    nomatch = [n for n in proof["nomatch"].split() if n != "-"]
    if nomatch:
        script += "write_json miter.json\n"
    else:
        script += "aigmap\nwrite_aiger -zinit miter.aig\n"
    open(os.path.join(work, "miter.ys"), "w").write(script)
    if sh(["yosys", "-q", "miter.ys"], work, os.path.join(work, "miter.log")) != 0:
        return "error (miter build)"
    if nomatch:
        failed = speculate(os.path.join(work, "miter.json"), os.path.join(work, "spec.json"),
                           nomatch)
        if failed:
            return "error (%s)" % failed
        open(os.path.join(work, "spec.ys"), "w").write(
            "read_json spec.json\nhierarchy -top tq_seq_miter\nopt_clean\naigmap\n"
            "write_aiger -zinit miter.aig\n")
        if sh(["yosys", "-q", "spec.ys"], work, os.path.join(work, "spec.log")) != 0:
            return "error (reduced miter build)"
    return None


# The reduced miter of the register file takes some 15 GB to build, so one
# reduced miter is built at a time
REDUCE_LOCK = threading.Lock()


def seq_prove(row, folder, proof, seconds=1200):
    reduced = proof["nomatch"] != "-"
    with REDUCE_LOCK if reduced else contextlib.nullcontext():
        failed = seq_build(row, folder, proof)
    if failed:
        return failed
    work = os.path.join(folder, "seq")
    # PDR gets the proof's time less a minute for BMC and induction, in place of
    # its own 60 s, because a proof that must pass a whole record of 56 beats
    # takes it over 100 frames.
    command = "read_aiger miter.aig; print_stats; dprove -T %d" % (seconds - 60)
    rc = sh(["yosys-abc", "-c", command], work, os.path.join(work, "dprove.log"), seconds)
    log = open(os.path.join(work, "dprove.log")).read()
    if rc == 0 and "Networks are equivalent" in log:
        return "equivalent"
    if rc == 0 and ("NOT EQUIVALENT" in log.upper() or " was asserted in frame " in log):
        return "survived"
    return "timeout (proof)" if rc == 124 else "undecided (proof)"


def mutate(row, out, clips, jobs=4, proof_only=False):
    folder = os.path.join(out, row["id"])
    shutil.rmtree(folder, ignore_errors=True)
    for part in ("rtl", "dv"):
        shutil.copytree(os.path.join(out, "source", part), os.path.join(folder, part))
    if "file" in row:
        path = os.path.join(folder, row["file"])
        lines = open(path).read().split("\n")
        number = int(row["line"]) - 1
        if number >= len(lines) or code(lines[number]) != row["old"]:
            moved = [str(i + 1) for i, text in enumerate(lines) if code(text) == row["old"]]
            return "line gone" + (" (text on line %s)" % ", ".join(moved) if moved else "")
        lines[number] = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
        lines[number] += row["new"]
        open(path, "w").write("\n".join(lines))
    if proof_only:
        return prove(row, folder, jobs)
    result = test(row["test"], folder, clips)
    if "file" not in row:
        return result
    result = {"fail": "killed", "pass": "survived"}.get(result, result)
    return prove(row, folder, jobs) if result == "survived" else result


def run(out, clips, jobs=2):
    units = os.environ.get("MUTANT_UNITS", "all").split(",")
    # A unit's rows join the full run once its own tests pass
    waiting = {w["unit"]: w["reason"] for w in read(WAITING, ("unit", "reason"))}
    rows = [row for row in read(TABLE, COLUMNS) if row["unit"] in units
            or "all" in units and row["unit"] not in waiting]
    for unit in sorted(waiting) if "all" in units else []:
        print("not run: %s, %s" % (unit, waiting[unit]))
    out, clips = os.path.realpath(out), os.path.realpath(clips)

    # Rows copy this snapshot, so that edits made during the run do not reach them
    shutil.rmtree(os.path.join(out, "source"), ignore_errors=True)
    for part in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(out, "source", part))
    tests = sorted({row["test"] for row in rows})

    # Rows that end in an equivalence proof take longest, so they start first.
    # Every test must pass on the unchanged RTL before its rows count, and the
    # clean runs go alongside the rows rather than ahead of them.
    proofs = {p["id"] for p in read(PROOFS, PROOF_COLUMNS) if p["method"] != "waived"}
    order = sorted(range(len(rows)), key=lambda i: rows[i]["id"] not in proofs)
    with ThreadPoolExecutor(int(jobs)) as pool:
        # A proof splits into thousands of small runs; it may use every job,
        # because the other rows are done long before it.
        futures = {i: pool.submit(mutate, rows[i], out, clips, max(4, int(jobs))) for i in order}
        clean = {t: pool.submit(mutate, {"id": "clean_" + re.sub(r"\W", "_", t), "test": t},
                                out, clips) for t in tests}
        clean = {t: f.result() for t, f in clean.items()}
        results = [futures[i].result() if clean[row["test"]] == "pass"
                   else "test %s on clean RTL" % clean[row["test"]]
                   for i, row in enumerate(rows)]
    with open(os.path.join(out, "results.tsv"), "w") as handle:
        for row, result in zip(rows, results):
            line = "%-4s %-6s %-8s %-30s %s" % (row["id"], row["unit"], row["kind"], row["test"],
                                                result)
            handle.write(line + "\n")
            print(line)
    print(", ".join("%s %d" % (r, results.count(r)) for r in sorted(set(results))))
    # At most two rows of each block (the engine, the coder) may stand waived
    good = sum(r in ("killed", "equivalent") for r in results)
    for coder in (False, True):
        good += min(2, sum(r == "waived" and row["file"].startswith("rtl/cabac/") == coder
                           for row, r in zip(rows, results)))
    # A survivor listed as a known issue is counted apart and does not fail the run
    known = results.count("survived (known)")
    print("%d passed, %d failed, %d known" % (good, len(results) - good - known, known))
    return 0 if good + known == len(results) else 1


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
CONTROL = re.compile(r"state|valid|ready|busy|start|done|req|ack|grant|count|ptr|phase|issue|"
                     r"pend|flush|abort|commit|stall|full|empty|credit|last|first|enable|_en\b|"
                     r"_we\b|sel|index|slot|free|hold|run|drop|wait|rst_n")
SKIP = re.compile(r"(module|endmodule|input|output|localparam|parameter|integer|genvar|for\b|"
                  r"end|begin|case|generate|always|initial|function|task|else$|else begin|"
                  r"default|[`)(./*])")
ASSIGN = re.compile(r"(?<![=!<>])(<=|=)(?!=)")
RELATIONS = ("lt_to_le", "le_to_lt", "gt_to_ge", "ge_to_gt")
OPERATORS = (
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("land_to_lor", r"&&", "||"),
    ("lor_to_land", r"\|\|", "&&"),
    ("and_to_or", r"(?<=[\w)\]]) & (?=[\w(~{!])", " | "),
    ("or_to_and", r"(?<=[\w)\]]) \| (?=[\w(~{!])", " & "),
    ("add_to_sub", r"(?<=[\w)\]]) \+ (?=[\w({])", " - "),
    ("sub_to_add", r"(?<=[\w)\]]) - (?=[\w({])", " + "),
    ("lt_to_le", r"(?<=[\w)\]]) < (?=[\w(])", " <= "),
    ("le_to_lt", r"(?<=[\w)\]]) <= (?=[\w(])", " < "),
    ("gt_to_ge", r"(?<=[\w)\]]) > (?=[\w(])", " >= "),
    ("ge_to_gt", r"(?<=[\w)\]]) >= (?=[\w(])", " > "),
    ("index_shift", r"(?<=\w)\[(\d+)\]",
     lambda m: "[%d]" % (int(m[1]) - 1 if int(m[1]) > 0 else 1)),
    ("const_plus_one", r"\b(\d+)'d(\d+)\b", lambda m: "%s'd%d" % (
        m[1], int(m[2]) + 1 if int(m[2]) + 1 < 1 << int(m[1]) else int(m[2]) - 1)),
    ("cond_invert", r"^((?:else )?if )\((.*)\)( begin)?$", r"\1(!(\2))\3"),
    ("reset_value", r"1'b0|1'b1|(?<=')d0\b", lambda m: {"1'b0": "1'b1", "1'b1": "1'b0"}.get(
        m[0], "d1")),
)


def fault(name, pattern, replacement, text, in_reset):
    """Apply one operator at its first fit in the expression, or return None."""
    assign = None if text.startswith(("if ", "else ")) else ASSIGN.search(text)
    if name == "reset_value" and not (in_reset and assign):
        return None
    for match in re.finditer(pattern, text):
        depth = text[:match.start()].count("(") - text[:match.start()].count(")")
        if assign and match.start() < assign.end() or name in RELATIONS and depth < 1:
            continue
        if name == "cond_invert" and match[2].count("(") != match[2].count(")"):
            return None
        new = match.expand(replacement) if isinstance(replacement, str) else replacement(match)
        return text[:match.start()] + new + text[match.end():]
    return None


def shuffled(items, salt):
    """Order items by shuf, fed a fixed byte stream so that a draw can be repeated."""
    source = os.path.join(ROOT, "build", "mutants.seed")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    open(source, "w").write(("%s %s\n" % (SEED, salt)) * 20000)
    order = subprocess.run(["shuf", "--random-source=" + source], capture_output=True, text=True,
                           input="".join("%d\n" % i for i in range(len(items)))).stdout.split()
    return [items[int(i)] for i in order]


def draw(count, kind, *files):
    """Add COUNT rows of one kind on lines of FILES that no row holds yet."""
    rows = read(TABLE, COLUMNS)
    taken = {(r["file"], r["line"]) for r in rows} | {(r["file"], r["old"]) for r in rows}
    benches = [r[0] for r in listed(ROOT, *UNIT_LISTS)]
    lines = []
    for name in files:
        in_reset = False
        for number, raw in enumerate(open(os.path.join(ROOT, name)), 1):
            text = code(raw)
            in_reset = in_reset and not text.startswith("end")
            if text == "if (!rst_n) begin":
                in_reset = True
                continue
            assign = ASSIGN.search(text)
            if assign and not text.startswith(("if ", "else ")):
                target = text[:assign.start()]
            else:
                target = text
            if (not text or SKIP.match(text) or (name, str(number)) in taken
                    or (name, text) in taken
                    or ("control" if in_reset or CONTROL.search(target) else "data") != kind):
                continue
            ops = [(op[0], fault(*op, text, in_reset)) for op in OPERATORS]
            ops = [op for op in ops if op[1] and op[1] != text]
            if ops:
                lines.append((name, number, text, ops))
    first = 1 + max(int(r["id"][1:]) for r in rows)
    added = []
    for name, number, text, ops in shuffled(lines, "%d %s" % (first, kind))[:int(count)]:
        operator, new = shuffled(ops, "%s %d" % (name, number))[0]
        bench = [b for b in benches if name in open(os.path.join(ROOT, b)).read()]
        coder = name.startswith("rtl/cabac/")
        unit = "_".join(os.path.basename(name)[3:-2].split("_")[:2 if coder else 1])
        top = "cabac:rand_records" if coder else "top:rand_inter"
        added.append(["m%02d" % (first + len(added)), name, str(number), text, new, unit, kind,
                      operator, "unit:" + bench[0] if bench else top])
    with open(TABLE, "a") as handle:
        handle.writelines("\t".join(row) + "\n" for row in added)
    print("\n".join("\t".join(row) for row in added))


def prove_only(out, *ids):
    """Apply each named row and run its proof alone, without its test."""
    rows = [row for row in read(TABLE, COLUMNS) if row["id"] in ids]
    out = os.path.realpath(out)
    shutil.rmtree(os.path.join(out, "source"), ignore_errors=True)
    for part in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(out, "source", part))
    results = [mutate(row, out, None, 4, True) for row in rows]
    for row, result in zip(rows, results):
        print("%-4s %-10s %s" % (row["id"], row["unit"], result))
    return 0 if all(r in ("equivalent", "waived") for r in results) and results else 1


if __name__ == "__main__":
    if len(sys.argv) < 3 or sys.argv[1] not in ("run", "prove", "draw"):
        sys.exit(__doc__)
    sys.exit({"run": run, "prove": prove_only, "draw": draw}[sys.argv[1]](*sys.argv[2:]))
