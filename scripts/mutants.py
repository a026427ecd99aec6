#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================
"""Draw mutants into dv/mutants.tsv, or run every row on a copy of the tree.

draw UNIT COUNT   draws COUNT lines with shuf from the unit's RTL and adds rows;
                  --since REV keeps to lines added after REV, --only FILE to
                  the named files of the unit
run [ID...]       applies each row, or the named rows, to its own copy and runs
                  the row's test
check             checks the table and the waivers
relocate          moves each row to the line where its text now stands
prove ID MODULE   proves a surviving row equivalent with Yosys, on MODULE alone

A row's test is a unit test (unit-NAME) or one case of a unit with a cases
file (unit-NAME.CASE). A unit test with cases survives only if every case
passes.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

TABLE = "dv/mutants.tsv"
COVERAGE_CONFIG = "dv/coverage.vlt"
# Wall-clock bound on one row, only against a hung run. The shared CI machine
# has run one bm row for 20 minutes, so the bound sits well above that.
TIMEOUT = 3600
EQUIVALENT = "dv/mutants_equivalent.tsv"
KNOWN = "doc/known_issues.rst"
HEADER = (
    "# Deliberate test bugs. Each row is one fault applied to a copy of the\n"
    "# tree and run against its test; it never enters the product.\n"
    "# id\tfile\tline\tkind\told\tnew\ttest\n"
)

# Fixed operator list, in order of preference for a line. Control operators
# change a decision, data operators change a value.
OPERATORS = [
    ("control", r"==", "!="),
    ("control", r"!=", "=="),
    ("control", r"&&", "||"),
    ("control", r"\|\|", "&&"),
    ("control", r"(?<![<>=!])<(?![<=])", "<="),
    ("control", r">=", ">"),
    ("control", r"\bif \((?!!)", "if (!"),
    ("control", r"1'b1", "1'b0"),
    ("control", r"1'b0", "1'b1"),
    ("data", r"\+ 1'b1", "- 1'b1"),
    ("data", r"(?<![+])\+(?![+:])", "-"),
    ("data", r"(?<![-])-(?![-:>])", "+"),
    ("data", r"\^", "|"),
    ("data", r"(?<![&])&(?![&])", "|"),
    ("data", r"\[0\]", "[1]"),
    ("data", r"<< 1", "<< 2"),
]

UNIT_DIRS = {
    "time": ["rtl/time"],
    "async_fifo": ["rtl/common/arn_async_fifo.sv", "rtl/common/arn_fifo.sv"],
    "mac": ["rtl/mac"],
    "mac_tx": ["rtl/mac/arn_mac_tx.sv", "rtl/mac/arn_mac_tx_line.sv", "rtl/mac/arn_mm_tx_queue.sv",
               "rtl/mac/arn_mm_tx_verify.sv", "rtl/mac/arn_mm_tx_report.sv"],
    "mac_rx": ["rtl/mac/arn_mac_rx.sv", "rtl/mac/arn_mac_rx_decode.sv",
               "rtl/mac/arn_mm_rx_reasm.sv", "rtl/mac/arn_mm_rx_counters.sv"],
    "fwd": ["rtl/forward"],
    "bm": ["rtl/buffer"],
    "qm": ["rtl/queue"],
    "sched": ["rtl/egress/scheduler.f"],
    "psfp": ["rtl/psfp"],
    "ram": ["rtl/common/arn_ram_1r1w.sv"],
    "edit": ["rtl/egress/editor.f"],
    "mgmt": ["rtl/mgmt"],
}


def unit_files(unit):
    files = []
    for entry in UNIT_DIRS[unit]:
        if entry.endswith(".sv"):
            files.append(entry)
            continue
        if entry.endswith(".f"):
            flist, base = entry, os.path.dirname(entry)
        else:
            flist, base = os.path.join(entry, os.path.basename(entry) + ".f"), entry
        for line in open(flist):
            line = line.strip()
            if line and not line.startswith(("//", "#", "-", "+")):
                files.append(os.path.normpath(os.path.join(base, line)))
    return files


def candidate(text):
    code = text.split("//")[0]
    skip = ("module", "import", "parameter", "localparam", "input", "output", "typedef", "`",
            "logic", "wire", "genvar", "function", "task", "assert", "$")
    if not code.strip() or code.strip().startswith(skip) or "$" in code:
        return None
    for kind, pattern, new in OPERATORS:
        match = re.search(pattern, code)
        if match:
            old_text = code.strip()
            new_text = (code[: match.start()] + new + code[match.end():]).strip()
            return kind, old_text, new_text
    return None


def read_table():
    rows = []
    if os.path.exists(TABLE):
        for line in open(TABLE):
            if line.startswith("#") or not line.strip():
                continue
            rows.append(line.rstrip("\n").split("\t"))
    return rows


def added_lines(path, since):
    """Line numbers of path that are new or changed after revision since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path],
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, length = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(first, first + length))
    return numbers


def draw(unit, count, since=None, only=None):
    files = unit_files(unit)
    if only:
        missing = [path for path in only if os.path.normpath(path) not in files]
        if missing:
            sys.exit(f"not RTL of unit {unit}: {' '.join(missing)}")
        files = [path for path in files if path in {os.path.normpath(p) for p in only}]
    lines = []
    for path in files:
        keep = added_lines(path, since) if since else None
        for number, text in enumerate(open(path), start=1):
            if keep is not None and number not in keep:
                continue
            found = candidate(text)
            if found:
                lines.append((path, number, *found))
    listing = "\n".join(f"{i}" for i in range(len(lines)))
    order = subprocess.run(["shuf"], input=listing, capture_output=True, text=True, check=True).stdout.split()
    rows = read_table()
    taken = {(r[1], r[2]) for r in rows}
    next_id = max([int(r[0][1:]) for r in rows] + [0]) + 1
    control = sum(1 for r in rows if r[3] == "control")
    picked = []
    for index in order:
        path, number, kind, old, new = lines[int(index)]
        if (path, str(number)) in taken:
            continue
        # keep about half of the draw in control logic
        want_control = control + sum(1 for p in picked if p[2] == "control") < (len(rows) + len(picked) + 1) / 2
        if (kind == "control") != want_control and len(lines) > 4 * count:
            continue
        picked.append((path, number, kind, old, new))
        if len(picked) == count:
            break
    new_file = not os.path.exists(TABLE)
    with open(TABLE, "a") as table:
        if new_file:
            table.write(HEADER)
        for path, number, kind, old, new in picked:
            table.write(f"M{next_id:02d}\t{path}\t{number}\t{kind}\t{old}\t{new}\tunit-{unit}\n")
            next_id += 1
    print(f"drew {len(picked)} mutants for {unit}")


def unit_sources(unit):
    """The unit's own testbench folder and every dv folder its file list names."""
    folders = {os.path.join("dv", "unit", unit)}
    for token in open(os.path.join("dv", "unit", unit, "tb.f")).read().split():
        token = token.split("+incdir+")[-1]
        if token.startswith("dv/"):
            folders.add(os.path.dirname(token) if os.path.isfile(token) else token)
    return sorted(folders)


def copy_tree(unit, work):
    """Copy what a unit run reads: the RTL, the unit's testbench, the make,
    check and compiler cache scripts, the coverage configuration of every
    model build, the known-issues list that check.sh consults and the table,
    from which the Makefile takes the unit's build options."""
    items = ["rtl", "Makefile", os.path.join("scripts", "check.sh"),
             os.path.join("scripts", "unit_model.sh"), os.path.join("scripts", "objcache.sh"),
             COVERAGE_CONFIG, KNOWN,
             TABLE] + unit_sources(unit)
    for item in items:
        target = os.path.join(work, item)
        if os.path.isdir(item):
            shutil.copytree(item, target)
        elif os.path.exists(item):
            os.makedirs(os.path.dirname(target), exist_ok=True)
            shutil.copy(item, target)


def run_make(test, work):
    """Run the row's test in its copy. Returns the CPU seconds of the make and
    its children, or None on a wall-clock time-out."""
    process = subprocess.Popen(["make", "-s", test], cwd=work, stdout=subprocess.DEVNULL,
                               stderr=subprocess.DEVNULL, start_new_session=True)
    deadline = time.time() + TIMEOUT
    while True:
        pid, _, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = 0
            return usage.ru_utime + usage.ru_stime
        if time.time() > deadline:
            os.killpg(process.pid, 9)
            os.wait4(process.pid, 0)
            process.returncode = -9
            return None
        time.sleep(0.5)


def run_one(row):
    ident, path, number, kind, old, new, test = row
    work = os.path.join("build", "mutants", ident)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    copy_tree(test[len("unit-"):].partition(".")[0], work)
    if not apply_row(row, work):
        return ident, "fail", f"{path}:{number} no longer holds the drawn text", 0.0
    cpu = run_make(test, work)
    if cpu is None:
        prune(work)
        return ident, "fail", "wall-clock time-out, not a kill", 0.0
    try:
        return (*verdict_of(ident, work, test), cpu)
    finally:
        prune(work)


def locate(row, root="."):
    """Index of the row's line in its file under root, or None."""
    path, number, old = row[1], int(row[2]), row[4]
    target = os.path.join(root, path)
    if not os.path.exists(target):
        return None
    text = open(target).read().split("\n")
    if number - 1 < len(text) and old in text[number - 1]:
        return number - 1
    # the line moved: take it where the same text stands exactly once
    matches = [i for i, line in enumerate(text) if old in line]
    return matches[0] if len(matches) == 1 else None


def apply_row(row, work):
    index = locate(row, work)
    if index is None:
        return False
    target = os.path.join(work, row[1])
    text = open(target).read().split("\n")
    text[index] = text[index].replace(row[4], row[5], 1)
    open(target, "w").write("\n".join(text))
    return True


# Equivalence of a surviving row with Yosys: both sides are read with slang
# and flattened, and every signal of the committed module is matched by name
# in the mutated one. A signal whose width the row changed is matched on its
# common low bits with --match NAME:BITS. Identical logic, memories included,
# is merged first, so the solver sees only what the row changed. A memory of
# the mutated side that is not merged fails the proof. The merged memories
# are then cut, so both sides read the same free values, which keeps large
# RAMs out of the solver. The asynchronous resets are modelled as
# synchronous on both sides, as the SAT solver needs.
EQUIV_READ = """read_slang --top {top}{defines} -F {root}/rtl/arn_switch.f
hierarchy -top {top}
proc
flatten
memory -nomap
opt_clean
rename {top} {side}
design -stash {side}
"""
EQUIV_PROVE = """design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
cd equiv
{match}equiv_struct -icells
select -assert-none t:$mem_v2 n:*_gate %i
equiv_simple
delete t:$mem_v2
equiv_induct
equiv_status -assert
"""


def prove(ident, top, timeout, defines, match):
    rows = [r for r in read_table() if r[0] == ident]
    if not rows:
        sys.exit(f"no row {ident}")
    work = os.path.join("build", "equiv", ident)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    if not apply_row(rows[0], work):
        sys.exit(f"{ident}: {rows[0][1]}:{rows[0][2]} no longer holds the drawn text")
    script = os.path.join(work, "equiv.ys")
    flags = "".join(f" -D{define}" for define in defines)
    with open(script, "w") as out:
        out.write(EQUIV_READ.format(top=top, root=".", side="gold", defines=flags))
        out.write(EQUIV_READ.format(top=top, root=work, side="gate", defines=flags))
        bits = [item.split(":") for item in match]
        out.write(EQUIV_PROVE.format(match="".join(
            f"equiv_add {name}_gold[{int(width) - 1}:0] {name}_gate[{int(width) - 1}:0]\n"
            for name, width in bits)))
    log = os.path.join(work, "equiv.log")
    start = time.time()
    try:
        done = subprocess.run(["yosys", "-q", "-l", log, script], capture_output=True, text=True,
                              timeout=timeout)
    except subprocess.TimeoutExpired:
        print(f"{ident} undecided: no result within {timeout} s")
        return 1
    status = re.findall(r"Of those cells (\d+) are proven and (\d+) are unproven", open(log).read())
    if done.returncode != 0 or not status or status[-1][1] != "0":
        print(f"{ident} not proved equivalent ({top}, see {log})")
        return 1
    print(f"{ident} proved equivalent: {top}, {status[-1][0]} signal bits, {time.time() - start:.0f} s")
    return 0


def relocate():
    """Move every row to the line where its text now stands."""
    lines = open(TABLE).read().split("\n")
    for number, line in enumerate(lines):
        if line.startswith("#") or not line.strip():
            continue
        row = line.split("\t")
        index = locate(row)
        if index is None:
            print(f"{row[0]}: {row[1]}:{row[2]} no longer holds the drawn text once")
        elif index + 1 != int(row[2]):
            print(f"{row[0]}: {row[1]} line {row[2]} -> {index + 1}")
            row[2] = str(index + 1)
            lines[number] = "\t".join(row)
    open(TABLE, "w").write("\n".join(lines))


def timed_run(row):
    start = time.time()
    ident, verdict, note, cpu = run_one(row)
    return ident, verdict, note, start, time.time(), cpu


def prune(work):
    """Keep a mutant's logs and results, drop its copied tree and models."""
    for item in os.listdir(work):
        if item != "build":
            path = os.path.join(work, item)
            if os.path.isdir(path):
                shutil.rmtree(path, ignore_errors=True)
            else:
                os.remove(path)
    build = os.path.join(work, "build")
    if os.path.isdir(build):
        for item in os.listdir(build):
            if item not in ("logs", "results"):
                shutil.rmtree(os.path.join(build, item), ignore_errors=True)


def verdict_of(ident, work, test):
    results = os.path.join(work, "build", "results")
    unit, _, case = test[len("unit-"):].partition(".")
    if not os.path.exists(os.path.join(results, f"unit-{unit}-build.pass")):
        return ident, "fail", "mutant does not build: the row must leave the table"
    checks = [test]
    cases_file = os.path.join(work, "dv", "unit", unit, "cases")
    if not case and os.path.exists(cases_file):
        checks = [f"{test}.{name}" for name in unit_cases(cases_file)]
    verdicts = {}
    for check in checks:
        found = [v for v in ("pass", "fail", "known") if os.path.exists(os.path.join(results, f"{check}.{v}"))]
        if not found:
            return ident, "fail", f"{check} recorded no verdict"
        verdicts[check] = found[0]
    if all(v == "pass" for v in verdicts.values()):
        return ident, "fail", "survived"
    killers = " ".join(sorted(c for c, v in verdicts.items() if v != "pass"))
    return ident, "pass", f"killed by {killers}"


def unit_cases(path):
    names = []
    for line in open(path):
        name = line.split("#")[0].strip()
        if name:
            names.append(name)
    return names


def read_equivalent():
    rows = {}
    if os.path.exists(EQUIVALENT):
        for line in open(EQUIVALENT):
            if line.startswith("#") or not line.strip():
                continue
            ident, status, reason = line.rstrip("\n").split("\t")
            rows[ident] = (status, reason)
    waived = sum(1 for status, _ in rows.values() if status == "waived")
    return rows, waived


def check():
    rows = read_table()
    os.makedirs("build/results", exist_ok=True)
    _, waived = read_equivalent()
    for name in ("mutants-waivers", "mutants-table"):
        for stale in ("pass", "fail"):
            path = f"build/results/{name}.{stale}"
            if os.path.exists(path):
                os.remove(path)
    if waived > 2:
        print(f"{waived} mutants waived, at most two are allowed")
        open("build/results/mutants-waivers.fail", "w").close()
    if not rows:
        print("mutant table is empty")
        open("build/results/mutants-table.fail", "w").close()


def run(idents, jobs):
    rows = read_table()
    # every copy compiles into the tree's one cache, so rows of a unit share it
    os.environ.setdefault("CCACHE_DIR", os.path.abspath(os.path.join("build", "ccache")))
    os.makedirs("build/results", exist_ok=True)
    equivalent, _ = read_equivalent()
    known = open(KNOWN).read() if os.path.exists(KNOWN) else ""
    if idents:
        unknown = set(idents) - {r[0] for r in rows}
        for ident in sorted(unknown):
            print(f"{'mutant-' + ident:40s} fail (no such row)")
            open(f"build/results/mutant-{ident}.fail", "w").close()
        rows = [r for r in rows if r[0] in idents]
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for ident, verdict, note, start, end, cpu in pool.map(timed_run, rows):
            if note == "survived" and ident in equivalent:
                status, reason = equivalent[ident]
                how = {"eqy": "proved equivalent with eqy", "yosys": "proved equivalent with Yosys"}
                verdict, note = "known", f"survived, {how.get(status, 'waived')}: {reason}"
            elif ident in equivalent:
                note += ", listed as equivalent but killed: remove it from the list"
                verdict = "fail"
            # a failing row that the known-issues list names is recorded as known, as check.sh does
            if verdict == "fail" and f"``mutant-{ident}``" in known:
                verdict, note = "known", note + ", listed in the known-issues list"
            for stale in ("pass", "fail", "known"):
                path = f"build/results/mutant-{ident}.{stale}"
                if os.path.exists(path):
                    os.remove(path)
            open(f"build/results/mutant-{ident}.{verdict}", "w").close()
            os.makedirs("build/logs", exist_ok=True)
            with open("build/logs/times.tsv", "a") as times:
                times.write(f"mutant-{ident}\t{start:.1f}\t{end:.1f}\t{verdict}\t{end - start:.1f}\t{cpu:.1f}\n")
            print(f"{'mutant-' + ident:40s} {verdict} ({note})")


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("unit", choices=sorted(UNIT_DIRS))
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--since", help="draw only from lines added after this revision")
    draw_parser.add_argument("--only", nargs="+", help="draw only from these files of the unit")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("idents", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=4)
    sub.add_parser("check")
    sub.add_parser("relocate")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("ident")
    prove_parser.add_argument("top", help="module that holds the row, proved alone")
    prove_parser.add_argument("--timeout", type=int, default=TIMEOUT)
    prove_parser.add_argument("--define", nargs="*", default=[],
                              help="build defines, as NAME=VALUE")
    prove_parser.add_argument("--match", nargs="*", default=[],
                              help="signals whose width the row changed, as NAME:BITS")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.unit, args.count, args.since, args.only)
    elif args.command == "check":
        check()
    elif args.command == "relocate":
        relocate()
    elif args.command == "prove":
        return prove(args.ident, args.top, args.timeout, args.define, args.match)
    else:
        run(args.idents, args.jobs)


if __name__ == "__main__":
    sys.exit(main())
