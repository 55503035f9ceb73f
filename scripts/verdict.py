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


def read_known(path):
    if not path:
        return set()
    with open(path) as f:
        return {word for line in f if not line.startswith("#") for word in line.split()}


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
# known failure is excused only when the test itself reports failing; a
# time-out, crash, missing log or log without a verdict always fails.
def judge(label, status, log, known, seconds):
    if status is None:
        return "FAIL", f"time-out after {seconds} s"
    if not os.path.exists(log):
        return "FAIL", "no log"
    with open(log, errors="replace") as f:
        lines = f.read().splitlines()
    passed = next((l for l in lines if PASS.search(l)), None)
    failure = next((l for l in lines if FAILURE.search(l)), None)
    if passed and not failure and status == 0:
        return "pass", next((l for l in lines if RESULT.search(l)), "")
    if failure:
        return ("known" if label in known else "FAIL"), failure.strip()
    if status < 0:
        return "FAIL", f"crash, signal {-status}"
    if passed:
        return "FAIL", f"crash, exit status {status} after the PASS line"
    if status != 0:
        return "FAIL", f"crash, exit status {status}"
    return "FAIL", "no verdict in the log"


def run(line, logs, known, seconds):
    fields = shlex.split(line)
    if len(fields) < 2 or "/" in fields[0]:
        return "FAIL", line.strip() or "(empty)", "run line not understood"
    label, command = fields[0], fields[1:]
    log = os.path.join(logs, label + ".log")
    try:
        status = execute(command, log, seconds)
    except OSError as error:
        return "FAIL", label, f"crash, {error.strerror}"
    verdict, detail = judge(label, status, log, known, seconds)
    return verdict, label, detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("logs", help="folder for the logs and the summary")
    parser.add_argument("--known", help="file of labels that fail today")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--seconds", type=int, default=1200)
    parser.add_argument("--title", default="")
    args = parser.parse_args()

    os.makedirs(args.logs, exist_ok=True)
    known = read_known(args.known)
    lines = [l for l in sys.stdin.read().splitlines() if l.strip()]
    labels = [l.split()[0] for l in lines]
    with ThreadPoolExecutor(max(1, args.jobs)) as pool:
        results = list(pool.map(lambda l: run(l, args.logs, known, args.seconds), lines))

    # a label given twice shares one log, so neither run can be judged
    for index, (verdict, label, detail) in enumerate(results):
        if labels.count(label) > 1:
            results[index] = ("FAIL", label, "label given more than once")

    summary = []
    for verdict, label, detail in sorted(results, key=lambda r: r[1]):
        summary.append(f"{verdict} {label}: {detail}" if detail else f"{verdict} {label}")
    with open(os.path.join(args.logs, "summary"), "w") as f:
        f.writelines(line + "\n" for line in summary)
    if summary:
        print("\n".join(summary))

    counts = {v: sum(1 for r in results if r[0] == v) for v in ("pass", "known", "FAIL")}
    title = args.title + ": " if args.title else ""
    print(f"{title}known issues failing: {counts['known']}")
    print(f"{counts['pass']} passed, {counts['FAIL']} failed")
    if not results:
        print("no runs")
    return 1 if counts["FAIL"] or not results else 0


if __name__ == "__main__":
    sys.exit(main())
