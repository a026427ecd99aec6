#!/usr/bin/env python3
# =============================================================================
# report.py : one line per laid-out unit from the flow's reports
# =============================================================================
"""Reads every layout folder under the run folder (default build/pnr) and
prints cells, area, worst setup and hold slack at each corner, router DRC
count and route state. Fails on a missing report or value, and on a unit
that is not routed clean with positive slack."""

import argparse
import glob
import json
import os
import re
import sys

CORNERS = ("WC", "BC")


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

    good = drc == 0 and all(s >= 0 and h >= 0 for s, h in slack.values())
    commit = ""
    commit_path = os.path.join(folder, "commit.txt")
    if os.path.exists(commit_path):
        commit = open(commit_path).read().strip()
    fields = [design, variant, commit, "%d" % cells, "%d" % macros, "%.0f" % area]
    for corner in CORNERS:
        fields += ["%.1f" % slack[corner][0], "%.1f" % slack[corner][1]]
    fields += ["%d" % drc, "routed" if drc == 0 else "not-routed", "pass" if good else "FAIL"]
    return fields, good


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", nargs="?", default="build/pnr")
    args = parser.parse_args()
    folders = sorted(f for f in glob.glob(os.path.join(args.runs, "*")) if os.path.isdir(f))
    if not folders:
        sys.exit("%s: no layout folder" % args.runs)
    header = ["unit", "build", "commit", "cells", "macros", "area_um2"]
    for corner in CORNERS:
        header += [corner + "_setup_ps", corner + "_hold_ps"]
    header += ["drc", "route", "verdict"]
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
