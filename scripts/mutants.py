#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/table.tsv, or run them on copies of rtl/."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/table.tsv"
OUT = ROOT / "build/mutants"
HEADER = (
    "# Deliberate test bugs, one line each. make mutants applies every row to its own\n"
    "# copy of rtl/ under build/mutants/<id>/, never to the product, and runs the named test.\n"
    "id\tfile\tline\told\tnew\ttest\tstatus\n"
)
# The unit test that must catch a mutant of each unit
UNIT_TEST = {
    "cd_axs": "cd_axs.loopback", "cd_axm": "cd_axs.loopback", "cd_stm": "cd_axs.loopback",
    "cd_pck": "cd_pck.all", "cd_crd": "cd_pck.all", "cd_upk": "cd_upk.random",
    "cd_rtx": "cd_rtx.loop_errors", "cd_lan": "cd_lan.dead", "cd_trn": "cd_lan.dead",
    "cd_sbd": "cd_sbd.random", "cd_pwr": "cd_pwr.random", "cd_reg": "cd_reg.regs",
    "cd_fec": "cd_fec.random",
}
# Files with a closer unit case than their unit's own
FILE_TEST = {
    "rtl/cd_rtx/cd_rtx_crc.v": "cd_rtx.crc",
    "rtl/cd_axs/cd_axs_idlist.v": "cd_axs.idlist",
    "rtl/cd_axm/cd_axm_xmon.v": "cd_axs.xmon",
    "rtl/cd_trn/cd_trn_wch.v": "cd_lan.width",
}
# A whole-module proof takes about 90 s alone and over 300 s beside three unit
# builds, so the budget leaves room for a loaded machine
PROOF_TIMEOUT = 900
CONTROL = re.compile(r"\b(if|case)\b|state|valid|ready")


# Fault operators, tried in this order from a rotating start
def invert_condition(text):
    return re.sub(r"\bif \((.*)\)", r"if (!(\1))", text, count=1)


def swap_equality(text):
    match = re.search(r"==|!=", text)
    if not match:
        return text
    swapped = "!=" if match.group() == "==" else "=="
    return text[:match.start()] + swapped + text[match.end():]


def off_by_one(text):
    return re.sub(r"(?<![\w'\[:])(\d+)(?![\w'\]:])", lambda m: str(int(m.group(1)) + 1), text, count=1)


def swap_logic(text):
    match = re.search(r"&&|\|\|", text)
    if not match:
        return text
    swapped = "||" if match.group() == "&&" else "&&"
    return text[:match.start()] + swapped + text[match.end():]


def drop_term(text):
    return re.sub(r"\s*(&&|\|\||&|\|)\s*[~!]?[\w.]+(\[[^\]]*\])?(?=\s*[);])", "", text, count=1)


ASSIGNMENT = re.compile(r"(<=|\bassign\s+[\w\[\]:]+\s*=)\s*([^;]+);")


def stuck_at(text, value, same):
    match = ASSIGNMENT.search(text)
    if not match or re.fullmatch(same, match.group(2).strip()):
        return text
    return text[:match.start()] + f"{match.group(1)} {value};" + text[match.end():]


def stuck_at_zero(text):
    return stuck_at(text, "0", r"(\d*'[bdh])?0+|\{.*\{1'b0\}\}")


def stuck_at_one(text):
    return stuck_at(text, "~0", r"1'b1|1|~0|\{.*\{1'b1\}\}")


OPERATORS = [invert_condition, swap_equality, off_by_one, swap_logic, drop_term, stuck_at_zero,
             stuck_at_one]


def candidate_lines(path):
    """Yield (line number, text, in control logic) for lines an operator can change."""
    depth = 0
    in_always = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = text.split("//", 1)[0]
        if re.match(r"\s*always\b", code):
            in_always, depth = True, 0
        if in_always:
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        if code.strip() and any(op(code) != code for op in OPERATORS):
            yield number, text, in_always and bool(CONTROL.search(code))
        if in_always and depth <= 0 and not re.match(r"\s*always\b", code):
            in_always = False


def shuffle(items, count):
    if not items or count <= 0:
        return []
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:count] if result.stdout else []


def read_table():
    if not TABLE.is_file():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    return [dict(zip(lines[0].split("\t"), line.split("\t"))) for line in lines[1:]]


def parse_spans(text):
    """Line spans "A-B,C-D" as (first, last) pairs, or None for the whole file."""
    if not text:
        return None
    spans = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        spans.append((int(first), int(last or first)))
    return spans


def draw(count, patterns, spans=None):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    control, other = [], []
    paths = sorted({path for pattern in patterns for path in ROOT.glob(pattern)})
    if not paths:
        sys.exit(f"no RTL file matches {' '.join(patterns)}")
    for path in paths:
        relative = path.relative_to(ROOT).as_posix()
        for number, _, is_control in candidate_lines(path):
            if spans and not any(first <= number <= last for first, last in spans):
                continue
            if (relative, str(number)) not in taken:
                (control if is_control else other).append(f"{relative}:{number}")
    picks = shuffle(control, count // 2) + shuffle(other, count - count // 2)
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("a") as table:
        if not rows:
            table.write(HEADER)
        # Rows leave the table when their line is gone, so new ids follow the
        # highest one in the table rather than the row count.
        first = max((int(row["id"][1:]) for row in rows), default=0) + 1
        for index, pick in enumerate(picks, first):
            relative, number = pick.rsplit(":", 1)
            old = (ROOT / relative).read_text().splitlines()[int(number) - 1]
            for step in range(len(OPERATORS)):
                new = OPERATORS[(index + step) % len(OPERATORS)](old)
                if new != old:
                    break
            unit = relative.split("/")[1]
            test = FILE_TEST.get(relative, UNIT_TEST.get(unit, "-"))
            table.write(f"m{index:02d}\t{relative}\t{number}\t{old.strip()}\t{new.strip()}\t"
                        f"{test}\tnew\n")
    print(f"added {len(picks)} rows to {TABLE}")


def apply_row(row, work):
    """Copy the tree to work and apply one row. Returns None, or why it could not be applied."""
    shutil.rmtree(work, ignore_errors=True)
    for folder in ("rtl", "dv", "scripts"):
        shutil.copytree(ROOT / folder, work / folder)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # The line may have moved since the draw: take the nearest line with the same
        # text, and count the row as gone when there is none or two are equally near
        matches = sorted((abs(i + 1 - number), i + 1) for i, line in enumerate(lines)
                         if line.strip() == row["old"])
        if not matches or (len(matches) > 1 and matches[0][0] == matches[1][0]):
            return "line-gone"
        number = matches[0][1]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return None


def run_one(row):
    """Apply one row to a copy and run its test. A kill is a failing test, nothing else."""
    work = OUT / row["id"]
    problem = apply_row(row, work)
    if problem:
        return problem
    if row["test"] in ("", "-"):
        return "no-test"
    env = dict(os.environ, CD_ROOT=str(work))
    # Seeds run one at a time and stop at the first failure, which is all a kill needs
    subprocess.run([sys.executable, str(work / "scripts/run_tests.py"), "--test", row["test"],
                    "--out", str(work / "test"), "--jobs", "1", "--stop-on-fail", "--list-order"],
                   env=env, check=False, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    results = work / "test/results.tsv"
    lines = results.read_text().splitlines() if results.is_file() else []
    categories = {line.split("\t")[3] for line in lines}
    for category in ("fail", "build", "crash", "timeout"):
        if category in categories:
            return "killed" if category == "fail" else category
    return "survived" if categories == {"pass"} else "no-result"


def prove_one(row):
    """Run the committed proof of a row marked equivalent, dv/mutants/proofs/<id>.ys,
    with {gold} standing for the product tree and {gate} for the mutated copy."""
    work = OUT / row["id"]
    problem = apply_row(row, work)
    if problem:
        return problem
    proof = ROOT / f"dv/mutants/proofs/{row['id']}.ys"
    if not proof.is_file():
        return "no-proof"
    script = proof.read_text().replace("{gold}", str(ROOT)).replace("{gate}", str(work))
    (work / "proof.ys").write_text(script)
    try:
        result = subprocess.run(["yosys", "-q", "-l", str(work / "proof.log"), str(work / "proof.ys")],
                                stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                                timeout=PROOF_TIMEOUT, check=False)
    except FileNotFoundError:
        return "no-yosys"
    except subprocess.TimeoutExpired:
        return "proof-timeout"
    return "proved" if result.returncode == 0 else "not-proved"


def keep_logs(work):
    """Delete a row's copy and builds as soon as it has its verdict, and keep its logs.
    A full run left about 13 GB of copies behind otherwise."""
    if not work.is_dir():
        return
    kept = work.with_name(work.name + ".logs")
    shutil.rmtree(kept, ignore_errors=True)
    kept.mkdir()
    for log in work.rglob("*.log"):
        if log.is_file():
            name = log.relative_to(work).as_posix().replace("/", "__")
            shutil.move(str(log), str(kept / name))
    shutil.rmtree(work, ignore_errors=True)
    kept.rename(work)


def run(ids, out):
    global OUT
    OUT = Path(out).resolve()
    rows = [row for row in read_table() if not ids or row["id"] in ids]
    if not rows:
        sys.exit("no mutants to run (dv/mutants/table.tsv is empty or missing)")
    # Waived rows (two at most) carry their reason in the status and are not run.
    # Rows marked equivalent are proved again on every run, so a stale proof fails.
    waived = [row for row in rows if row["status"].startswith("waived")]
    if len(waived) > 2:
        print(f"{len(waived)} rows waived, at most 2 are allowed")
        return 1
    for row in waived:
        print(f"{row['id']} {row['file']}:{row['line']} {row['status']}", flush=True)
    rows = [row for row in rows if row not in waived]
    OUT.mkdir(parents=True, exist_ok=True)
    summary = []
    # Two rows at least, so that one row's simulation overlaps the next one's build
    workers = max(2, len(os.sched_getaffinity(0)) // 2)

    # Proofs first, as they take minutes on one core where a mutant's build and run
    # take seconds, so none is left running alone at the end. Then one row of each
    # unit bench, so that each bench is compiled once into the empty ccache and the
    # later rows of that bench take every unchanged file from it.
    benches = {}
    leaders = set()

    def rank(row):
        if row["status"].startswith("equivalent"):
            return 0
        bench = row["test"].partition(".")[0]
        if bench in benches:
            return 2
        benches[bench] = threading.Event()
        leaders.add(row["id"])
        return 1

    first = sorted(rows, key=rank)

    # A later row of a bench waits until the bench's first row is done, or both
    # would compile the whole bench. The first rows are all taken before any later
    # one, so the wait always ends.
    def settle(row):
        bench = benches.get(row["test"].partition(".")[0])
        try:
            if row["status"].startswith("equivalent"):
                return prove_one(row)
            if bench is not None and row["id"] not in leaders:
                bench.wait()
            return run_one(row)
        finally:
            keep_logs(OUT / row["id"])
            if bench is not None and row["id"] in leaders:
                bench.set()

    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        settled = dict(zip((row["id"] for row in first), pool.map(settle, first)))
    outcomes = [settled[row["id"]] for row in rows]
    for row, outcome in zip(rows, outcomes):
        summary.append(f"{row['id']}\t{row['test']}\t{outcome}\n")
        where = "" if outcome in ("killed", "proved") else f" (logs in {OUT / row['id']})"
        print(f"{row['id']} {row['file']}:{row['line']} {row['test']} {outcome}{where}", flush=True)
    (OUT / "results.tsv").write_text("".join(summary))
    killed = sum(1 for line in summary if line.endswith("\tkilled\n"))
    proved = sum(1 for line in summary if line.endswith("\tproved\n"))
    print(f"{killed} killed, {proved} proved equivalent, {len(waived)} waived, "
          f"{len(summary) - killed - proved} neither")
    return 0 if killed + proved == len(summary) else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw", help="add rows drawn with shuf")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--files", action="append", default=[],
                             help="glob of the RTL files to draw from, relative to the tree; "
                                  "may repeat (default rtl/cd_*/**/*.v)")
    draw_parser.add_argument("--lines", default="",
                             help="line spans to draw from, such as 465-494 or 141-175,201-232, "
                                  "to aim a draw at one sub-block of a file")
    run_parser = sub.add_parser("run", help="run rows on copies of rtl/")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("--out", default=str(OUT), help="folder of the copies and logs")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.files or ["rtl/cd_*/**/*.v"], parse_spans(args.lines))
        return 0
    return run(args.ids, args.out)


if __name__ == "__main__":
    sys.exit(main())
