#!/usr/bin/env python3
"""Deliberate one-line RTL faults (mutants) for judging the testbench.

draw N    appends N rows to dv/mutants.tsv: lines drawn once with shuf,
          half in control logic, each fault taken from OPERATORS
run       applies every row of the units listed in dv/mutants_units.txt to
          a copy of the tree, alone or with other rows behind a run-time
          selector, and runs the row's test against it; a row with the
          status equivalent is proved by sby instead
"""
import argparse
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
UNITS = os.path.join(ROOT, "dv", "mutants_units.txt")
# wall-clock limit of one test run, far above the cycle watchdog of every test
SECONDS = 900
# wall-clock limit of one equivalence proof, so that a stalled engine fails the row
PROOF_SECONDS = 3600
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\tstatus\tnote"

# fixed operator list, tried in order; the first that applies to a line is used
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r">>>", ">>"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r" \+ 1\b", " + 2"),
    (r" - 1\b", " - 2"),
    (r"(?<![+])\+(?![+:=])", "-"),
    (r"(?<![-])-(?![-:>=])", "+"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r"\^", "|"),
]

CONTROL = re.compile(
    r"\b(valid|sof|restart|cut_after|framed|state|count|seq|commit|ready|rst_n|"
    r"presetn|request|lock|pending|run|window|enable|psel|penable|pwrite|"
    r"pready|pslverr)\w*"
)
SKIP = re.compile(r"^\s*(//|module|endmodule|input|output|import|parameter|localparam|"
                  r"typedef|end|begin|else\s*$|\)|;|`|logic|wire|reg|bit|int|genvar|"
                  r"for \(|assert|cover|assume)|begin\s*:\s*g_")
BRANCH = re.compile(r"^\s*(if|else if|case|unique case|priority case)\b|\?")

UNIT_FILES = {
    "ingress": ["rtl/trg_ingress.sv", "rtl/trg_ingress_lfsr.sv", "rtl/trg_lfsr_jump.sv"],
    "pilot_est": ["rtl/trg_pilot_est.sv", "rtl/trg_pilot_est_product.sv",
                  "rtl/trg_pilot_est_slope.sv", "rtl/trg_cordic.sv"],
    "fo_track": ["rtl/trg_fo_track.sv", "rtl/trg_nco.sv", "rtl/trg_fo_loop.sv",
                 "rtl/trg_fo_lanes.sv"],
    "interp": ["rtl/trg_interp.sv", "rtl/trg_interp_group.sv"],
    "bps": ["rtl/trg_bps.sv", "rtl/trg_bps_lane.sv", "rtl/trg_bps_group.sv",
            "rtl/trg_bps_window.sv", "rtl/trg_bps_pick.sv"],
    "slip": ["rtl/trg_slip.sv", "rtl/trg_slip_pkg.sv", "rtl/trg_slip_step.sv",
             "rtl/trg_slip_carry.sv", "rtl/trg_slip_pilot.sv", "rtl/trg_slip_decide.sv",
             "rtl/trg_slip_quad.sv"],
    "comp": ["rtl/trg_comp.sv", "rtl/trg_comp_group.sv", "rtl/trg_comp_power.sv"],
    "csr": ["rtl/trg_csr.sv", "rtl/trg_csr_lock.sv"],
}


def outside_brackets(code):
    depth = 0
    mask = []
    for ch in code:
        if ch == "[":
            depth += 1
        mask.append(depth == 0)
        if ch == "]":
            depth = max(0, depth - 1)
    return mask


def mutate(text):
    code = text.split("//")[0]
    mask = outside_brackets(code)
    for pattern, repl in OPERATORS:
        for match in re.finditer(pattern, code):
            if all(mask[match.start():match.end() or match.start() + 1]):
                new_code = code[:match.start()] + repl + code[match.end():]
                return code, new_code
    return None


def candidates():
    rows = []
    for unit, files in UNIT_FILES.items():
        for path in files:
            full = os.path.join(ROOT, path)
            if not os.path.exists(full):
                continue
            with open(full) as f:
                for number, line in enumerate(f, 1):
                    if SKIP.match(line) or not line.strip():
                        continue
                    if mutate(line) is None:
                        continue
                    kind = "control" if CONTROL.search(line) or BRANCH.search(line) else "data"
                    rows.append((unit, path, number, kind))
    return rows


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as f:
        lines = [l for l in f.read().splitlines() if not l.startswith("#")]
    return [dict(zip(HEADER.split("\t"), l.split("\t"))) for l in lines[1:] if l]


def shuf(items, count):
    text = "\n".join("\t".join(map(str, i)) for i in items) + "\n"
    out = subprocess.run(["shuf", "-n", str(count)], input=text, capture_output=True,
                         text=True, check=True).stdout
    return [l.split("\t") for l in out.splitlines()]


def draw(count, test):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidates() if (c[1], str(c[2])) not in taken]
    control = [c for c in pool if c[3] == "control"]
    data = [c for c in pool if c[3] == "data"]
    picked = shuf(control, count // 2) + shuf(data, count - count // 2)
    next_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
    with open(TABLE, "a") as f:
        if not rows:
            f.write(HEADER + "\n")
        for unit, path, number, kind in picked:
            with open(os.path.join(ROOT, path)) as src:
                line = src.read().splitlines()[int(number) - 1]
            old, new = mutate(line)
            f.write("\t".join([f"M{next_id:02d}", unit, path, number, kind,
                               old.strip(), new.strip(), test, "open", ""]) + "\n")
            next_id += 1


# A row is found by its text, so that edits elsewhere in the file do not lose
# it. Where the text occurs more than once the occurrence nearest to the
# recorded line is taken.
def locate(row, lines):
    code = [l.split("//")[0].strip() for l in lines]
    hits = [i for i, c in enumerate(code) if c == row["old"]]
    if not hits:
        return None
    return min(hits, key=lambda i: abs(i + 1 - int(row["line"])))


# Rows of one lane count share one model where their line allows it: the
# copy holds every such fault behind a test of trg_mutant_pkg::active, which
# the plusarg +MUTANT=n sets, and each row runs its test with its own number.
# Statements, if conditions, continuous assignments and fields of an
# assignment pattern qualify, also where the statement spans several lines.
# Any other line, or one that the copy does not elaborate with, builds a
# model of its own.
SELECT_PKG = """package trg_mutant_pkg;
  function automatic int requested();
    int id;
    if (!$value$plusargs("MUTANT=%d", id)) id = 0;
    return id;
  endfunction
  int active = requested();
endpackage
"""


def condition(code):
    match = re.match(r"((?:end\s+)?(?:else\s+)?if\s*)\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return match.group(1), code[match.end():index], code[index + 1:]
    return None


def selectable(old, new, number):
    on = f"(trg_mutant_pkg::active == {number})"
    old_if, new_if = condition(old), condition(new)
    if old_if and new_if and old_if[0] == new_if[0] and old_if[2] == new_if[2]:
        head, cond_old, rest = old_if
        cond_new = new_if[1]
        return f"{head}(({on} && ({cond_new})) || (!{on} && ({cond_old}))){rest}"
    pattern = re.compile(r"assign\s+([^=]+?)\s*=(?!=)\s*(.*);$")
    old_assign, new_assign = pattern.match(old), pattern.match(new)
    if old_assign and new_assign and old_assign.group(1) == new_assign.group(1):
        return f"assign {old_assign.group(1)} = {on} ? ({new_assign.group(2)}) : ({old_assign.group(2)});"
    words = re.compile(r"\b(begin|end|endcase|case|fork|join)\b")
    field = re.compile(r"([A-Za-z_]\w*)\s*:(?!:)\s*([^;]+?)\s*(,?)$")
    old_field, new_field = field.fullmatch(old), field.fullmatch(new)
    if (old_field and new_field and old_field.group(1) == new_field.group(1)
            and old_field.group(3) == new_field.group(3) and not words.search(old + " " + new)):
        return (f"{old_field.group(1)}: {on} ? ({new_field.group(2)}) : ({old_field.group(2)})"
                f"{old_field.group(3)}")
    statement = re.compile(r"(return\b|if\s*\(|(?!(assign|localparam|parameter|logic|wire|"
                           r"typedef|for|case|default)\b)[\w{][^;]*?(<=|(?<![=!<>])=(?!=))).*;$")
    label = re.compile(r"^[\w']+\s*:(?!:)")
    for code in (old, new):
        if not statement.match(code.removeprefix("else ")) or words.search(code) or label.match(code):
            return None
    if old.startswith("else ") and not old.startswith("else if") and new.startswith("else "):
        return f"else if ({on}) begin {new[5:]} end else begin {old[5:]} end"
    if old.startswith("else") or new.startswith("else"):
        return None
    return f"if ({on}) begin {new} end else begin {old} end"


# A line ending in an operator, a comma or an opening bracket is continued
# on the next one. A bare case label also ends in a colon but starts a new
# statement.
CONTINUED = re.compile(r"[-+*/%&|^~!?:,=<>({\[]$")
CASE_LABEL = re.compile(r"[\w']+\s*:$")


def balanced(code):
    return all(code.count(a) == code.count(b) for a, b in ("()", "[]", "{}"))


# The lines of a row's fault and their text behind the selector: the line
# itself where it selects alone, else the whole statement it belongs to,
# which is written on its first line with the others left empty.
def selection(row, lines, index):
    number = int(row["id"][1:])
    text = selectable(row["old"], row["new"], number)
    if text:
        return index, index, text
    code = [l.split("//")[0].strip() for l in lines]
    start = index
    while (start > 0 and CONTINUED.search(code[start - 1])
           and not CASE_LABEL.fullmatch(code[start - 1])):
        start -= 1
    end = index
    while not code[end].endswith(";"):
        end += 1
        if end >= len(code) or end - start > 20 or not code[end]:
            return None
    if start == end:
        return None
    old = " ".join(code[start:end + 1])
    new = " ".join(row["new"] if i == index else code[i] for i in range(start, end + 1))
    if not balanced(old) or not balanced(new):
        return None
    text = selectable(old, new, number)
    return (start, end, text) if text else None


def apply(row, archive, work):
    extract(archive, work)
    target = os.path.join(work, row["file"])
    if not os.path.isfile(target):
        return None
    with open(target) as f:
        lines = f.read().split("\n")
    index = locate(row, lines)
    if index is None:
        return None
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(target, "w") as f:
        f.write("\n".join(lines))
    return index + 1


# test field: test[:seed[:lanes[:plusargs]]], plusargs separated by commas
def test_of(row):
    fields = row["test"].split(":")
    return (fields[0], fields[1] if len(fields) > 1 else "1",
            int(fields[2]) if len(fields) > 2 else 16,
            " ".join(fields[3].split(",")) if len(fields) > 3 else "+WORDS=512")


# An equivalence proof of the unmutated and the mutated tree by sby with the
# configuration dv/equiv/NAME.sby, for the test field sby:NAME. A
# configuration that does not read the mutated file from the mutated tree
# would prove nothing about the fault, so its proof is not started and the
# row stays unproved.
def proof_line(row, base, work):
    name = row["test"].split(":", 1)[1]
    with open(os.path.join(base, "dv", "equiv", f"{name}.sby")) as f:
        config = f.read()
    if "GATE/" + row["file"] not in config:
        with open(work + ".out", "w") as f:
            f.write(f"sby:{name} does not read GATE/{row['file']}\n")
        return "\t@true\n"
    with open(f"{work}.sby", "w") as f:
        f.write(config.replace("GOLD", base).replace("GATE", work))
    command, problem = sby_command(f"{work}.sby")
    if command is None:
        with open(work + ".out", "w") as f:
            f.write(f"sby --dumptasks {work}.sby failed\n{problem}\n")
        return "\t@true\n"
    return (f"\t-cd {os.path.dirname(work)} && {{ timeout -k 30 {PROOF_SECONDS} {command} "
            f"> {work}.out 2>&1; echo \"sby exit status $$?\" >> {work}.out; }}\n")


# Each task of an sby configuration runs in a sby of its own, one process at
# a time and outside the job server. Once an engine has failed, sby keeps the
# job slot of the engine that it stops, and a later task of the same sby
# then waits for a slot forever. A configuration whose tasks cannot be listed
# gets no command, because a single sby over its tasks could stall that way.
def sby_command(config):
    try:
        listed = subprocess.run(["sby", "--dumptasks", config], capture_output=True,
                                text=True)
    except OSError as error:
        return None, str(error)
    if listed.returncode != 0:
        return None, listed.stderr.strip()
    tasks = listed.stdout.split() or [""]
    runs = [f"env -u MAKEFLAGS -u MFLAGS sby -j 1 -f -d {config}.d{'_' + task if task else ''} "
            f"{config} {task} || status=1" for task in tasks]
    return f"sh -c 'status=0; {'; '.join(runs)}; exit $$status'", ""


# Proved means that every DONE line of sby, one for each task, reports a
# pass and that it exited with status 0. A failure, an error, an undecided
# result, a crash or a time-out leaves the row unproved.
def proof_verdict(out):
    lines = tail(out, 10**6)
    done = [l for l in lines if " DONE " in l]
    status = [l for l in lines if l.startswith("sby exit status ")]
    proved = (bool(done) and all("DONE (PASS" in l for l in done)
              and status == ["sby exit status 0"])
    verdict = "proved equivalent" if proved else "not proved equivalent"
    if status and status[-1] in ("sby exit status 124", "sby exit status 137"):
        verdict += f" (time-out after {PROOF_SECONDS} s)"
    return proved, verdict


def verdict(out):
    try:
        with open(out) as f:
            lines = f.read().splitlines()
    except OSError:
        return "no result"
    line = next((l for l in lines if l.startswith(("pass ", "FAIL "))), None)
    if line is None:
        return "no result"
    if line.startswith("pass "):
        return "survived"
    detail = line.split(": ", 1)[1] if ": " in line else ""
    if detail.startswith("time-out"):
        return "timeout"
    if detail.startswith(("crash", "no log", "no verdict")):
        return "crash"
    return "killed"


def run_make(makefile, build, jobs):
    command = ["make", "-s", "-f", makefile]
    if "jobserver" not in os.environ.get("MAKEFLAGS", ""):
        command.append(f"-j{jobs}")
    subprocess.run(command, cwd=build, check=False)


def extract(archive, work):
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    subprocess.run(["tar", "-x", "-C", work], input=archive, check=True)


def run_line(label, model, test, out, extra=""):
    name, seed, lanes, args = test
    return (f"\t@echo '{label} {model}/build/l{lanes}/Vtb +TEST={name} +SEED={seed} {args} "
            f"{extra}' | python3 {model}/scripts/verdict.py {model}/logs --jobs 1 "
            f"--seconds {SECONDS} > {out} 2>&1 || true\n")


def build_line(model, lanes, cache):
    return (f"\t+-$(MAKE) -C {model} -s {model}/build/l{lanes}/Vtb BUILD={model}/build "
            f"DV_CACHE_DIR={cache} > {model}/l{lanes}.out 2>&1\n")


def write_make(path, targets):
    with open(path, "w") as f:
        names = [name for name, _, _ in targets]
        f.write("all: " + " ".join(names) + "\n.PHONY: all " + " ".join(names) + "\n")
        for name, depends, recipe in targets:
            f.write(f"{name}: {' '.join(depends)}\n{recipe}")


def tail(path, count=12):
    try:
        with open(path, errors="replace") as f:
            return f.read().splitlines()[-count:]
    except OSError:
        return [f"{path} not found"]


# A model that did not build leaves its build log and make output in the
# logs folder, which outlives the work folders.
def model_log(logs, model, lanes):
    if os.path.isfile(os.path.join(model, "build", f"l{lanes}", "Vtb")):
        return None
    path = os.path.join(logs, f"{os.path.basename(model)}-l{lanes}.build.log")
    # the make output repeats the end of the build log, which is left out
    text = []
    for name in (os.path.join(model, "build", f"l{lanes}", "build.log"),
                 os.path.join(model, f"l{lanes}.out")):
        if os.path.isfile(name):
            with open(name, errors="replace") as f:
                seen = set(text)
                text += [line for line in f.read().splitlines() if line not in seen]
    with open(path, "w") as out:
        out.write("\n".join(text or [f"no model and no build log in {model}"]) + "\n")
    return path


# The shared copy of one lane count: the faults of its rows behind the
# selector, checked by a lint run. A row whose lines the lint rejects, or
# whose statement overlaps another row's, goes back to a model of its own.
def shared_copy(group, archive, work, lanes):
    extract(archive, work)
    with open(os.path.join(work, "rtl", "trg_mutant_pkg.sv"), "w") as f:
        f.write(SELECT_PKG)
    filelist = os.path.join(work, "rtl", "trg_top.f")
    with open(filelist) as f:
        files = f.read()
    with open(filelist, "w") as f:
        f.write("rtl/trg_mutant_pkg.sv\n" + files)
    originals = {}
    for row, _ in group:
        with open(os.path.join(work, row["file"])) as f:
            originals[row["file"]] = f.read().split("\n")
    kept = []
    taken = set()
    for row, (start, end, text) in group:
        lines = {(row["file"], i) for i in range(start, end + 1)}
        if not lines & taken:
            kept.append((row, (start, end, text)))
            taken |= lines
    for _ in range(4):
        texts = {path: list(text) for path, text in originals.items()}
        for row, (start, end, text) in kept:
            lines = texts[row["file"]]
            code = lines[start].split("//")[0]
            lines[start] = code[:len(code) - len(code.lstrip())] + text
            for i in range(start + 1, end + 1):
                lines[i] = ""
        for path, text in texts.items():
            with open(os.path.join(work, path), "w") as f:
                f.write("\n".join(text))
        lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                               "--top-module", "trg_top", f"-GLANES={lanes}", "-f", "rtl/trg_top.f"],
                              cwd=work, capture_output=True, text=True)
        if lint.returncode == 0:
            return [row for row, _ in kept]
        errors = {(path, int(line)) for path, line in
                  re.findall(r"%Error[^:]*: (rtl/[\w.]+):(\d+):", lint.stderr)}
        rejected = [item for item in kept
                    if any((item[0]["file"], i + 1) in errors
                           for i in range(item[1][0], item[1][1] + 1))]
        if not rejected:
            return []
        kept = [item for item in kept if item not in rejected]
    return []


# Every build and run is a target of one make under one job server. The
# equivalence proofs go first because each is a single long job. A model of its own
# waits for the unmutated model of its lane count, whose objects it then
# takes from the compiler cache wherever the fault leaves them unchanged.
# Each test also runs on the unmutated copy, because a test that fails there
# kills nothing, and on every shared copy with no fault selected. Rows whose
# shared copy fails a test that the unmutated copy passes are run again on
# models of their own.
def run_rows(rows, build, cache, jobs):
    archive = subprocess.run(["git", "archive", "HEAD"], cwd=ROOT, capture_output=True,
                             check=True).stdout
    for name in os.listdir(build):
        if name.endswith((".out", ".sby")):
            os.remove(os.path.join(build, name))
    logs = os.path.join(build, "logs")
    shutil.rmtree(logs, ignore_errors=True)
    os.makedirs(logs)
    base = os.path.join(build, "base")
    extract(archive, base)
    verdicts = {}
    details = {}
    lines = {}
    own = []
    proofs = []
    groups = {}
    for row in rows:
        if row["test"] in ("", "none"):
            verdicts[row["id"]] = "no test"
            continue
        path = os.path.join(base, row["file"])
        index = None
        if os.path.isfile(path):
            with open(path) as f:
                text = f.read().split("\n")
            index = locate(row, text)
        if index is None:
            verdicts[row["id"]] = "line gone"
            continue
        lines[row["id"]] = index + 1
        if row["test"].split(":", 1)[0] == "sby":
            proofs.append(row)
            continue
        choice = selection(row, text, index)
        if choice:
            groups.setdefault(test_of(row)[2], []).append((row, choice))
        else:
            own.append(row)

    shared = {}
    for lanes, group in groups.items():
        work = os.path.join(build, f"shared{lanes}")
        kept = shared_copy(group, archive, work, lanes) if len(group) > 1 else []
        if kept:
            shared[lanes] = (work, kept)
        else:
            shutil.rmtree(work, ignore_errors=True)
        own += [row for row, _ in group if row not in kept]

    tests = {test_of(row) for row in own}
    tests |= {test_of(row) for _, members in shared.values() for row in members}
    tests = sorted(tests, key=lambda t: -t[2])
    base_lanes = sorted({t[2] for t in tests}, reverse=True)

    targets = []
    for row in proofs:
        work = os.path.join(build, row["id"])
        apply(row, archive, work)
        targets.append((row["id"], [], proof_line(row, base, work)))

    # the models of several lane counts share the C objects of one tree,
    # which are built first so that their builds do not race
    common = (f"\t+-$(MAKE) -C {base} -s {base}/build/c/libdvc.a "
              f"{base}/build/coverage_constant.vlt BUILD={base}/build "
              f"DV_CACHE_DIR={cache} > {base}/common.out 2>&1\n")
    targets.append(("base-common", [], common))
    for lanes in base_lanes:
        targets.append((f"base{lanes}", ["base-common"], build_line(base, lanes, cache)))
    for lanes, (work, members) in sorted(shared.items(), reverse=True):
        targets.append((f"shared{lanes}", [], build_line(work, lanes, cache)))

    def own_targets(row, after):
        work = os.path.join(build, row["id"])
        apply(row, archive, work)
        lanes = test_of(row)[2]
        return [(f"{row['id']}-model", after, build_line(work, lanes, cache)),
                (row["id"], [f"{row['id']}-model"],
                 run_line(row["id"], work, test_of(row), work + ".out"))]

    for row in sorted(own, key=lambda r: -test_of(r)[2]):
        targets += own_targets(row, [f"base{test_of(row)[2]}"])

    checks = {}
    for k, test in enumerate(tests):
        checks[test] = [f"{build}/run-base{k}.out"]
        targets.append((f"run-base{k}", [f"base{test[2]}"],
                        run_line(f"base{k}", base, test, checks[test][0])))
    for lanes, (work, members) in shared.items():
        for k, test in enumerate(sorted({test_of(row) for row in members})):
            checks[test].append(f"{build}/run-shared{lanes}-{k}.out")
            targets.append((f"run-shared{lanes}-{k}", [f"shared{lanes}"],
                            run_line(f"shared{lanes}-{k}", work, test, checks[test][-1],
                                     "+MUTANT=0")))
        for row in members:
            out = os.path.join(build, row["id"] + ".out")
            targets.append((row["id"], [f"shared{lanes}"],
                            run_line(row["id"], work, test_of(row), out,
                                     f"+MUTANT={int(row['id'][1:])}")))
    write_make(os.path.join(build, "mutants.mk"), targets)
    run_make(os.path.join(build, "mutants.mk"), build, jobs)

    # a model that did not build fails every run on it with "crash, No such
    # file or directory", so its log tail is given instead
    failed = {}
    for lanes in base_lanes:
        failed[(base, lanes)] = model_log(logs, base, lanes)
    for lanes, (work, members) in shared.items():
        failed[(work, lanes)] = model_log(logs, work, lanes)
    unmutated = {}
    for test, outs in checks.items():
        unmutated[test] = ["build error" if failed[(base, test[2])] else verdict(outs[0])]
        unmutated[test] += [verdict(out) for out in outs[1:]]

    moved = []
    for lanes, (work, members) in shared.items():
        for row in list(members):
            results = unmutated[test_of(row)]
            if results[0] == "survived" and results[-1] != "survived":
                members.remove(row)
                moved.append(row)
    if moved:
        targets = []
        for row in moved:
            targets += own_targets(row, [])
        write_make(os.path.join(build, "moved.mk"), targets)
        run_make(os.path.join(build, "moved.mk"), build, jobs)
        own += moved

    for row in proofs:
        out = os.path.join(build, row["id"] + ".out")
        proved, verdicts[row["id"]] = proof_verdict(out)
        if not proved:
            details[row["id"]] = (out, tail(out))
    for row in own + [row for _, members in shared.values() for row in members]:
        test = test_of(row)
        out = os.path.join(build, row["id"] + ".out")
        model = os.path.join(build, row["id"]) if row in own else shared[test[2]][0]
        result = unmutated[test][0]
        if result != "survived":
            verdicts[row["id"]] = f"test fails unmutated ({result})"
            log = failed[(base, test[2])] or checks[test][0]
            details[row["id"]] = (log, tail(log))
            continue
        log = model_log(logs, model, test[2]) if row in own else None
        if log:
            verdicts[row["id"]] = "build error"
            details[row["id"]] = (log, tail(log))
            continue
        verdicts[row["id"]] = verdict(out)
        if verdicts[row["id"]] in ("timeout", "crash", "no result"):
            run_log = os.path.join(model, "logs", row["id"] + ".log")
            kept = os.path.join(logs, row["id"] + ".log")
            if os.path.isfile(run_log):
                shutil.copyfile(run_log, kept)
            details[row["id"]] = (kept, tail(out, 3) + tail(kept))
    for name in os.listdir(build):
        path = os.path.join(build, name)
        if os.path.isdir(path) and name != "logs":
            shutil.rmtree(path, ignore_errors=True)
    return [(verdicts[row["id"]], lines.get(row["id"]), details.get(row["id"])) for row in rows]


def run(build, cache, jobs, only):
    with open(UNITS) as f:
        units = {l.split()[0] for l in f if l.strip() and not l.startswith("#")}
    rows = [r for r in read_table() if r["unit"] in units and (not only or r["id"] in only)]
    if not rows:
        print("no mutant rows for the listed units")
        return 1
    os.makedirs(build, exist_ok=True)
    settled = [r for r in rows if r["status"] == "waived"]
    for row in settled:
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['status']}: {row['note']}")
    rows = [r for r in rows if r not in settled]
    if len(settled) > 2:
        print(f"{len(settled)} rows waived, at most two are allowed")
        return 1
    survivors = []
    known = []
    results = run_rows(rows, build, cache, jobs)
    for row, (verdict, line, detail) in zip(rows, results):
        if verdict in ("killed", "proved equivalent"):
            pass
        elif row["status"] == "known":
            verdict += " (known issue)"
            known.append(row["id"])
        else:
            survivors.append(row["id"])
        where = f"{row['file']}:{line or row['line']}"
        if line and line != int(row["line"]):
            where += f" (table {row['line']})"
        print(f"{row['id']} {row['unit']} {where} {row['test']} {verdict}")
        if detail:
            path, lines = detail
            print(f"    last lines of {os.path.relpath(path)}:")
            print("\n".join("    " + line for line in lines))
    proved = sum(1 for verdict, _, _ in results if verdict == "proved equivalent")
    print(f"mutants: {len(settled)} waived, {proved} proved equivalent, {len(known)} known survivors")
    print(f"{len(rows) - len(survivors) - len(known)} passed, {len(survivors)} failed")
    return 1 if survivors else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    p = sub.add_parser("draw")
    p.add_argument("count", type=int)
    p.add_argument("--test", default="smoke")
    p = sub.add_parser("run")
    p.add_argument("--build", default="build/mutants")
    p.add_argument("--cache", default="build/ccache")
    p.add_argument("--jobs", default="4")
    p.add_argument("--rows", default="", help="comma-separated ids, all rows if empty")
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args.count, args.test)
        return 0
    return run(os.path.abspath(args.build), os.path.abspath(args.cache), args.jobs,
               set(filter(None, args.rows.split(","))))


if __name__ == "__main__":
    sys.exit(main())
