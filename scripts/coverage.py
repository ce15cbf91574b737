#!/usr/bin/env python3
"""Merge the coverage data of a test run and check it against the targets."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TARGET = 90.0
EXCLUSIONS = ROOT / "dv/coverage/exclusions.tsv"
KNOWN_MISSES = ROOT / "dv/coverage/known_misses.tsv"
PLAN = ROOT / "doc/verification.rst"
COVER_FILE = "dv/tb/tb_cover.svh"


def fail(problems, text):
    problems.append(text)
    print(f"FAIL {text}", flush=True)


def relative(path):
    path = Path(os.path.normpath(path))
    try:
        return path.relative_to(ROOT).as_posix()
    except ValueError:
        return path.as_posix()


def read_tsv(path, columns, problems):
    rows = []
    if not path.is_file():
        fail(problems, f"missing {relative(path)}")
        return rows
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("\t")]
        if len(fields) != columns or not fields[-1]:
            fail(problems, f"{relative(path)}:{number}: expected {columns} tab-separated fields "
                           "ending in a reason")
            continue
        rows.append(fields + [f"{relative(path)}:{number}"])
    return rows


def read_info(path):
    """Lines and branches per RTL source file from the lcov file."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for line in path.read_text().splitlines():
        if line.startswith("SF:"):
            source = relative(line[3:])
        elif line.startswith("DA:") and source:
            number, count = line[3:].split(",")[:2]
            lines[source][int(number)] = lines[source].get(int(number), 0) + int(count)
        elif line.startswith("BRDA:") and source:
            number, block, branch, count = line[5:].split(",")
            key = (int(number), block, branch)
            hits = 0 if count == "-" else int(count)
            branches[source][key] = branches[source].get(key, 0) + hits
    return lines, branches


def read_cover_points(path):
    """Hit counts of the testbench cover properties, by label."""
    counts = defaultdict(int)
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, _, count = line[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        if fields.get("t") == "user" and relative(fields.get("f", "")).endswith(COVER_FILE):
            counts[fields.get("o", "")] += int(count)
    return counts


def plan_cover_points(problems):
    """Cover property labels named in the cover point table of the test plan."""
    text = PLAN.read_text() if PLAN.is_file() else ""
    match = re.search(r"^Cover points\n~+\n(.*?)(?=^\S[^\n]*\n[-~=]{4,}\n)", text, re.M | re.S)
    labels = re.findall(r"``(cover_[a-z0-9_]+)``", match.group(1)) if match else []
    if not labels:
        fail(problems, "no cover points found in the test plan's cover point table")
    return labels


def apply_exclusions(lines, branches, problems, subset):
    """Drop the excluded points, and return the files excluded whole."""
    whole = set()
    for path, text, reason, where in read_tsv(EXCLUSIONS, 3, problems):
        source = ROOT / path
        if not source.is_file():
            fail(problems, f"{where}: no file {path}")
            continue
        if text == "*":
            whole.add(path)
            numbers = set(lines.get(path, {})) | {key[0] for key in branches.get(path, {})}
        else:
            numbers = {n for n, line in enumerate(source.read_text().splitlines(), 1)
                       if line.strip() == text}
        points = 0
        for number in numbers:
            points += int(lines.get(path, {}).pop(number, None) is not None)
            for key in [key for key in branches.get(path, {}) if key[0] == number]:
                del branches[path][key]
                points += 1
        if points == 0 and text != "*" and subset and path not in lines and path not in branches:
            print(f"{where}: {path} is not in this subset")
        elif points == 0 and text != "*":
            fail(problems, f"{where}: excludes no coverage point ({path}: {text})")
        else:
            print(f"excluded {points} points in {path} ({reason})")
    return whole


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", default=str(ROOT / "build/test/coverage"))
    parser.add_argument("--out", default=str(ROOT / "build/coverage"))
    parser.add_argument("--subset", default="",
                        help="the make variables that chose a part of the list; its figures "
                             "are reported and not judged against the targets")
    args = parser.parse_args()
    subset = args.subset
    problems = []
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Merge
    runs = sorted(Path(args.data).glob("*.dat"))
    if not runs:
        fail(problems, f"no coverage data in {args.data}")
        return 1
    tool = shutil.which("verilator_coverage")
    if not tool:
        fail(problems, "verilator_coverage not found")
        return 1
    merged, info = out / "merged.dat", out / "merged.info"
    result = subprocess.run([tool, "--write", str(merged), "--write-info", str(info),
                             *map(str, runs)], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, check=False)
    (out / "merge.log").write_text(result.stdout)
    if result.returncode != 0 or not info.is_file():
        fail(problems, f"verilator_coverage failed, see {out / 'merge.log'}")
        return 1
    print(f"merged {len(runs)} runs")
    if subset:
        print(f"subset {subset}: the figures below come from these {len(runs)} runs only. "
              f"The {TARGET:.0f} % targets, known misses and cover points apply to the whole "
              "list, so they are not judged here.")

    lines, branches = read_info(info)
    whole = apply_exclusions(lines, branches, problems, subset)

    # Figures per unit, a unit being one directory of rtl/
    units = sorted(path.name for path in (ROOT / "rtl").iterdir()
                   if path.is_dir() and any(relative(source) not in whole
                                            for source in path.glob("*.v")))
    if subset:
        reached = {source.split("/")[1] for source in set(lines) | set(branches)
                   if source.startswith("rtl/")}
        for unit in sorted(set(units) - reached):
            print(f"{unit}: not in this subset")
        units = sorted(set(units) & reached)
        if not units:
            fail(problems, "no RTL coverage point in this subset")
    totals = {unit: [0, 0, 0, 0] for unit in units}
    for source in set(lines) | set(branches):
        parts = source.split("/")
        if len(parts) != 3 or parts[0] != "rtl" or not source.endswith(".v") or source in whole:
            continue
        figures = totals.setdefault(parts[1], [0, 0, 0, 0])
        figures[0] += sum(1 for count in lines.get(source, {}).values() if count > 0)
        figures[1] += len(lines.get(source, {}))
        figures[2] += sum(1 for count in branches.get(source, {}).values() if count > 0)
        figures[3] += len(branches.get(source, {}))

    known = {}
    for unit, metric, figure, reason, where in read_tsv(KNOWN_MISSES, 4, problems):
        known[(unit, metric)] = (figure, reason)

    report = [f"# subset {subset}, {len(runs)} runs, not judged"] if subset else []
    report.append("unit\tmetric\thit\ttotal\tpercent\tstatus")
    print(f"{'unit':10} {'metric':7} {'hit':>6} {'total':>6} {'percent':>8}  status")
    for unit, (line_hit, line_total, branch_hit, branch_total) in sorted(totals.items()):
        for metric, hit, total in (("line", line_hit, line_total),
                                   ("branch", branch_hit, branch_total)):
            if total == 0:
                fail(problems, f"{unit} {metric} coverage not measured")
                continue
            percent = 100.0 * hit / total
            if subset:
                status = "not judged"
            elif percent >= TARGET:
                status = "pass" if (unit, metric) not in known else "pass (still listed as a known miss)"
            elif (unit, metric) in known:
                status = f"known miss (listed at {known[(unit, metric)][0]} %)"
            else:
                status = "FAIL"
                problems.append(f"{unit} {metric} coverage {percent:.1f} % below {TARGET:.0f} %")
            print(f"{unit:10} {metric:7} {hit:6} {total:6} {percent:7.1f}%  {status}")
            report.append(f"{unit}\t{metric}\t{hit}\t{total}\t{percent:.1f}\t{status}")

    # Cover points of the test plan
    counts = read_cover_points(merged)
    labels = plan_cover_points(problems)
    if subset and not counts:
        print("no cover point data, because the cover points are in the top-level testbench")
    for label in dict.fromkeys(labels) if subset and counts else []:
        print(f"cover {label}: {counts.get(label, 0)}, not judged")
        report.append(f"{label}\tcover\t{counts.get(label, 0)}\t\t\tnot judged")
    for label in [] if subset else labels:
        if label not in counts:
            print(f"cover {label}: no count")
            fail(problems, f"cover point {label} is not in {COVER_FILE}")
            report.append(f"{label}\tcover\t\t\t\tFAIL")
        elif counts[label] > 0:
            print(f"cover {label}: {counts[label]}")
            report.append(f"{label}\tcover\t{counts[label]}\t\t\tpass")
        elif ("cover", label) in known:
            print(f"cover {label}: 0, known miss")
            report.append(f"{label}\tcover\t0\t\t\tknown miss")
        else:
            print(f"cover {label}: 0")
            fail(problems, f"cover point {label} never reached")
            report.append(f"{label}\tcover\t0\t\t\tFAIL")
    for label in sorted(set(counts) - set(labels)):
        print(f"cover {label}: {counts[label]}")
        fail(problems, f"cover point {label} of {COVER_FILE} is not in the test plan")
    for (unit, label) in sorted(known):
        if unit == "cover" and label not in labels:
            fail(problems, f"known miss {label} is not a cover point of the test plan")

    (out / "summary.tsv").write_text("\n".join(report) + "\n")
    scope = f"subset {subset}, not judged against the targets" if subset else "whole list"
    print(f"coverage of the {scope}: {len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
