#!/usr/bin/env python3
"""One table row from a finished layout of OpenROAD-flow-scripts.

Usage: pnr_row.py UNIT LOG_DIR TIME_FILE

Reads the metrics the flow writes as JSON in LOG_DIR (6_report.json for the
finished design, 5_2_route.json for the router) and the output of
/usr/bin/time -v in TIME_FILE. A metric that is missing fails the row, since
a row with a gap would read as a result.
"""
import glob
import json
import os
import re
import sys


def load(log_dir):
    metrics = {}
    for path in sorted(glob.glob(os.path.join(log_dir, "*.json"))):
        with open(path) as handle:
            try:
                data = json.load(handle)
            except ValueError:
                continue
        if isinstance(data, dict):
            metrics.update(data)
    return metrics


def pick(metrics, *names):
    for name in names:
        if name in metrics and metrics[name] not in (None, "N/A", "ERR"):
            return float(metrics[name])
    sys.exit("pnr_row: no metric among " + ", ".join(names))


def cost(time_file):
    wall = peak = None
    with open(time_file) as handle:
        for line in handle:
            if "Elapsed (wall clock)" in line:
                wall = 0.0
                for part in line.rsplit(": ", 1)[1].strip().split(":"):
                    wall = wall * 60 + float(part)
            match = re.search(r"Maximum resident set size \(kbytes\): (\d+)", line)
            if match:
                peak = int(match.group(1)) / 1024
    if wall is None or peak is None:
        sys.exit("pnr_row: no wall time or peak memory in " + time_file)
    return wall, peak


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__)
    unit, log_dir, time_file = sys.argv[1:]
    metrics = load(log_dir)
    cells = pick(metrics, "finish__design__instance__count__stdcell")
    area = pick(metrics, "finish__design__instance__area__stdcell")
    setup = pick(metrics, "finish__timing__setup__ws")
    hold = pick(metrics, "finish__timing__hold__ws")
    drc = pick(metrics, "detailedroute__route__drc_errors")
    power = pick(metrics, "finish__power__total")
    wall, peak = cost(time_file)
    print("%-6s %8d %9.0f %8.1f %7.1f %5d %8.2f %7.0f %7.0f"
          % (unit, cells, area, setup, hold, drc, power * 1e3, wall, peak))


if __name__ == "__main__":
    main()
