#!/usr/bin/env python3
# =============================================================================
# report.py : one line per laid-out unit from the flow's reports
# =============================================================================
"""Reads the layout folder of every line of pnr/units.txt under the run
folder (default build/pnr) and prints cells, area, worst setup and hold
slack at each corner, router DRC count, route state, the elapsed time of
all flow steps and their peak memory. Fails on a missing folder, report or
value, and on a unit that is not routed clean with positive slack."""

import argparse
import glob
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
UNITS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "units.txt")
STEP_END = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                      r"Peak memory: (\d+)KB")


def layouts(path):
    # folder names as pnr/run.sh forms them
    names = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            unit, build = fields[0], fields[1]
            variant = build + "".join("_" + re.sub(r"[^A-Za-z0-9]", "", p) for p in fields[2:])
            names.append("%s.%s" % (unit, variant))
    return names


def step_totals(logs):
    seconds = 0.0
    peak_kb = 0
    steps = 0
    for path in glob.glob(os.path.join(logs, "*.log")):
        with open(path, errors="replace") as handle:
            for line in handle:
                match = STEP_END.search(line)
                if match:
                    hours, minutes, secs, peak = match.groups()
                    seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                    peak_kb = max(peak_kb, int(peak))
                    steps += 1
    if steps == 0:
        raise ValueError("%s: no step times" % logs)
    return seconds, peak_kb


def metrics(path):
    with open(path) as handle:
        return json.load(handle)


def value(data, key, path):
    if key not in data:
        raise KeyError("%s: no %s" % (path, key))
    return data[key]


def corner_slack(path):
    slack = {}
    with open(path) as handle:
        for line in handle.read().splitlines()[1:]:
            fields = line.split()
            if len(fields) != 3:
                raise ValueError("%s: unparsed line %r" % (path, line))
            slack[fields[0]] = (float(fields[1]), float(fields[2]))
    for corner in CORNERS:
        if corner not in slack:
            raise KeyError("%s: no corner %s" % (path, corner))
    return slack


def unit_line(folder):
    logs = glob.glob(os.path.join(folder, "logs/asap7/*/*"))
    if len(logs) != 1:
        raise FileNotFoundError("%s: no flow log folder" % folder)
    logs = logs[0]
    design, variant = logs.split(os.sep)[-2:]
    reports = os.path.join(folder, "reports/asap7", design, variant)
    results = os.path.join(folder, "results/asap7", design, variant)

    finish_path = os.path.join(logs, "6_report.json")
    route_path = os.path.join(logs, "5_2_route.json")
    finish = metrics(finish_path)
    route = metrics(route_path)
    cells = value(finish, "finish__design__instance__count__stdcell", finish_path)
    macros = value(finish, "finish__design__instance__count__macros", finish_path)
    area = value(finish, "finish__design__instance__area", finish_path)
    drc = value(route, "detailedroute__route__drc_errors", route_path)
    slack = corner_slack(os.path.join(reports, "6_corners.rpt"))
    if not os.path.exists(os.path.join(results, "6_final.odb")):
        raise FileNotFoundError("%s: no 6_final.odb" % results)

    seconds, peak_kb = step_totals(logs)

    good = drc == 0 and all(s >= 0 and h >= 0 for s, h in slack.values())
    commit = ""
    commit_path = os.path.join(folder, "commit.txt")
    if os.path.exists(commit_path):
        commit = open(commit_path).read().strip()
    fields = [design, variant, commit, "%d" % cells, "%d" % macros, "%.0f" % area]
    for corner in CORNERS:
        fields += ["%.1f" % slack[corner][0], "%.1f" % slack[corner][1]]
    fields += ["%d" % drc, "routed" if drc == 0 else "not-routed"]
    fields += ["%.0f" % (seconds / 60), "%.1f" % (peak_kb / 1048576.0), "pass" if good else "FAIL"]
    return fields, good


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", nargs="?", default="build/pnr")
    args = parser.parse_args()
    folders = [os.path.join(args.runs, name) for name in layouts(UNITS)]
    if not folders:
        sys.exit("%s: no unit listed" % UNITS)
    header = ["unit", "build", "commit", "cells", "macros", "area_um2"]
    for corner in CORNERS:
        header += [corner + "_setup_ps", corner + "_hold_ps"]
    header += ["drc", "route", "minutes", "peak_GiB", "verdict"]
    rows = [header]
    failed = False
    for folder in folders:
        try:
            fields, good = unit_line(folder)
        except (OSError, KeyError, ValueError) as error:
            fields, good = [os.path.basename(folder), "missing: %s" % error], False
        rows.append(fields)
        failed = failed or not good
    for row in rows:
        print(" ".join("%-12s" % field for field in row).rstrip())
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
