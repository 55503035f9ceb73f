#!/usr/bin/env python3
import argparse
import glob
import os
import re
import subprocess
import sys

FIELDS = {
    "format": ["qpsk", "16qam", "64qam", "reserved 3"],
    "est": ["pilot only", "pilot and bps", "blind", "reserved 3"],
    "spacing": ["32", "64", "128", "reserved 3"],
    "pol_avg": ["off", "on"],
    "phases": ["8", "16"],
    "averaging": ["block", "sliding"],
    "window": ["16", "32", "64", "reserved 3"],
    "joint": ["per polarization", "joint"],
}

EVENTS = {
    "gaps": "valid gaps between words",
    "gaps_bps": "valid gaps inside bps traffic",
    "commits": "commits",
    "commits_changed": "commits that change mode or bps",
    "commits_traffic": "commits under traffic",
    "resets_datapath": "rst_n under traffic",
    "resets_register": "presetn after start",
    "slips_x": "slip flags x",
    "slips_y": "slip flags y",
    "lock_lost": "lock losses",
    "lock_gained": "lock acquisitions",
}

# bps combination number, as the monitor forms it
FORMATS = ["qpsk", "16qam", "64qam"]
PHASES = ["8", "16"]
SPANS = ["pi/4", "pi/2"]
AVERAGING = ["block", "slide"]
WINDOWS = ["16", "32", "64"]
JOINT = ["pol", "joint"]
COMBOS = 144

# table index of the final derotation: test phase b of B uses
# 16 + (b - B/2) * step, in groups of span and phases as the monitor forms them
ROTATION_GROUPS = [("pi/4", 8, 2), ("pi/4", 16, 1), ("pi/2", 8, 4), ("pi/2", 16, 2)]


def rotation_indices(phases, step):
    return {16 + (b - phases // 2) * step for b in range(phases)}


def combo(format_index, phases, span, averaging, window, joint):
    return ((((format_index * 2 + phases) * 2 + span) * 2 + averaging) * 3 + window) * 2 + joint


class LogError(Exception):
    pass


# code coverage points of verilator_coverage data: a block point counts as a
# line, any other (if, else, case item) as a branch
POINT = re.compile(r"^C '((?:\x01[^\x01\x02]+\x02[^\x01]*)+)' (\d+)$")


def read_points(path):
    with open(path, errors="replace") as f:
        lines = f.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-3"):
        raise LogError(f"{path}: not a coverage data file")
    points = []
    for line in lines[1:]:
        match = POINT.match(line)
        if not match:
            raise LogError(f"{path}: cannot read '{line[:80]}'")
        keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        if not {"f", "l", "o", "h"} <= set(keys):
            raise LogError(f"{path}: point without file, line, kind or scope: {line[:80]}")
        points.append((keys, int(match.group(2))))
    return points


# a point belongs to the unit instantiated under the top level; a module of
# several units has its scopes merged into one name with a wildcard
def unit_of(scope, top):
    parts = scope.split(".")
    if len(parts) < 3 or parts[:2] != top.split("."):
        return "top"
    if "*" in parts[2]:
        return "shared"
    return parts[2].removeprefix("u_")


def code_coverage(dats, folder, top, minimum):
    os.makedirs(folder, exist_ok=True)
    merged = os.path.join(folder, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    try:
        result = subprocess.run(["verilator_coverage", "--write", merged] + dats,
                                capture_output=True, text=True)
    except OSError as error:
        raise LogError(f"verilator_coverage cannot run: {error.strerror}")
    if result.returncode != 0 or not os.path.isfile(merged):
        raise LogError(f"verilator_coverage failed: {result.stdout}{result.stderr}".strip())
    points = [(k, n) for k, n in read_points(merged) if k["f"].startswith("rtl/")]
    if not points:
        raise LogError(f"{merged}: no point in rtl/")

    # units, then the total
    table = {}
    missed = []
    for keys, count in points:
        kind = "lines" if keys["o"] == "block" else "branches"
        for name in (unit_of(keys["h"], top), "total"):
            row = table.setdefault(name, {"lines": [0, 0], "branches": [0, 0]})
            row[kind][1] += 1
            row[kind][0] += count > 0
        if count == 0:
            missed.append(f"{keys['f']}:{keys['l']} {keys['o']} {keys['h']}")
    with open(os.path.join(folder, "missed.txt"), "w") as f:
        f.writelines(line + "\n" for line in sorted(missed))

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    print(f"{'unit':<14} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    for name in sorted(table, key=lambda n: (n == "total", n)):
        row = table[name]
        print(f"{name:<14} {row['lines'][0]:>6}/{row['lines'][1]:<6} {percent(row['lines']):>6.1f} "
              f"{row['branches'][0]:>6}/{row['branches'][1]:<6} {percent(row['branches']):>6.1f}")
    print(f"{len(missed)} points missed, listed in {folder}/missed.txt")
    total = table["total"]
    low = [kind for kind in ("lines", "branches") if percent(total[kind]) < minimum]
    return [f"RTL {kind} covered {percent(total[kind]):.1f} %, below {minimum} %" for kind in low]


def parse_cover(path):
    with open(path, errors="replace") as f:
        lines = f.read().splitlines()
    cover = [line for line in lines if line.startswith("COVER ")]
    if len(cover) != 1:
        raise LogError(f"{path}: {len(cover)} COVER lines, expected 1")
    passed = any(line.startswith("PASS ") for line in lines)

    values = {}
    for item in cover[0].split()[1:]:
        if "=" not in item:
            raise LogError(f"{path}: cannot read '{item}'")
        key, text = item.split("=", 1)
        if key in values:
            raise LogError(f"{path}: {key} given twice")
        values[key] = text
    expected = {"words", "bps", "rotation"} | set(FIELDS) | set(EVENTS)
    if set(values) != expected:
        missing = sorted(expected - set(values))
        extra = sorted(set(values) - expected)
        raise LogError(f"{path}: COVER fields missing {missing}, unknown {extra}")

    result = {}
    for key, text in values.items():
        if key == "bps":
            if not re.fullmatch(r"[0-9a-f]{36}", text):
                raise LogError(f"{path}: bps is not 36 hex digits: {text}")
            result[key] = int(text, 16)
        elif key == "rotation":
            parts = text.split(",")
            if len(parts) != len(ROTATION_GROUPS) or not all(re.fullmatch(r"[0-9a-f]{8}", p) for p in parts):
                raise LogError(f"{path}: rotation needs {len(ROTATION_GROUPS)} masks of 8 hex digits: {text}")
            result[key] = [int(p, 16) for p in parts]
        elif key in FIELDS:
            parts = text.split(",")
            if len(parts) != len(FIELDS[key]) or not all(p.isdigit() for p in parts):
                raise LogError(f"{path}: {key} needs {len(FIELDS[key])} counts: {text}")
            result[key] = [int(p) for p in parts]
        else:
            if not text.isdigit():
                raise LogError(f"{path}: {key} is not a count: {text}")
            result[key] = int(text)
    return passed, result


def main():
    parser = argparse.ArgumentParser(description="Functional and code coverage of a regression folder.")
    parser.add_argument("logs", help="folder holding <label>.log of every test")
    parser.add_argument("labels", nargs="*", help="labels that must each have a log")
    parser.add_argument("--code", help="folder for the merged code coverage of the passing tests")
    parser.add_argument("--top", default="tb_top.dut", help="scope of the design")
    parser.add_argument("--minimum", type=float, default=90.0, help="least line and branch percentage")
    args = parser.parse_args()

    if args.labels:
        paths = [os.path.join(args.logs, f"{label}.log") for label in args.labels]
    else:
        paths = sorted(glob.glob(os.path.join(args.logs, "*.log")))
    errors = []
    if not paths:
        errors.append(f"{args.logs}: no test logs")

    counted = []
    failed = []
    for path in paths:
        label = os.path.basename(path)[:-len(".log")]
        if not os.path.isfile(path):
            errors.append(f"{path}: missing")
            continue
        try:
            passed, result = parse_cover(path)
        except LogError as error:
            errors.append(str(error))
            continue
        (counted if passed else failed).append((label, result))

    # bins
    rows = []
    for key, names in FIELDS.items():
        for index, name in enumerate(names):
            total = sum(r[key][index] for _, r in counted)
            tests = sum(1 for _, r in counted if r[key][index] > 0)
            rows.append((f"{key} {name}", "words", total, tests))
    for key, name in EVENTS.items():
        total = sum(r[key] for _, r in counted)
        tests = sum(1 for _, r in counted if r[key] > 0)
        rows.append((name, "events", total, tests))
    combos_hit = [sum(1 for _, r in counted if (r["bps"] >> k) & 1) for k in range(COMBOS)]

    print(f"{len(counted)} passing tests counted, {len(failed)} failing tests not counted")
    for label, _ in failed:
        print(f"  not counted: {label}")
    print()
    print(f"{'bin':<40} {'unit':<7} {'count':>12} {'tests':>6}  result")
    for name, unit, total, tests in rows:
        print(f"{name:<40} {unit:<7} {total:>12} {tests:>6}  {'hit' if total else 'MISSED'}")

    print()
    print("bps combinations (x hit, . missed), columns averaging/window/joint")
    columns = [(a, w, j) for a in range(2) for w in range(3) for j in range(2)]
    header = " ".join(f"{AVERAGING[a][0]}{WINDOWS[w]}{JOINT[j][0]}" for a, w, j in columns)
    print(f"{'format phases span':<20} {header}")
    for f in range(3):
        for p in range(2):
            for s in range(2):
                cells = " ".join(f"{'x' if combos_hit[combo(f, p, s, a, w, j)] else '.':>4}"
                                 for a, w, j in columns)
                print(f"{FORMATS[f] + ' ' + PHASES[p] + ' ' + SPANS[s]:<20} {cells}")

    print()
    print("rotation table index of the final derotation: tests per bin, . missed, - no test angle, "
          "+ no test angle but used by the angle rule of slip correction, "
          "! used although no test angle")
    print(f"{'span phases':<14} " + "".join(f"{a:>3}" for a in range(32)))
    rotation_bins = 0
    rotation_hit = 0
    for group, (span, phases, step) in enumerate(ROTATION_GROUPS):
        legal = rotation_indices(phases, step)
        cells = []
        for a in range(32):
            tests = sum(1 for _, r in counted if (r["rotation"][group] >> a) & 1)
            if a in legal:
                rotation_bins += 1
                rotation_hit += tests > 0
                cells.append(str(tests) if tests else ".")
            elif tests and span == "pi/2":
                # in blind mode slip correction may move a symbol off the test angles
                cells.append("+")
            else:
                cells.append("!" if tests else "-")
                if tests:
                    errors.append(f"rotation index {a} used with span {span} and {phases} phases")
        print(f"{span + ' ' + str(phases):<14} " + "".join(f"{c:>3}" for c in cells))

    bins_hit = sum(1 for row in rows if row[2] > 0)
    combos = sum(1 for count in combos_hit if count > 0)
    print()
    print(f"bins hit: {bins_hit} of {len(rows)}")
    print(f"bps combinations hit: {combos} of {COMBOS}")
    print(f"rotation bins hit: {rotation_hit} of {rotation_bins}")
    if bins_hit < len(rows):
        errors.append(f"{len(rows) - bins_hit} bins missed")
    if combos < COMBOS:
        errors.append(f"{COMBOS - combos} bps combinations missed")
    if rotation_hit < rotation_bins:
        errors.append(f"{rotation_bins - rotation_hit} rotation bins missed")

    # every passing test leaves its own data beside its log
    if args.code:
        dats = [os.path.join(args.logs, f"{label}.dat") for label, _ in counted]
        absent = [path for path in dats if not os.path.isfile(path)]
        errors.extend(f"{path}: missing" for path in absent)
        print()
        if not dats:
            errors.append("no coverage data")
        elif not absent:
            try:
                errors.extend(code_coverage(dats, args.code, args.top, args.minimum))
            except LogError as error:
                errors.append(str(error))

    for error in errors:
        print(f"ERROR {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
