#!/usr/bin/env python3
# ============================================================================
# pnr_row.py  Layout table rows from the flow's reports
# ============================================================================
"""Layout table rows from the reports of OpenROAD-flow-scripts.

Usage:
  pnr_row.py UNIT BUILD LOG_DIR REPORT_DIR TIME_FILE
  pnr_row.py --size UNIT BUILD SYNTH_STAT TIME_FILE
  pnr_row.py --rows PNR_DIR

The first form prints one Markdown row of a finished layout. It reads the
flow's metrics (LOG_DIR/6_report.json and 5_2_route.json), the corner report
of pnr_corners.tcl (REPORT_DIR/6_corners.txt, the worst slack and that of
each clock, of which the row gives the worst, and the recovery and removal
slack of rst_n, which the row counts with setup and hold) and the output of
/usr/bin/time -v, in several files joined by commas where a layout was
resumed. The second prints the cell count after synthesis, and the
third prints every row kept in PNR_DIR. A missing file, metric or line stops
the script with an error, because a row with a gap would read as a result.
"""
import glob
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
HEADER = (
    "| unit | build | cells | area, um^2 | utilization | setup slack WC / BC, ps"
    " | hold slack WC / BC, ps | route DRC | unrouted nets | wall time | peak memory"
    " | make target |\n"
    "| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |"
)


def fail(message):
    sys.exit("pnr_row: " + message)


def read_text(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError as error:
        fail("cannot read %s (%s)" % (path, error.strerror))


# ----------------------------------------------------------------------------
# Flow metrics
# ----------------------------------------------------------------------------
def metrics_of(path):
    try:
        data = json.loads(read_text(path))
    except ValueError:
        fail("%s is not JSON" % path)
    if not isinstance(data, dict):
        fail("%s holds no metrics" % path)
    return data


def pick(metrics, name, source):
    value = metrics.get(name)
    if value in (None, "N/A", "ERR", ""):
        fail("no %s in %s" % (name, source))
    try:
        return float(value)
    except (TypeError, ValueError):
        fail("%s in %s is not a number: %r" % (name, source, value))


def corner_slacks(path):
    slacks = {}
    clocks = {}
    resets = {}
    no_reset = False
    unrouted = None
    for line in read_text(path).splitlines():
        words = line.split()
        if len(words) == 3 and words[0] in ("setup", "hold"):
            slacks[(words[0], words[1])] = float(words[2])
        elif len(words) == 4 and words[0] in ("setup", "hold"):
            clocks.setdefault(words[3], {})[(words[0], words[1])] = float(words[2])
        elif words == ["reset", "none"]:
            no_reset = True
        elif len(words) == 4 and words[0] == "reset" and words[1] in ("recovery", "removal"):
            resets[(words[1], words[2])] = float(words[3])
        elif len(words) == 2 and words[0] == "unrouted":
            unrouted = int(words[1])
        elif words:
            fail("unparsed line in %s: %s" % (path, line))
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if (check, corner) not in slacks:
                fail("no %s slack at %s in %s" % (check, corner, path))
    for clock, figures in sorted(clocks.items()):
        for check in ("setup", "hold"):
            for corner in CORNERS:
                if (check, corner) not in figures:
                    fail("no %s slack of clock %s at %s in %s" % (check, clock, corner, path))
                if figures[(check, corner)] < slacks[(check, corner)]:
                    fail("%s slack of clock %s at %s in %s is below the worst" % (check, clock, corner, path))
    # The release of rst_n counts with setup and its assertion with hold
    if no_reset and resets:
        fail("reset slack given for a module without rst_n in %s" % path)
    for check, kind in (("recovery", "setup"), ("removal", "hold")):
        for corner in CORNERS if not no_reset else ():
            if (check, corner) not in resets:
                fail("no %s slack of rst_n at %s in %s" % (check, corner, path))
            slacks[(kind, corner)] = min(slacks[(kind, corner)], resets[(check, corner)])
    if unrouted is None:
        fail("no unrouted net count in %s" % path)
    return slacks, unrouted


# ----------------------------------------------------------------------------
# Run cost
# ----------------------------------------------------------------------------
def cost_of(path, last):
    wall = peak = None
    for line in read_text(path).splitlines():
        if "Elapsed (wall clock)" in line:
            wall = 0.0
            for part in line.rsplit(": ", 1)[1].strip().split(":"):
                wall = wall * 60 + float(part)
        match = re.search(r"Maximum resident set size \(kbytes\): (\d+)", line)
        if match:
            peak = int(match.group(1)) / 1024.0
        match = re.search(r"Exit status: (\d+)", line)
        if match and int(match.group(1)) != 0 and last:
            fail("the run timed in %s exited with status %s" % (path, match.group(1)))
    if wall is None or peak is None:
        fail("no wall time or peak memory in " + path)
    return wall, peak


# A layout resumed after a stop is timed in several files, given with commas.
# Only the last part must have ended well.
def cost(paths):
    parts = paths.split(",")
    costs = [cost_of(path, index == len(parts) - 1) for index, path in enumerate(parts)]
    return sum(wall for wall, _ in costs), max(peak for _, peak in costs)


# ----------------------------------------------------------------------------
# Rows
# ----------------------------------------------------------------------------
def layout_row(unit, build, log_dir, report_dir, time_file):
    final_json = os.path.join(log_dir, "6_report.json")
    route_json = os.path.join(log_dir, "5_2_route.json")
    final = metrics_of(final_json)
    route = metrics_of(route_json)
    cells = pick(final, "finish__design__instance__count__stdcell", final_json)
    area = pick(final, "finish__design__instance__area__stdcell", final_json)
    macros = pick(final, "finish__design__instance__count__macros", final_json)
    utilization = pick(final, "finish__design__instance__utilization", final_json)
    drc = pick(route, "detailedroute__route__drc_errors", route_json)
    slacks, unrouted = corner_slacks(os.path.join(report_dir, "6_corners.txt"))
    wall, peak = cost(time_file)
    area_text = "{:,.0f}".format(area)
    if macros:
        area_text += " and %d macros" % macros
    return "| %s | %s | %s | %s | %.0f %% | %+.1f / %+.1f | %+.1f / %+.1f | %d | %d | %.0f min | %.1f GB | `make pnr PNR_UNIT=%s PNR_BUILD=%s` |" % (
        unit, build, "{:,.0f}".format(cells), area_text, utilization * 100,
        slacks[("setup", "WC")], slacks[("setup", "BC")],
        slacks[("hold", "WC")], slacks[("hold", "BC")],
        drc, unrouted, wall / 60, peak / 1024, unit, build)


def size_row(unit, build, stat_file, time_file):
    text = read_text(stat_file)
    hierarchy = text.split("=== design hierarchy ===")
    section = hierarchy[-1] if len(hierarchy) > 1 else text
    match = re.search(r"^\s+(\d+)\s+\S+\s+cells$", section, re.M)
    if not match:
        fail("no cell count in " + stat_file)
    wall, peak = cost(time_file)
    return "%-12s %-10s %9d %7.0f %8.0f" % (unit, build, int(match.group(1)), wall, peak)


def all_rows(pnr_dir):
    rows = sorted(glob.glob(os.path.join(pnr_dir, "*.row")))
    if not rows:
        fail("no layout row in " + pnr_dir)
    lines = [HEADER]
    for path in rows:
        text = read_text(path).strip()
        if not text.startswith("| "):
            fail("%s holds no table row" % path)
        lines.append(text)
    return "\n".join(lines)


def main():
    args = sys.argv[1:]
    if len(args) == 5 and args[0] == "--size":
        print(size_row(*args[1:]))
    elif len(args) == 2 and args[0] == "--rows":
        print(all_rows(args[1]))
    elif len(args) == 5 and not args[0].startswith("-"):
        print(layout_row(*args))
    else:
        sys.exit(__doc__)


if __name__ == "__main__":
    main()
