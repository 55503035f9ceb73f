#!/usr/bin/env python3
import argparse
import glob
import os
import re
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


def combo(format_index, phases, span, averaging, window, joint):
    return ((((format_index * 2 + phases) * 2 + span) * 2 + averaging) * 3 + window) * 2 + joint


class LogError(Exception):
    pass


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
    expected = {"words", "bps"} | set(FIELDS) | set(EVENTS)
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
    parser = argparse.ArgumentParser(description="Functional coverage of a regression folder.")
    parser.add_argument("logs", help="folder holding <label>.log of every test")
    parser.add_argument("labels", nargs="*", help="labels that must each have a log")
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

    bins_hit = sum(1 for row in rows if row[2] > 0)
    combos = sum(1 for count in combos_hit if count > 0)
    print()
    print(f"bins hit: {bins_hit} of {len(rows)}")
    print(f"bps combinations hit: {combos} of {COMBOS}")

    for error in errors:
        print(f"ERROR {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
