#!/usr/bin/env python3
"""Deliberate one-line RTL faults (mutants) for judging the testbench.

draw N    appends N rows to dv/mutants.tsv: lines drawn once with shuf,
          half in control logic, each fault taken from OPERATORS
run       applies every row of the units listed in dv/mutants_units.txt to
          a copy of the tree and runs the row's test against it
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
             "rtl/trg_slip_scan.sv", "rtl/trg_slip_carry.sv", "rtl/trg_slip_pilot.sv",
             "rtl/trg_slip_decide.sv", "rtl/trg_slip_quad.sv"],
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
    next_id = len(rows) + 1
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


def apply(row, archive, work):
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    subprocess.run(["tar", "-x", "-C", work], input=archive, check=True)
    target = os.path.join(work, row["file"])
    if not os.path.isfile(target):
        return False
    with open(target) as f:
        lines = f.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return False
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(target, "w") as f:
        f.write("\n".join(lines))
    return True


def sim_target(row, work, cache):
    fields = row["test"].split(":")
    test = fields[0]
    seed = fields[1] if len(fields) > 1 else "1"
    lanes = fields[2] if len(fields) > 2 else "16"
    return (f"\t+-$(MAKE) -C {work} -s sim TEST={test} SEED={seed} SIM_LANES={lanes} "
            f"BUILD={work}/build DV_CACHE_DIR={cache} > {work}.out 2>&1\n")


def verdict(row, work):
    try:
        with open(work + ".out") as f:
            lines = f.read().splitlines()
    except OSError:
        return "build error"
    line = next((l for l in lines if l.startswith(("pass ", "FAIL "))), None)
    if line is None:
        return "build error"
    if line.startswith("pass "):
        return "survived"
    detail = line.split(": ", 1)[1] if ": " in line else ""
    if detail.startswith("time-out"):
        return "timeout"
    if detail.startswith(("crash", "no log", "no verdict")):
        return "crash"
    return "killed"


def lanes_of(row):
    fields = row["test"].split(":")
    return int(fields[2]) if len(fields) > 2 else 16


# Every mutant builds and runs under one make, so that all their C++ compiles
# share one job server and the compiler cache of the regression models.
def run_rows(rows, build, cache, jobs):
    archive = subprocess.run(["git", "archive", "HEAD"], cwd=ROOT, capture_output=True,
                             check=True).stdout
    verdicts = {}
    targets = []
    # largest models first, because they set the length of the run
    for row in sorted(rows, key=lanes_of, reverse=True):
        work = os.path.join(build, row["id"])
        if row["test"] in ("", "none"):
            verdicts[row["id"]] = "no test"
        elif not apply(row, archive, work):
            verdicts[row["id"]] = "line gone"
            shutil.rmtree(work, ignore_errors=True)
        else:
            targets.append((row, work))
    if targets:
        makefile = os.path.join(build, "mutants.mk")
        with open(makefile, "w") as f:
            f.write("all: " + " ".join(row["id"] for row, _ in targets) + "\n")
            f.write(".PHONY: all " + " ".join(row["id"] for row, _ in targets) + "\n")
            for row, work in targets:
                f.write(f"{row['id']}:\n" + sim_target(row, work, cache))
        command = ["make", "-s", "-f", makefile]
        if "jobserver" not in os.environ.get("MAKEFLAGS", ""):
            command.append(f"-j{jobs}")
        subprocess.run(command, cwd=build, check=False)
    for row, work in targets:
        verdicts[row["id"]] = verdict(row, work)
        shutil.rmtree(work, ignore_errors=True)
    return [verdicts[row["id"]] for row in rows]


def run(build, cache, jobs, only):
    with open(UNITS) as f:
        units = {l.split()[0] for l in f if l.strip() and not l.startswith("#")}
    rows = [r for r in read_table() if r["unit"] in units and (not only or r["id"] in only)]
    if not rows:
        print("no mutant rows for the listed units")
        return 1
    os.makedirs(build, exist_ok=True)
    settled = [r for r in rows if r["status"] in ("waived", "equivalent")]
    for row in settled:
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['status']}: {row['note']}")
    rows = [r for r in rows if r not in settled]
    survivors = []
    known = []
    verdicts = run_rows(rows, build, cache, jobs)
    for row, verdict in zip(rows, verdicts):
        if verdict != "killed" and row["status"] == "known":
            verdict += " (known issue)"
            known.append(row["id"])
        elif verdict != "killed":
            survivors.append(row["id"])
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['test']} {verdict}")
    print(f"mutants: {len(settled)} settled, {len(known)} known survivors")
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
