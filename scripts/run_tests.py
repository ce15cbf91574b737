#!/usr/bin/env python3
"""Build and run the tests in dv/tests/list.txt and count the results."""

import argparse
import itertools
import os
import re
import subprocess
import sys
import threading
import time
import traceback
from collections import defaultdict
from functools import partial
from pathlib import Path
from queue import PriorityQueue

ROOT = Path(__file__).resolve().parent.parent
ROOT = Path(os.environ.get("CD_ROOT", ROOT)).resolve()
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-O2",
    "--x-assign", "unique", "--x-initial", "unique",
    "--timescale", "1ns/1ps",
]
RUN_FLAGS = ["+verilator+rand+reset+2"]
# Line, branch and cover-point counts; the control file keeps the testbench and checkers out
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", str(ROOT / "dv/coverage/coverage.vlt")]
TOP_JOBS = 4
# Seconds a row is expected to take when neither an earlier results.tsv nor the
# committed table gives its time or that of its test
SECONDS_TABLE = ROOT / "dv/tests/seconds.tsv"
STATIC_SECONDS = {"top": 300, "unit": 40}
BAD_LINE = re.compile(r"ERROR|TEST FAILED|^%Error|^%Fatal")
PASS_LINE = re.compile(r"^TEST PASSED\b")


def read_list(path):
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 5 or fields[0] not in ("unit", "top") or fields[-1] not in ("pass", "known-fail"):
            sys.exit(f"{path}:{number}: expected 'kind name seed plusargs expect'")
        plusargs = [arg for arg in fields[3:-1] if arg != "-"]
        tests.append({"kind": fields[0], "name": fields[1], "seed": int(fields[2]),
                      "plusargs": plusargs, "expect": fields[-1]})
    return tests


def binary_for(test):
    """Return (build name, file list, top module, +TEST value) for a test."""
    if test["kind"] == "top":
        return "top", ROOT / "dv/tb/tb.f", "tb_top", test["name"]
    unit, _, case = test["name"].partition(".")
    return f"unit_{unit}", ROOT / f"dv/unit/{unit}/{unit}_tb.f", f"tb_{unit}", case or unit


def build(name, flist, top, out, coverage, prefix=()):
    mdir = out / name
    mdir.mkdir(parents=True, exist_ok=True)
    log = mdir / "build.log"
    if not flist.is_file():
        log.write_text(f"missing file list {flist}\n")
        return None
    # Verilator writes the source paths into the C++ (assertion messages, `__FILE__),
    # so a file list inside the tree is named relative to it. The C++ of every mutant
    # copy is then the same but for the changed module, and ccache reuses the rest.
    try:
        flist_name = flist.resolve().relative_to(ROOT).as_posix()
    except ValueError:
        flist_name = str(flist)
    cmd = [*prefix, "verilator", *VERILATOR_FLAGS, *(COVERAGE_FLAGS if coverage else []),
           "--top-module", top, "-F", flist_name, "--Mdir", str(mdir), "-o", top]
    # One -j per build, so the top build can compile its many files on every core.
    # A unit build keeps Verilator's files apart rather than in one group per job,
    # so a mutant's build takes every file its change leaves the same from ccache.
    # gcc compiles the unit benches at -O1 rather than Verilator's -Os, which takes
    # about a fifth less CPU for the same behaviour and runs as fast or faster.
    if name != "top":
        cmd += ["-j", "2", "--output-groups", "0", "-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1"]
    else:
        # Each test runs in a fork of its own, so its code is a function of its
        # own that output splitting can place in a file of its own. Without
        # grouping the files stay apart, and the testbench's files alone are
        # compiled at -O0 (without the precompiled header, whose flags must match),
        # because gcc takes long to optimise coroutines; the design keeps -O1.
        # The few testbench files that hold the code run on every clock (the
        # monitors and models, no test coroutine) go back to -O1, as they are
        # hot and take gcc seconds.
        (mdir / "tb_opt.mk").write_text(
            "OPT_FAST = -O1\nOPT_GLOBAL = -O1\n"
            f"V{top}_{top}__%.o: OPT_FAST = -O0\n"
            f"V{top}_{top}__%.o: VK_PCH_I_FAST =\n"
            "TB_CYCLE := $(patsubst %.cpp,%.o,$(shell grep -l -E "
            f"'^void V{top}_{top}___(nba|act|ico)_' V{top}_{top}__[0-9]*.cpp))\n"
            "ifneq ($(TB_CYCLE),)\n$(TB_CYCLE): OPT_FAST = -O1\nendif\n")
        # At most four compilers. Verilator stays resident at about 2.2 GB while
        # it runs make, and the seven largest testbench files take 1.0 to 1.6 GB
        # each at -O0, so eight of them at once could pass 8 GB and four cannot.
        jobs = min(TOP_JOBS, max(2, len(os.sched_getaffinity(0))))
        cmd += ["-LDFLAGS", "-lz", "-MAKEFLAGS", "-f tb_opt.mk", "--output-groups", "0",
                "-j", str(jobs)]
    start = time.monotonic()
    with log.open("w") as handle:
        handle.write(" ".join(cmd) + "\n")
        handle.flush()
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    binary = mdir / top
    ok = result.returncode == 0 and binary.is_file()
    print(f"built {name} in {time.monotonic() - start:.0f} s" if ok else
          f"build of {name} failed after {time.monotonic() - start:.0f} s, see {log}", flush=True)
    return binary if ok else None


def run(test, binary, case, out, timeout, build_log, coverage, stop=None):
    """Run one row and return (reason or None, log, seconds). With a stop event, a
    failed run sets it and later runs are skipped."""
    if stop is not None and stop.is_set() and binary is not None:
        return ("skipped", "not run, an earlier run failed"), None, 0.0
    start = time.monotonic()
    reason, log = run_once(test, binary, case, out, timeout, build_log, coverage)
    if stop is not None and reason and reason[0] == "fail":
        stop.set()
    return reason, log, time.monotonic() - start


def previous_seconds(path):
    """Run times of an earlier results.tsv or of the committed table, by name and
    seed in list order. The time is the last field of a line."""
    seconds = defaultdict(list)
    if not path.is_file():
        return seconds
    for line in path.read_text().splitlines():
        fields = line.split("\t")
        if len(fields) >= 3 and not line.startswith("#"):
            try:
                seconds[(fields[0], fields[1])].append(float(fields[-1]))
            except ValueError:
                pass
    return seconds


def estimate_seconds(tests, path):
    """Expected seconds of each row: its time in the earlier results, else in
    dv/tests/seconds.tsv, else the mean of its test's other seeds there, else
    the fixed estimate of its kind."""
    earlier = previous_seconds(path)
    committed = previous_seconds(SECONDS_TABLE)
    by_name = defaultdict(list)
    for (name, _), times in committed.items():
        by_name[name].extend(time for time in times if time > 0)
    seen = defaultdict(int)
    estimates = []
    for test in tests:
        key = (test["name"], str(test["seed"]))
        index = seen[key]
        seen[key] += 1
        for times in (earlier.get(key, []), committed.get(key, [])):
            if index < len(times) and times[index] > 0:
                estimates.append(times[index])
                break
        else:
            others = by_name.get(test["name"])
            estimates.append(sum(others) / len(others) if others else STATIC_SECONDS[test["kind"]])
    return estimates


def run_once(test, binary, case, out, timeout, build_log, coverage):
    # Rows may share a test and a seed and differ in plusargs, so those go in the name
    extra = "".join("_" + re.sub(r"[^A-Za-z0-9_.=-]", "", arg.lstrip("+")) for arg in test["plusargs"])
    tag = f"{test['name']}_s{test['seed']}{extra}"
    log = out / f"{tag}.log"
    if binary is None:
        return ("build", f"no binary, see {build_log}"), log
    cmd = [str(binary), f"+TEST={case}", f"+SEED={test['seed']}",
           f"+verilator+seed+{test['seed']}", *RUN_FLAGS, *test["plusargs"]]
    if coverage:
        cmd.append(f"+verilator+coverage+file+{out / 'coverage' / (tag + '.dat')}")
    try:
        with log.open("w") as handle:
            handle.write(" ".join(cmd) + "\n")
            handle.flush()
            result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
    except subprocess.TimeoutExpired:
        return ("timeout", f"time-out after {timeout} s"), log
    lines = log.read_text(errors="replace").splitlines()[1:]
    if result.returncode < 0:
        return ("crash", f"killed by signal {-result.returncode}"), log
    if result.returncode != 0:
        return ("fail", f"exit code {result.returncode}"), log
    if any(BAD_LINE.search(line) for line in lines):
        return ("fail", "error in log"), log
    if not any(PASS_LINE.match(line) for line in lines):
        return ("fail", "no TEST PASSED line"), log
    return None, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    default_list = str(ROOT / "dv/tests/list.txt")
    parser.add_argument("--list", default=default_list)
    parser.add_argument("--test", default="")
    parser.add_argument("--seed", default="")
    parser.add_argument("--plusarg", action="append", default=[])
    parser.add_argument("--out", default=str(ROOT / "build/test"))
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--stop-on-fail", action="store_true",
                        help="skip the runs not yet started once one has failed")
    parser.add_argument("--list-order", action="store_true",
                        help="start the rows in list order rather than longest first")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and branch coverage, one data file per run")
    args = parser.parse_args()

    tests = read_list(Path(args.list))
    if args.test:
        chosen = [t for t in tests if t["name"] == args.test]
        if not chosen:
            kind = "unit" if "." in args.test else "top"
            chosen = [{"kind": kind, "name": args.test, "seed": 1, "plusargs": [], "expect": "pass"}]
        if args.seed:
            chosen = [dict(chosen[0], seed=int(args.seed))]
        tests = chosen
    for test in tests:
        test["plusargs"] = test["plusargs"] + args.plusarg

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    if args.coverage:
        # Every coverage run starts its data afresh, so a merge sees this run only
        (out / "coverage").mkdir(exist_ok=True)
        for stale in (out / "coverage").glob("*.dat"):
            stale.unlink()

    # Longest rows first, so the last cores are not left waiting on one long row
    estimates = estimate_seconds(tests, out / "results.tsv")
    if args.list_order:
        estimates = [0.0] * len(tests)
    order = sorted(range(len(tests)), key=lambda index: -estimates[index])

    # Builds and rows share one queue of args.jobs workers. Builds go first, the one
    # of the longest rows (the top testbench) ahead, and a row is queued as soon as
    # its own binary is built. Unit benches build and run beside the top build,
    # which leaves a core idle for minutes while Verilator runs alone.
    rows = defaultdict(list)
    for index in order:
        rows[binary_for(tests[index])[0]].append(index)
    queue = PriorityQueue()
    sequence = itertools.count()
    lock = threading.Lock()
    counts = {"passed": 0, "failed": 0}
    results = [None] * len(tests)
    stop = threading.Event() if args.stop_on_fail else None

    def build_task(name):
        _, flist, top, _ = binary_for(tests[rows[name][0]])
        binary = build(name, flist, top, out / "sim", args.coverage)
        for index in rows[name]:
            queue.put((1, -estimates[index], next(sequence), partial(row_task, index, binary)))

    def row_task(index, binary):
        test = tests[index]
        name, _, _, case = binary_for(test)
        reason, log, seconds = run(test, binary, case, out, args.timeout,
                                   out / "sim" / name / "build.log", args.coverage, stop)
        label = f"{test['name']} seed {test['seed']}"
        with lock:
            if reason and reason[0] == "skipped":
                status = "SKIP"
            elif reason is None:
                status = "fixed" if test["expect"] == "known-fail" else "PASS"
                counts["passed"] += 1
            elif test["expect"] == "known-fail":
                status = "known-fail"
            else:
                status = "FAIL"
                counts["failed"] += 1
            detail = f" ({reason[1]})" if reason and reason[0] in ("build", "skipped") else ""
            detail = detail or (f" ({reason[1]}, {log})" if reason else "")
            print(f"{status} {label} {seconds:.1f} s{detail}", flush=True)
            category = reason[0] if reason else "pass"
            results[index] = f"{test['name']}\t{test['seed']}\t{status}\t{category}\t{seconds:.1f}\n"

    def worker():
        while True:
            *_, task = queue.get()
            if task is None:
                return
            try:
                task()
            except Exception:
                # A row left without a result counts as failed below
                traceback.print_exc()
            finally:
                queue.task_done()

    for name in rows:
        print(f"build {name}", flush=True)
        queue.put((0, 0, next(sequence), partial(build_task, name)))
    workers = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in workers:
        thread.start()
    queue.join()
    for _ in workers:
        queue.put((2, 0, next(sequence), None))
    for thread in workers:
        thread.join()

    for index, result in enumerate(results):
        if result is None:
            test = tests[index]
            print(f"FAIL {test['name']} seed {test['seed']} (no result, see the traceback above)")
            counts["failed"] += 1
            results[index] = f"{test['name']}\t{test['seed']}\tFAIL\terror\t0.0\n"
    (out / "results.tsv").write_text("".join(results))

    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
