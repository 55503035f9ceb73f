import glob
import json
import math
import os
import re
import sys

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


def synth_table(syn_dir, units):
    failed = []
    rows = []
    paths = []
    for unit in units:
        unit_dir = os.path.join(syn_dir, unit)
        lanes = lanes_of(unit_dir)
        fields = {}
        names = {}
        try:
            with open(os.path.join(unit_dir, "sta.txt")) as report:
                for line in report:
                    key, value = line.split()
                    if key.startswith("worst_") and key != "worst_slack":
                        names[key] = value
                    else:
                        fields[key] = number(value)
            for key in ("unit_cells", "unit_area", "worst_slack", "tns"):
                if key not in fields:
                    raise ValueError(key)
            if fields["unit_cells"] <= 0:
                raise ValueError("no cells")
        except (OSError, ValueError) as error:
            failed.append(unit)
            rows.append((unit, lanes, "FAIL", "", "", "", "", str(error)))
            continue
        per_lane = "%.0f" % (fields["unit_cells"] / int(lanes)) if lanes != "-" else "-"
        rows.append((unit, lanes, "%d" % fields["unit_cells"], per_lane,
                     "%.0f" % fields["unit_area"], "%.1f" % fields["worst_slack"],
                     "%.1f" % fields["tns"], os.path.join(unit_dir, "paths.rpt")))
        paths.append((unit, names.get("worst_start", "-"), names.get("worst_end", "-")))
    header = ("unit", "lanes", "cells", "per_lane", "area_um2", "wns_ps", "tns_ps", "paths")
    widths = [max(len(row[i]) for row in rows + [header]) for i in range(7)]
    for row in [header] + rows:
        print("  ".join(row[i].ljust(widths[i]) for i in range(7)) + "  " + row[7])
    if paths:
        print()
        header = ("unit", "worst_start", "worst_end")
        widths = [max(len(row[i]) for row in paths + [header]) for i in range(2)]
        for row in [header] + paths:
            print("  ".join(row[i].ljust(widths[i]) for i in range(2)) + "  " + row[2])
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
    drc = metrics.get("detailedroute__route__drc_errors")
    if drc is not None:
        print("router DRC violations %d" % int(drc))
    print("reached %s" % reached)
    if missing:
        print("pnr %s: a metric is missing" % unit)
    return 0 if reached == "finish" and not missing else 1


def main():
    if len(sys.argv) >= 4 and sys.argv[1] == "synth":
        return synth_table(sys.argv[2], sys.argv[3:])
    if len(sys.argv) == 4 and sys.argv[1] == "pnr":
        return pnr_table(sys.argv[2], sys.argv[3])
    print("usage: summary.py synth DIR UNIT... | pnr DIR UNIT")
    return 2


if __name__ == "__main__":
    sys.exit(main())
