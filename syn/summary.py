import glob
import json
import math
import os
import re
import sys

APB_READ = ("apb_read_max_wc", "apb_read_max_bc", "apb_read_min_wc", "apb_read_min_bc")

PNR_STAGES = [
    ("floorplan", "2_floorplan.odb", ["floorplan"]),
    ("place", "3_place.odb", ["detailedplace"]),
    ("cts", "4_cts.odb", ["cts"]),
    ("route", "5_route.odb", ["detailedroute", "globalroute"]),
    ("finish", "6_final.odb", ["finish"]),
]


def number(text):
    value = float(text)
    if math.isnan(value) or math.isinf(value) or abs(value) > 1e9:
        raise ValueError(text)
    return value


def lanes_of(work_dir):
    for path in glob.glob(os.path.join(work_dir, "results", "*", "*")):
        match = re.search(r"_l(\d+)$", path)
        if match:
            return match.group(1)
    return "-"


def flow_usage(path):
    """Wall seconds and peak resident megabytes of one timed flow call."""
    wall = peak = None
    with open(path) as report:
        for line in report:
            line = line.strip()
            if line.startswith("Command exited with non-zero status"):
                raise ValueError(os.path.basename(path) + ": " + line)
            if line.startswith("Elapsed (wall clock) time"):
                seconds = 0.0
                for part in line.split(": ", 1)[1].split(":"):
                    seconds = seconds * 60 + number(part)
                wall = seconds
            elif line.startswith("Maximum resident set size (kbytes)"):
                peak = number(line.split(": ", 1)[1]) / 1024
    if wall is None or peak is None:
        raise ValueError(os.path.basename(path) + ": no wall time or peak memory")
    return wall, peak


def clock(seconds):
    return "%d:%02d:%02d" % (seconds // 3600, seconds // 60 % 60, seconds % 60)


def print_columns(rows):
    """Rows padded into columns, the last column left as it is."""
    widths = [max(len(row[i]) for row in rows) for i in range(len(rows[0]) - 1)]
    for row in rows:
        print("  ".join(row[i].ljust(widths[i]) for i in range(len(widths))) + "  " + row[-1])


def synth_table(syn_dir, units):
    failed = []
    rows = []
    paths = []
    reads = []
    for unit in units:
        unit_dir = os.path.join(syn_dir, unit)
        lanes = lanes_of(unit_dir)
        fields = {}
        names = {}
        try:
            with open(os.path.join(unit_dir, "sta.txt")) as report:
                for line in report:
                    key, value = line.split()
                    if key.endswith(("_start", "_end")):
                        names[key] = value
                    else:
                        fields[key] = number(value)
            for key in ("unit_cells", "unit_area", "worst_slack", "tns"):
                if key not in fields:
                    raise ValueError(key)
            for key in ("worst_start", "worst_end"):
                if key not in names:
                    raise ValueError(key)
            if unit == "trg_csr":
                for key in APB_READ:
                    if key not in fields:
                        raise ValueError(key)
                if "apb_read_end" not in names:
                    raise ValueError("apb_read_end")
                if os.path.getsize(os.path.join(unit_dir, "apb_read.rpt")) == 0:
                    raise ValueError("empty apb_read.rpt")
            if fields["unit_cells"] <= 0:
                raise ValueError("no cells")
            if os.path.getsize(os.path.join(unit_dir, "paths.rpt")) == 0:
                raise ValueError("empty paths.rpt")
            synth_wall, synth_peak = flow_usage(os.path.join(unit_dir, "synth_time.txt"))
            sta_wall, sta_peak = flow_usage(os.path.join(unit_dir, "sta_time.txt"))
        except (OSError, ValueError) as error:
            failed.append(unit)
            rows.append((unit, lanes, "FAIL", "", "", "", "", "", "", "", str(error)))
            continue
        per_lane = "%.0f" % (fields["unit_cells"] / int(lanes)) if lanes != "-" else "-"
        rows.append((unit, lanes, "%d" % fields["unit_cells"], per_lane,
                     "%.0f" % fields["unit_area"], "%.1f" % fields["worst_slack"],
                     "%.1f" % fields["tns"], clock(synth_wall), clock(sta_wall),
                     "%.0f" % max(synth_peak, sta_peak), os.path.join(unit_dir, "paths.rpt")))
        paths.append((unit, names["worst_start"], names["worst_end"]))
        if unit == "trg_csr":
            reads.append([unit] + ["%.1f" % fields[key] for key in APB_READ]
                         + [names["apb_read_end"]])
    header = ("unit", "lanes", "cells", "per_lane", "area_um2", "wns_ps", "tns_ps",
              "synth_wall", "sta_wall", "peak_mb", "paths")
    print_columns([header] + rows)
    if paths:
        print()
        print_columns([("unit", "worst_start", "worst_end")] + paths)
    if reads:
        print()
        print("APB read path, register output to register input")
        print_columns([("unit", "max_wc_ps", "max_bc_ps", "min_wc_ps", "min_bc_ps", "max_end")]
                      + reads)
    if failed:
        print("synth failed or unparsable: " + " ".join(failed))
        return 1
    return 0


def pnr_table(work_dir, unit):
    results = glob.glob(os.path.join(work_dir, "results", "*", "*", "*"))
    logs = glob.glob(os.path.join(work_dir, "logs", "*", "*", "*"))
    if not results or not logs:
        print("pnr %s: no flow results" % unit)
        return 1
    metrics = {}
    for path in glob.glob(os.path.join(logs[0], "*.json")):
        try:
            with open(path) as handle:
                metrics.update(json.load(handle))
        except (OSError, ValueError):
            print("pnr %s: unparsable %s" % (unit, path))
            return 1
    reached = "synth" if os.path.exists(os.path.join(results[0], "1_synth.odb")) else "none"
    print("unit %s lanes %s" % (unit, lanes_of(work_dir)))
    print("stage    cells     area_um2  setup_ws_ps  hold_ws_ps")
    missing = False
    for stage, odb, prefixes in PNR_STAGES:
        if not os.path.exists(os.path.join(results[0], odb)):
            break
        reached = stage
        if stage == "floorplan":
            continue
        values = []
        for key in ("design__instance__count", "design__instance__area",
                    "timing__setup__ws", "timing__hold__ws"):
            value = None
            for prefix in prefixes:
                if value is None:
                    value = metrics.get("%s__%s" % (prefix, key))
            if value is None:
                missing = True
                values.append("-")
            elif key.endswith("count"):
                values.append("%d" % int(value))
            else:
                values.append("%.1f" % float(value))
        print("%-8s %-9s %-9s %-12s %s" % (stage, *values))
    misses = []
    drc = metrics.get("detailedroute__route__drc_errors")
    if drc is not None:
        print("router DRC violations %d" % int(drc))
        if int(drc) != 0:
            misses.append("router DRC violations")
    elif reached == "finish":
        missing = True
    if reached == "finish":
        try:
            corners, nets, unrouted = final_checks(os.path.join(work_dir, "final.txt"))
        except (OSError, ValueError) as error:
            print("pnr %s: no final checks: %s" % (unit, error))
            missing = True
        else:
            print("nets %d unrouted %d" % (nets, unrouted))
            print_columns([("corner", "setup_ws_ps", "setup_tns_ps", "hold_ws_ps", "hold_tns_ps")]
                          + [[corner] + ["%.1f" % value for value in values]
                             for corner, values in corners])
            if unrouted != 0:
                misses.append("unrouted nets")
            for corner, values in corners:
                if values[0] < 0:
                    misses.append("setup at " + corner)
                if values[2] < 0:
                    misses.append("hold at " + corner)
    print("reached %s" % reached)
    if missing:
        print("pnr %s: a metric is missing" % unit)
    if misses:
        print("pnr %s: missed: %s" % (unit, ", ".join(misses)))
    return 0 if reached == "finish" and not missing and not misses else 1


def final_checks(path):
    """Slack of each corner and the unrouted net count from final.txt."""
    corners = []
    routing = None
    with open(path) as report:
        for line in report:
            fields = line.split()
            if (len(fields) == 10 and fields[0] == "corner"
                    and fields[2::2] == ["setup_ws", "setup_tns", "hold_ws", "hold_tns"]):
                corners.append((fields[1], [number(value) for value in fields[3::2]]))
            elif len(fields) == 4 and fields[0] == "nets" and fields[2] == "unrouted":
                routing = (int(fields[1]), int(fields[3]))
            else:
                raise ValueError("final.txt: unparsed line: " + line.strip())
    if not corners or routing is None or routing[0] == 0:
        raise ValueError("final.txt: no corner or no net count")
    return corners, routing[0], routing[1]


def glue_table(work_dir, lanes):
    """Mapped cells of the trg_bps glue from the Yosys statistics."""
    cells = flops = 0
    area = None
    try:
        wall, peak = flow_usage(os.path.join(work_dir, "glue_time.txt"))
        with open(os.path.join(work_dir, "mapped.stat")) as report:
            for line in report:
                line = re.sub(r"^\[[0-9.]+\] ", "", line).strip()
                match = re.match(r"(\d+)\s+\S+\s+(\w+_ASAP7_75t_R)$", line)
                if match:
                    cells += int(match.group(1))
                    if match.group(2).startswith("DFF"):
                        flops += int(match.group(1))
                match = re.match(r"Chip area for module .*: ([0-9.]+)$", line)
                if match:
                    area = number(match.group(1))
        if cells == 0 or area is None:
            raise ValueError("mapped.stat: no cells or no area")
    except (OSError, ValueError) as error:
        print("bps glue LANES=%s failed or unparsable: %s" % (lanes, error))
        return 1
    phases = 2 * int(lanes) * 16
    print_columns([("lanes", "cells", "flops", "area_um2", "per_lane_phase", "wall", "peak_mb"),
                   (lanes, "%d" % cells, "%d" % flops, "%.0f" % area, "%.0f" % (cells / phases),
                    clock(wall), "%.0f" % peak)])
    return 0


def main():
    if len(sys.argv) >= 4 and sys.argv[1] == "synth":
        return synth_table(sys.argv[2], sys.argv[3:])
    if len(sys.argv) == 4 and sys.argv[1] == "pnr":
        return pnr_table(sys.argv[2], sys.argv[3])
    if len(sys.argv) == 4 and sys.argv[1] == "glue":
        return glue_table(sys.argv[2], sys.argv[3])
    print("usage: summary.py synth DIR UNIT... | pnr DIR UNIT | glue DIR LANES")
    return 2


if __name__ == "__main__":
    sys.exit(main())
