#!/usr/bin/env python3
"""Performance table of make perf, built from the TABLE lines of its logs."""
import argparse
import math
import os
import re
import sys

RSNR_COST_DB = 0.3
QLOSS_DB = 0.15
AWGN_DB = 0.3
LATENCY_LIMIT = 32
TARGET_BER = 1e-2

# a run may end on one of these after printing its figures
TARGET_FAILS = ("RSNR cost", "quantization loss", "SNR penalty", "do not bracket")

NUMBER = r"(-?[0-9.]+(?:e[-+]?[0-9]+)?)"


def read_log(directory, label):
    path = os.path.join(directory, label + ".log")
    if not os.path.exists(path):
        return None, "no log"
    with open(path, errors="replace") as handle:
        lines = handle.read().splitlines()
    passed = any(line.startswith("PASS ") for line in lines)
    fails = [line for line in lines if line.startswith("FAIL ")]
    errors = [line for line in lines if "Assertion failed" in line or line.startswith("%Error")]
    if passed and not fails and not errors:
        return lines, None
    if fails and not errors and all(any(t in f for t in TARGET_FAILS) for f in fails):
        return lines, None
    reason = (errors + fails + ["no PASS line"])[0]
    return lines, reason.strip()


def tables(lines, kind):
    prefix = "TABLE " + kind + " "
    return [line[len(prefix):] for line in lines if line.startswith(prefix)]


def fit(points):
    """Least-squares line of log BER against SNR, and the scatter about it."""
    if any(p["ber"] <= 0 for p in points):
        return 0.0, float("inf")
    count = len(points)
    xs = [p["snr"] for p in points]
    ys = [math.log10(p["ber"]) for p in points]
    mx, my = sum(xs) / count, sum(ys) / count
    sxx = sum((x - mx) ** 2 for x in xs)
    slope = sum((x - mx) * (y - my) for x, y in zip(xs, ys)) / sxx if sxx else 0.0
    residuals = sum((y - my - slope * (x - mx)) ** 2 for x, y in zip(xs, ys))
    return slope, math.sqrt(residuals / (count - 2)) if count > 2 else 0.0


# The log BER of a point with E errors is given a deviation of sqrt(2 / E) /
# ln 10, as in the AWGN test, because the errors of one symbol are not
# independent, or the scatter of the points about their line where that is
# larger. The required SNR is interpolated in log BER between the nearest
# bracketing points, as the channel model does.
def required_snr(points):
    best = None
    _, scatter = fit(points)
    for a in points:
        for b in points:
            if not (a["snr"] < b["snr"] and a["errors"] > 0 and b["errors"] > 0):
                continue
            if not (a["ber"] >= TARGET_BER >= b["ber"]):
                continue
            if any(a["snr"] < p["snr"] < b["snr"] for p in points):
                continue
            la, lb, lt = math.log10(a["ber"]), math.log10(b["ber"]), math.log10(TARGET_BER)
            step = b["snr"] - a["snr"]
            if la == lb:
                continue
            value = a["snr"] + (la - lt) / (la - lb) * step
            sa = max(math.sqrt(2.0 / a["errors"]) / math.log(10.0), scatter)
            sb = max(math.sqrt(2.0 / b["errors"]) / math.log(10.0), scatter)
            best = (value, step / (la - lb) ** 2 * math.hypot((lt - lb) * sa, (la - lt) * sb))
    return best


# The block and the double model see the same noise, so the deviation of the
# loss comes from the spread of the per-point differences in log BER, over
# the slope of the double model's curve.
def loss_sigma(rtl, double):
    slope, _ = fit(double)
    if slope == 0.0 or any(p["ber"] <= 0 for p in rtl):
        return float("inf")
    differences = [math.log10(r["ber"]) - math.log10(d["ber"]) for r, d in zip(rtl, double)]
    if len(differences) < 2:
        return float("inf")
    mean = sum(differences) / len(differences)
    spread = math.sqrt(sum((x - mean) ** 2 for x in differences) / (len(differences) - 1))
    return spread / abs(slope)


def mean_shift(rtl, double):
    slope, _ = fit(double)
    if slope == 0.0 or any(p["ber"] <= 0 for p in rtl):
        return float("inf")
    differences = [math.log10(r["ber"]) - math.log10(d["ber"]) for r, d in zip(rtl, double)]
    return sum(differences) / len(differences) / abs(slope)


def rsnr_rows(label, lines, scenario):
    points = {"rtl": [], "double": []}
    for text in tables(lines, "rsnr"):
        m = re.search(r"SNR +" + NUMBER + r" dB BER rtl " + NUMBER + r" double " + NUMBER +
                      r" theory " + NUMBER + r" bits " + NUMBER, text)
        if not m:
            continue
        snr, rtl, double, _, bits = (float(x) for x in m.groups())
        points["rtl"].append({"snr": snr, "ber": rtl, "errors": rtl * bits})
        if double >= 0:
            points["double"].append({"snr": snr, "ber": double, "errors": double * bits})
    summary = tables(lines, "rsnr-summary")
    if not summary or not points["rtl"]:
        return None
    m = re.search(r"est (\d+): RSNR rtl " + NUMBER + r" dB theory " + NUMBER, summary[-1])
    mode = {"1": "pilot and BPS", "2": "blind"}.get(m.group(1), "pilot only")
    theory = float(m.group(3))
    low = min(p["snr"] for p in points["rtl"])
    high = max(p["snr"] for p in points["rtl"])
    rtl = required_snr(points["rtl"])
    double = required_snr(points["double"]) if points["double"] else None
    rows = []

    if scenario == "100k":
        what = "RSNR cost at BER 1e-2, DP-16QAM, 100 kHz, S = 32, 0 ps/nm, " + mode
        if rtl is None:
            rows.append((what, "at most %.1f dB" % RSNR_COST_DB,
                         "RSNR outside the points %.2f to %.2f dB" % (low, high), "miss", label))
        else:
            cost = rtl[0] - theory
            rows.append((what, "at most %.1f dB" % RSNR_COST_DB,
                         "%.3f dB (sigma %.3f dB), RSNR %.3f dB, theory %.3f dB" %
                         (cost, rtl[1], rtl[0], theory),
                         "pass" if cost <= RSNR_COST_DB else "miss", label))

    where = "100 kHz, 0 ps/nm" if scenario == "100k" else "1 MHz, 10,000 ps/nm"
    what = "Quantization loss against the double model, DP-16QAM, %s, %s" % (where, mode)
    if rtl is None or double is None:
        rows.append((what, "within %.2f dB" % QLOSS_DB,
                     "RSNR outside the points %.2f to %.2f dB" % (low, high), "miss", label))
    else:
        loss = rtl[0] - double[0]
        rows.append((what, "within %.2f dB" % QLOSS_DB,
                     "%.3f dB (sigma %.3f dB), RSNR %.3f dB, double %.3f dB, mean shift over the points %.3f dB" %
                     (loss, loss_sigma(points["rtl"], points["double"]), rtl[0], double[0],
                      mean_shift(points["rtl"], points["double"])),
                     "pass" if abs(loss) <= QLOSS_DB else "miss", label))
    return rows


def slip_row(label, lines):
    found = tables(lines, "slips")
    if not found:
        return None
    m = re.search(r"est (\d+) +(\w+) +W +(\d+) +(\w+) +SNR " + NUMBER + r" dB LW 1 MHz: slips (\d+)/(\d+) "
                  r"corrected (\d+)/(\d+) losses (\d+), detector slips " + NUMBER + r" turned " + NUMBER +
                  r" outlived " + NUMBER + r", BER " + NUMBER, found[-1])
    if not m:
        return None
    est, averaging, window, joint, snr, sx, sy, cx, cy, losses, detected, turned, outlived, ber = m.groups()
    mode = "pilot and BPS" if est == "1" else "blind"
    what = "Slips, DP-16QAM, %s dB, 1 MHz, %s, %s %s %s" % (
        snr, mode, averaging, window, "joint" if joint == "joint" else "per polarization")
    figure = ("slips %d, corrected symbols %d (X %s/%s, Y %s/%s), lock losses %s; at the output "
              "%.0f detector slips, %.0f turned segments, %.0f outlived a pilot; BER %.3e" %
              (int(sx) + int(sy), int(cx) + int(cy), sx, cx, sy, cy, losses, float(detected),
               float(turned), float(outlived), float(ber)))
    return [(what, "reported", figure, "pass", label)]


def awgn_row(label, lines):
    found = tables(lines, "awgn")
    if not found:
        return None
    m = re.search(r"(\w+) est (\d+) +format \d SNR +" + NUMBER + r" dB BER " + NUMBER +
                  r" theory " + NUMBER + r" penalty +" + NUMBER + r" dB sigma " + NUMBER, found[-1])
    if not m:
        return None
    name, est, snr, ber, _, penalty, sigma = m.groups()
    mode = {"1": "pilot and BPS", "2": "blind"}.get(est, "pilot only")
    what = "AWGN penalty at BER 1e-2, phase noise off, %s, %s" % (name, mode)
    return [(what, "at most %.1f dB" % AWGN_DB,
             "%.3f dB (sigma %.3f dB) at %s dB, BER %s" % (float(penalty), float(sigma), snr, ber),
             "pass" if float(penalty) <= AWGN_DB else "miss", label)]


def throughput_rows(label, lines, lanes):
    found = tables(lines, "throughput")
    if not found:
        return None
    words = 0
    symbols = set()
    latencies = set()
    combinations = set()
    for text in found:
        m = re.search(r"est (\d+) format (\d+) S +(\d+): (\d+) words of (\d+) symbols, latency (\d+) to (\d+)",
                      text)
        if not m:
            return None
        est, fmt, spacing, count, width, low, high = (int(x) for x in m.groups())
        combinations.add((est, fmt, spacing))
        words += count
        symbols.add(width)
        latencies.update((low, high))
    passed = any(line.startswith("PASS ") for line in lines)
    modes = sorted({c[0] for c in combinations})
    where = "%d commits of estimation mode (%s), format and spacing" % (
        len(combinations), ", ".join(str(m) for m in modes))
    width = symbols.pop() if len(symbols) == 1 else None
    ok = passed and width == 2 * lanes and (lanes != 256 or width == 512)
    rows = [("Throughput, %s" % where, "512 symbols in and out on every valid clock",
             "%s symbols on every valid clock at LANES = %d, %d words in and the same out" %
             (width if width else "varying", lanes, words), "pass" if ok else "miss", label)]
    if len(latencies) == 1:
        latency = latencies.pop()
        within = latency <= LATENCY_LIMIT or lanes != 256
        note = "" if lanes == 256 else " (the 32-clock limit is set for LANES = 256)"
        rows.append(("Latency, %s" % where, "fixed, at most 32 clocks, equal in all modes",
                     "%d clocks on every word%s" % (latency, note), "pass" if within else "miss", label))
    else:
        rows.append(("Latency, %s" % where, "fixed, at most 32 clocks, equal in all modes",
                     "%d to %d clocks" % (min(latencies), max(latencies)), "miss", label))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("labels", nargs="+", help="label:test pairs")
    args = parser.parse_args()

    rows = []
    for item in args.labels:
        label, test = item.split(":")[:2]
        lines, reason = read_log(args.logs, label)
        found = None
        if lines is not None:
            if test == "rsnr_cost":
                found = rsnr_rows(label, lines, "1m" if "_1m" in label else "100k")
            elif test == "slip_count":
                found = slip_row(label, lines)
            elif test == "awgn":
                found = awgn_row(label, lines)
            elif test == "throughput":
                found = throughput_rows(label, lines, args.lanes)
        if reason is None and found is None:
            reason = "no figures in the log"
        if reason is not None:
            rows.append((label, "", "run failed: " + reason, "error", label))
        else:
            rows.extend(found)

    print("| Target | Requirement | Figure at LANES = %d | Result | make perf run |" % args.lanes)
    print("|---|---|---|---|---|")
    for what, target, figure, result, label in rows:
        print("| %s | %s | %s | %s | `%s` |" % (what, target, figure, result, label))
    # a run without figures and a missed target both fail make perf
    misses = sum(1 for r in rows if r[3] == "miss")
    errors = sum(1 for r in rows if r[3] == "error")
    print("\n%d rows, %d pass, %d miss, %d error" % (len(rows), len(rows) - misses - errors, misses, errors))
    return 1 if misses or errors else 0


if __name__ == "__main__":
    sys.exit(main())
