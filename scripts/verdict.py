#!/usr/bin/env python3
# Each line of standard input is one run: its label, then its command.
import argparse
import os
import re
import shlex
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

PASS = re.compile(r"^PASS ")
FAILURE = re.compile(r"^(FAIL|MISMATCH) |Assertion failed")
RESULT = re.compile(r"^RESULT ")
ENTRY = re.compile(r"^([^/@]+)(?:@([0-9]+))?$")


# A line of the known file is an entry, label or label@N for the runs at
# LANES = N only, then the pattern of the failure line that it excuses.
def read_known(path):
    known = []
    if not path:
        return known
    with open(path) as f:
        for number, line in enumerate(f, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.strip().split(None, 1)
            match = ENTRY.match(fields[0])
            if not match or len(fields) < 2:
                sys.exit(f"{path}:{number}: expected a label and a failure pattern")
            try:
                pattern = re.compile(fields[1])
            except re.error as error:
                sys.exit(f"{path}:{number}: pattern not understood, {error}")
            known.append((match[1], int(match[2]) if match[2] else None, pattern))
    return known


# entries for the label at every lane count or at this one
def entries(label, lanes, known):
    return [entry for entry in known if entry[0] == label and entry[1] in (None, lanes)]


def entry_text(entry):
    name, lanes, _ = entry
    return name if lanes is None else f"{name}@{lanes}"


def execute(command, log, seconds):
    with open(log, "w") as out:
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            return process.wait(timeout=seconds)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


# A run passes only with exit status 0, a PASS line and no failure line. A
# listed run is excused only when it exits with status 0 and each of its
# failure lines matches, as a whole, a pattern of its entries. Any other
# failure line, a time-out, crash, missing log or log without a verdict fails.
def judge(status, log, patterns, seconds):
    if status is None:
        return "FAIL", f"time-out after {seconds} s"
    if not os.path.exists(log):
        return "FAIL", "no log"
    with open(log, errors="replace") as f:
        lines = f.read().splitlines()
    passed = next((l for l in lines if PASS.search(l)), None)
    failures = [l.strip() for l in lines if FAILURE.search(l)]
    if passed and not failures and status == 0:
        return "pass", next((l for l in lines if RESULT.search(l)), "")
    other = [l for l in failures if not any(p.fullmatch(l) for p in patterns)]
    if other:
        return "FAIL", other[0] + (" (not the listed failure)" if patterns else "")
    if failures and status == 0:
        return "known", failures[0]
    if status < 0:
        return "FAIL", f"crash, signal {-status}"
    if passed:
        return "FAIL", f"crash, exit status {status} after the PASS line"
    if status != 0:
        return "FAIL", f"crash, exit status {status}"
    return "FAIL", "no verdict in the log"


# The first field of a run line is its label, or label@N for a run at
# LANES = N. The log is named after the label alone.
def run(line, logs, known, seconds):
    fields = shlex.split(line)
    match = ENTRY.match(fields[0]) if fields else None
    if len(fields) < 2 or not match:
        return "FAIL", line.strip() or "(empty)", "run line not understood", []
    name, command = fields[0], fields[1:]
    label, lanes = match[1], int(match[2]) if match[2] else None
    excused = entries(label, lanes, known)
    log = os.path.join(logs, label + ".log")
    try:
        status = execute(command, log, seconds)
    except OSError as error:
        return "FAIL", name, f"crash, {error.strerror}", excused
    verdict, detail = judge(status, log, [entry[2] for entry in excused], seconds)
    return verdict, name, detail, excused


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("logs", help="folder for the logs and the summary")
    parser.add_argument("--known", help="file of runs that fail today and their failure lines")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--seconds", type=int, default=1200)
    parser.add_argument("--title", default="")
    args = parser.parse_args()

    os.makedirs(args.logs, exist_ok=True)
    known = read_known(args.known)
    lines = [l for l in sys.stdin.read().splitlines() if l.strip()]
    with ThreadPoolExecutor(max(1, args.jobs)) as pool:
        results = list(pool.map(lambda l: run(l, args.logs, known, args.seconds), lines))

    # a label given twice shares one log, so neither run can be judged
    labels = [name.split("@")[0] for _, name, _, _ in results]
    for index, (verdict, name, detail, excused) in enumerate(results):
        if labels.count(labels[index]) > 1:
            results[index] = ("FAIL", name, "label given more than once", excused)

    summary = []
    for verdict, name, detail, _ in sorted(results, key=lambda r: r[1]):
        summary.append(f"{verdict} {name}: {detail}" if detail else f"{verdict} {name}")
    with open(os.path.join(args.logs, "summary"), "w") as f:
        f.writelines(line + "\n" for line in summary)
    if summary:
        print("\n".join(summary))

    # A listed run that passes is reported with its entries, so that the list
    # can be cut down. It does not fail the regression.
    stale = sorted(((name, excused) for verdict, name, _, excused in results
                    if verdict == "pass" and excused), key=lambda item: item[0])
    for name, excused in stale:
        print(f"known failure passes: {name} ({', '.join(sorted(set(map(entry_text, excused))))})")

    counts = {v: sum(1 for r in results if r[0] == v) for v in ("pass", "known", "FAIL")}
    title = args.title + ": " if args.title else ""
    print(f"{title}known issues failing: {counts['known']}, passing: {len(stale)}")
    print(f"{counts['pass']} passed, {counts['FAIL']} failed")
    if not results:
        print("no runs")
    return 1 if counts["FAIL"] or not results else 0


if __name__ == "__main__":
    sys.exit(main())
