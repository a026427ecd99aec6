#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : merged RTL and cover point coverage of the test runs
# =============================================================================
"""Merge the coverage data of every unit and top-level run and report it.

Line and branch figures are taken over rtl/ without the bound checkers and
latency probes, after the exclusions. Exits 1 when a figure is below the
target, a cover point of the testbench was never hit, a data file is missing
or an exclusion matches no code."""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0
SKIPPED = ["*_checker.sv", "*_bind.sv", "arn_*_probe*.sv", "arn_probe_pkg.sv"]
COVER_FILE = "dv/tb/arn_tb_cover.sv"
KEY = re.compile(r"^C '(.*)' (\d+)$")


# -----------------------------------------------------------------------------
# Expected data files
# -----------------------------------------------------------------------------
def expected_runs():
    runs = []
    for tb in sorted(glob.glob("dv/unit/*/tb.f")):
        unit = tb.split("/")[2]
        cases_file = f"dv/unit/{unit}/cases"
        cases = []
        if os.path.exists(cases_file):
            with open(cases_file) as handle:
                cases = [w for line in handle for w in line.split("#")[0].split()]
        if cases:
            runs += [(f"unit-{unit}.{c}", f"build/unit/{unit}/coverage-{c}.dat") for c in cases]
        else:
            runs.append((f"unit-{unit}", f"build/unit/{unit}/coverage.dat"))
    with open("dv/tb/tests.txt") as handle:
        for line in handle:
            words = line.split()
            if len(words) == 2 and not line.startswith("#"):
                build, test = words
                runs.append((f"top-{build}-{test}", f"build/top/{build}/run/{test}/coverage.dat"))
    return runs


# -----------------------------------------------------------------------------
# Data
# -----------------------------------------------------------------------------
def parse(path):
    points = []
    with open(path, errors="replace") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            match = KEY.match(line.rstrip("\n"))
            if not match:
                sys.exit(f"coverage_report: unparsed line in {path}: {line.strip()[:80]}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            points.append((fields, int(match.group(2))))
    return points


def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            words = line.rstrip("\n").split("\t")
            if len(words) != 3 or not words[2].strip():
                sys.exit(f"coverage_report: {path}:{number}: want file, lines and reason")
            exclusions.append({"file": words[0], "lines": line_set(words[1]),
                               "text": f"{words[0]}:{words[1]}", "used": False})
    return exclusions


def excluded(exclusions, name, line):
    for item in exclusions:
        if item["file"] == name and line in item["lines"]:
            item["used"] = True
            return True
    return False


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.tsv")
    parser.add_argument("--plan", default="doc/test_plan.rst")
    parser.add_argument("--annotate", action="store_true", help="write annotated sources")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    failures = []

    # data files of the run
    files = []
    for name, path in expected_runs():
        if os.path.exists(path):
            files.append(path)
            if not os.path.exists(f"build/results/{name}.pass"):
                print(f"data of a run that did not pass: {name}")
        elif os.path.exists(f"build/results/{name}.known"):
            print(f"no data: {name} (known failure)")
        else:
            failures.append(f"data file missing: {path} ({name})")
    if not files:
        failures.append("no coverage data")
        return finish(failures, [])
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True)
    if args.annotate:
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotate"),
                        "--annotate-min", "1", merged], check=True)

    # RTL points, joined over instances
    exclusions = read_exclusions(args.exclusions)
    counts = defaultdict(int)
    spans = {}
    user = defaultdict(int)
    for fields, count in parse(merged):
        name = fields.get("f", "")
        kind = fields.get("t", "")
        if kind in ("user", "covergroup") and name.endswith(COVER_FILE):
            label = fields["h"].split("u_cover.")[-1]
            user[label] += count
            continue
        if kind not in ("line", "branch") or not name.startswith("rtl/"):
            continue
        if any(fnmatch.fnmatch(os.path.basename(name), p) for p in SKIPPED):
            continue
        if excluded(exclusions, name, int(fields["l"])):
            continue
        branch = kind == "branch" or fields.get("o") == "case"
        key = (name, fields["l"], fields["n"], fields.get("o", ""), branch)
        counts[key] += count
        spans[key] = line_set(fields.get("S", ""))

    lines = defaultdict(bool)
    units = defaultdict(lambda: [0, 0, 0, 0])
    for key, count in counts.items():
        name = key[0]
        for line in spans[key]:
            if not excluded(exclusions, name, line):
                lines[(name, line)] |= count > 0
        if key[4]:
            units[name.split("/")[1]][2] += count > 0
            units[name.split("/")[1]][3] += 1
    for (name, _), hit in lines.items():
        units[name.split("/")[1]][0] += hit
        units[name.split("/")[1]][1] += 1
    for item in exclusions:
        if not item["used"]:
            failures.append(f"exclusion matches no point: {item['text']}")

    rows = [("Unit", "Lines", "%", "Branches", "%")]
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        total = [a + b for a, b in zip(total, figures)]
        rows.append(row(unit, figures, failures))
    rows.append(row("total", total, failures))

    # cover points of the test plan
    with open(args.plan) as handle:
        plan = handle.read()
    for label in sorted(user):
        group = label.split(".")[0]
        if user[label] == 0:
            failures.append(f"cover point never hit: {label}")
        if group not in plan:
            failures.append(f"cover point not in the test plan: {group}")
    if not user:
        failures.append("no cover point data")
    hit = sum(1 for v in user.values() if v)
    rows.append(("cover points", f"{hit}/{len(user)}", f"{percent(hit, len(user)):.1f}", "", ""))
    return finish(failures, rows, os.path.join(args.out, "report.txt"), len(files))


def row(unit, figures, failures):
    lines = percent(figures[0], figures[1])
    branches = percent(figures[2], figures[3])
    for label, value in (("lines", lines), ("branches", branches)):
        if value < TARGET:
            failures.append(f"{unit} {label} {value:.1f}% below {TARGET:.0f}%")
    return (unit, f"{figures[0]}/{figures[1]}", f"{lines:.1f}",
            f"{figures[2]}/{figures[3]}", f"{branches:.1f}")


def finish(failures, rows, path=None, runs=0):
    text = []
    if rows:
        text.append(f"{runs} data files merged")
        for cells in rows:
            text.append(f"{cells[0]:<14} {cells[1]:>13} {cells[2]:>6}  {cells[3]:>13} {cells[4]:>6}")
    text += [f"FAIL {f}" for f in failures]
    text.append("FAIL" if failures else "PASS")
    if path:
        with open(path, "w") as handle:
            handle.write("\n".join(text) + "\n")
    print("\n".join(text))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
