#!/usr/bin/env python3
"""Run top-level tests with synthesized netlists in place of the RTL, in Verilator."""
import argparse
import fcntl
import functools
import gzip
import os
import re
import resource
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(REPO / "scripts"))
import run_tests  # noqa: E402

LIBRARIES = (
    "asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib",
)

MACRO = re.compile(r"^\s*(fake\w+)\s+\S+\s*\(", re.M)
CELL = re.compile(r"^\s*(\w+_ASAP7_75t_\w+)\s+\S+\s*\(", re.M)
BRACE = re.compile(r"[{}]")

# Smallest first, so a broken flow shows up in minutes
UNITS = ("cd_pwr", "cd_sbd", "cd_crd", "cd_trn", "cd_reg", "cd_axm", "cd_fec", "cd_pck",
         "cd_rtx", "cd_stm", "cd_axs", "cd_lan", "cd_upk")
TESTS = ("bringup_x16", "axi_basic")

# With FEC off these units leave their FEC logic idle, so a group holding one of
# them also runs axi_basic with +FEC by default
FEC_UNITS = ("cd_fec", "cd_rtx", "cd_pck", "cd_upk", "cd_lan", "cd_trn", "cd_reg")
FEC_TESTS = ("axi_basic:1:+FEC",)


def fail(message):
    print(f"FAIL gate_top: {message}", flush=True)
    sys.exit(1)


def groups(text, keyword):
    """Yield (name, body) of every `keyword (name) { ... }` group in text."""
    for match in re.finditer(r"\b%s\s*\(\s*\"?([^)\"]*)\"?\s*\)\s*\{" % keyword, text):
        depth = 1
        for brace in BRACE.finditer(text, match.end()):
            depth += 1 if brace.group(0) == "{" else -1
            if depth == 0:
                yield match.group(1), text[match.end():brace.start()]
                break


def liberty_expression(text):
    text = text.replace("!", "~").replace("*", "&").replace("+", "|")
    return re.sub(r"\s+", " ", text).strip()


def statetable_module(name, body):
    """Turn a cell that has a one-node statetable into a latch and its output function.

    Yosys skips such cells (the ICGs), so each row of the table is read here.
    A row with next state L or H makes the node transparent for its inputs and
    a row with N holds it.
    """
    match = re.search(r'statetable\s*\(\s*"([^"]*)"\s*,\s*"(\w+)"\s*\)\s*\{\s*\\?\s*table\s*:\s*"([^"]*)"',
                      body, re.S)
    if not match:
        fail(f"{name} has neither a function nor a statetable")
    inputs = match.group(1).split()
    node = match.group(2)
    open_terms, high_terms = [], []
    for row in match.group(3).replace("\\", "").split(","):
        fields = [field.split() for field in row.split(":")]
        if len(fields) != 3 or len(fields[0]) != len(inputs) or fields[1] != ["-"]:
            fail(f"{name}: statetable row '{row.strip()}' not understood")
        literals = []
        for pin, level in zip(inputs, fields[0]):
            if level == "H":
                literals.append(pin)
            elif level == "L":
                literals.append(f"~{pin}")
            elif level != "-":
                fail(f"{name}: statetable level {level} not understood")
        term = "(" + " & ".join(literals or ["1'b1"]) + ")"
        state = fields[2][0] if len(fields[2]) == 1 else ""
        if state in ("L", "H"):
            open_terms.append(term)
            if state == "H":
                high_terms.append(term)
        elif state != "N":
            fail(f"{name}: statetable next state {fields[2]} not understood")

    outputs = []
    for pin, pin_body in groups(body, "pin"):
        direction = re.search(r"direction\s*:\s*(\w+)", pin_body)
        function = re.search(r'\b(?:state_)?function\s*:\s*"([^"]*)"', pin_body)
        if direction and direction.group(1) == "output":
            if not function:
                fail(f"{name}: output {pin} has no function")
            outputs.append((pin, liberty_expression(function.group(1))))
    if not outputs:
        fail(f"{name}: no outputs")

    ports = inputs + [pin for pin, _ in outputs]
    lines = [f"module {name} ({', '.join(ports)});"]
    lines += [f"  input {pin};" for pin in inputs]
    lines += [f"  output {pin};" for pin, _ in outputs]
    lines.append(f"  reg {node};")
    lines.append("  always @(*) begin")
    lines.append(f"    if ({' | '.join(open_terms)}) {node} = {' | '.join(high_terms) or chr(48)};")
    lines.append("  end")
    lines += [f"  assign {pin} = {function};" for pin, function in outputs]
    lines.append("endmodule\n")
    return "\n".join(lines)


def liberty_cells(work, lib_dir):
    """Copy the liberty files out of the PDK and read every cell's pins and functions."""
    cells = work / "cells"
    cells.mkdir(parents=True, exist_ok=True)
    paths = []
    library = {}
    for name in LIBRARIES:
        source = lib_dir / name
        if not source.is_file():
            fail(f"missing liberty file {source}")
        opener = gzip.open if name.endswith(".gz") else open
        with opener(source, "rt") as handle:
            text = handle.read()
        target = cells / name.removesuffix(".gz")
        target.write_text(text)
        paths.append(target)
        for cell, body in groups(text, "cell"):
            pins = {}
            for pin, pin_body in groups(body, "pin"):
                direction = re.search(r"direction\s*:\s*(\w+)", pin_body)
                function = re.search(r'\bfunction\s*:\s*"([^"]*)"', pin_body)
                pins[pin] = (direction.group(1) if direction else "",
                             function.group(1) if function else None)
            stateful = re.search(r"\b(ff|latch|statetable)\s*\(", body)
            library[cell] = (pins, stateful.group(1) if stateful else None, body)
    return paths, library


def sequential_cells(work, libraries, library, used):
    """Flops from Yosys' reading of the liberty files, cells with a statetable from the table."""
    (work / "cells").mkdir(parents=True, exist_ok=True)
    output = work / "cells" / "sequential_cells.v"
    yosys_cells = work / "cells" / "liberty_cells.v"
    script = "".join(f"read_liberty -ignore_miss_func {path}\n" for path in libraries)
    script += f"write_verilog -noattr {yosys_cells}\n"
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0 or not yosys_cells.is_file():
        fail(f"Yosys could not read the liberty files: {result.stdout[-2000:]}{result.stderr[-2000:]}")
    text = yosys_cells.read_text()
    modules = {match.group(1): match.group(0) for match in
               re.finditer(r"^module\s+(\w+)\s*\(.*?^endmodule\n", text, re.M | re.S)}
    parts = ["// Written by scripts/gate_top.py from the ASAP7 liberty files\n"]
    for cell in sorted(used):
        if cell not in library:
            fail(f"cell {cell} is in no liberty file")
        pins, state, body = library[cell]
        if state is None:
            continue
        if state == "statetable":
            parts.append(statetable_module(cell, body))
        elif cell in modules:
            parts.append(modules[cell])
        else:
            fail(f"Yosys made no model of {cell}")
    output.write_text("\n".join(parts))
    return output


def edge_of(cell, expression, nets):
    """posedge or negedge of a pin for an ff attribute that is a pin or its inverse."""
    match = re.fullmatch(r"\s*(!?)\s*(\w+)\s*", expression)
    if not match or match.group(2) not in nets:
        fail(f"{cell}: ff attribute '{expression}' not understood")
    return ("negedge" if match.group(1) else "posedge") + f" ({nets[match.group(2)]})"


@functools.lru_cache(maxsize=None)
def ff_group(cell, body):
    found = list(groups(body, "ff"))
    if len(found) != 1:
        fail(f"{cell}: expected one ff group")
    variables, ff_body = found[0]
    state, inverse = [variable.strip() for variable in variables.split(",")]
    return state, inverse, dict(re.findall(r"(\w+)\s*:\s*\"?([^\";]*)\"?\s*;", ff_body))


def flop_lines(cell, name, body, pins, nets, expression_of):
    """An always block for a cell with one ff group, from its clock, next state, clear and preset."""
    state, inverse, attribute = ff_group(cell, body)
    if "clocked_on" not in attribute or "next_state" not in attribute:
        fail(f"{cell}: ff group without clocked_on or next_state")
    register = "\\" + name.lstrip("\\") + ".state "
    events = [edge_of(cell, attribute["clocked_on"], nets)]
    branches = []
    clear = attribute.get("clear")
    preset = attribute.get("preset")
    if clear and preset:
        both = {"L": "1'b0", "H": "1'b1"}.get(attribute.get("clear_preset_var1", ""))
        if both is None:
            fail(f"{cell}: clear_preset_var1 not understood")
        branches.append((f"({expression_of(clear)}) & ({expression_of(preset)})", both))
    if clear:
        events.append(edge_of(cell, clear, nets))
        branches.append((expression_of(clear), "1'b0"))
    if preset:
        events.append(edge_of(cell, preset, nets))
        branches.append((expression_of(preset), "1'b1"))
    lines = [f"  reg {register};\n", f"  always @({' or '.join(events)})\n"]
    keyword = "if"
    for condition, value in branches:
        lines.append(f"    {keyword} ({condition}) {register} <= {value};\n")
        keyword = "else if"
    lines.append(f"    {'else ' if branches else ''}{register} <= {expression_of(attribute['next_state'])};\n")
    for pin, (direction, function) in pins.items():
        if direction == "output" and nets.get(pin):
            if function is None:
                fail(f"{cell} output {pin} has no function")
            value = re.sub(r"\w+", lambda token: {state: f"({register})", inverse: f"(~{register})"}
                           .get(token.group(0), token.group(0)), liberty_expression(function))
            if re.search(r"[A-Za-z_]\w*", re.sub(r"\\\S+ ", "", value)):
                fail(f"{cell} output {pin} function '{function}' not understood")
            lines.append(f"  assign {nets[pin]} = {value};\n")
    return lines


INSTANCE = re.compile(r"^[ \t]*(\w+_ASAP7_75t_\w+)[ \t]+(\S+)[ \t]*\((.*?)\);[ \t]*\n", re.M | re.S)
PIN = re.compile(r"\.(\w+)\(\s*([^()]*?)\s*\)")
ATTRIBUTE = re.compile(r"^[ \t]*\(\*.*?\*\)[ \t]*\n", re.M)


def inline_cells(netlist, output, library):
    """Write every combinational cell of the netlist as an assign of its liberty function.

    The flops stay instances of their cell. An assign per cell keeps Verilator
    to about one variable per net of the netlist.
    """
    counts = {"assign": 0, "flop": 0, "instance": 0}

    def replace(match):
        cell, name, connections = match.groups()
        if cell not in library:
            fail(f"cell {cell} ({name}) is in no liberty file")
        pins, state, body = library[cell]
        if state not in (None, "ff"):
            counts["instance"] += 1
            return match.group(0)
        nets = {}
        for pin, net in PIN.findall(connections):
            nets[pin] = net + " " if net.startswith("\\") else net
        if PIN.sub("", connections).replace(",", "").strip():
            fail(f"connections of {name} not understood")

        def expression_of(function):
            if re.search(r"[^\w\s!*+()]", function):
                fail(f"{cell}: function '{function}' not understood")

            def net_of(token):
                if token.group(0) not in nets or not nets[token.group(0)]:
                    fail(f"input {token.group(0)} of {name} is not connected")
                return f"({nets[token.group(0)]})"

            return re.sub(r"[A-Za-z_]\w*", net_of, liberty_expression(function))

        if state == "ff":
            counts["flop"] += 1
            return "".join(flop_lines(cell, name, body, pins, nets, expression_of))
        lines = []
        for pin, (direction, function) in pins.items():
            if direction != "output" or not nets.get(pin):
                continue
            if function is None:
                fail(f"{cell} output {pin} has no function")
            lines.append(f"  assign {nets[pin]} = {expression_of(function)};\n")
        counts["assign"] += 1
        return "".join(lines)

    text = ATTRIBUTE.sub("", netlist.read_text())
    output.write_text(INSTANCE.sub(replace, text))
    print(f"netlist: {counts['assign']} cells written as assigns, {counts['flop']} as always blocks, "
          f"{counts['instance']} kept as instances",
          flush=True)
    return output


def testbench_list(work, units, design_files):
    """dv/tb/tb.f with the netlists in place of the RTL and without their bound checkers.

    The checkers read RTL internals, which a netlist does not keep. For a
    group of units only their own lists and checkers go, and the rest of
    cd_top stays RTL.
    """
    source = REPO / "dv" / "tb" / "tb.f"
    top_list = REPO / "rtl" / "top" / "cd_top.f"
    whole = units == ["cd_top"]
    unit_lists = {f"-F ../{unit}/{unit}.f": unit for unit in units}
    checkers = tuple(f"/{unit}_chk.sv" for unit in units)
    lines = []
    missing = set(units)

    def add(entry, folder):
        if entry.startswith("+incdir+"):
            lines.append("+incdir+" + str((folder / entry[len("+incdir+"):]).resolve()))
        elif entry.startswith("-F "):
            lines.append("-F " + str((folder / entry[3:].strip()).resolve()))
        else:
            lines.append(str((folder / entry).resolve()))

    for line in source.read_text().splitlines():
        entry = line.strip()
        if not entry:
            continue
        if entry == "-F ../../rtl/top/cd_top.f":
            if whole:
                lines += [str(path) for path in design_files]
                missing.clear()
                continue
            for top_line in top_list.read_text().splitlines():
                top_entry = top_line.split("//", 1)[0].strip()
                if top_entry in unit_lists:
                    missing.discard(unit_lists[top_entry])
                elif top_entry:
                    add(top_entry, top_list.parent)
            lines += [str(path) for path in design_files]
            continue
        if entry.endswith("_chk.sv") and (whole or entry.endswith(checkers)):
            continue
        add(entry, source.parent)
    if missing:
        fail(f"{source} or {top_list} no longer takes {', '.join(sorted(missing))} "
             "from its own file list")
    flist = work / "tb_gate_top.f"
    flist.write_text("\n".join(lines) + "\n")
    return flist


def netlist_of(unit, build):
    """The netlist of make synth, synthesized first if the RTL is newer.

    Only the RTL counts here. A change under syn does not change the logic,
    and the flow leaves a netlist it finds up to date with its old time.
    """
    netlist = build / "synth" / "results" / "asap7" / unit / "base" / "1_2_yosys.v"
    newest = max(path.stat().st_mtime for path in (REPO / "rtl").rglob("*") if path.is_file())
    if netlist.is_file() and netlist.stat().st_mtime >= newest:
        return netlist
    if unit == "cd_top":
        fail(f"no netlist {netlist} newer than the RTL, run make synth first")
    log = build / "synth" / f"{unit}.flow.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    print(f"synthesizing {unit} (log in {log})", flush=True)
    with log.open("w") as handle:
        result = subprocess.run([str(REPO / "syn" / "flow.sh"), "synth", unit, str(build / "synth")],
                                stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not netlist.is_file():
        fail(f"synthesis of {unit} stopped, see {log}")
    return netlist


def tree_memory(root):
    """Resident memory in bytes of every process below root, and their ids."""
    parents = {}
    sizes = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        parents[int(entry)] = int(fields[1])
        sizes[int(entry)] = int(fields[21]) * resource.getpagesize()
    below = set()
    changed = True
    while changed:
        changed = False
        for pid, parent in parents.items():
            if pid not in below and (parent == root or parent in below):
                below.add(pid)
                changed = True
    return sum(sizes[pid] for pid in below), below


def watched_build(flist, work, limit):
    """Build the testbench and stop it when the whole build passes limit bytes.

    Returns the binary or None, the peak of the whole build and whether it was
    stopped.
    """
    result = {}
    prefix = ["/usr/bin/time", "-v"] if Path("/usr/bin/time").is_file() else []
    thread = threading.Thread(target=lambda: result.update(
        binary=run_tests.build("top", flist, "tb_top", work / "sim", False, prefix)))
    thread.start()
    peak = 0
    stopped = False
    while thread.is_alive():
        used, pids = tree_memory(os.getpid())
        peak = max(peak, used)
        if used > limit and not stopped:
            stopped = True
            for pid in pids:
                try:
                    os.kill(pid, 9)
                except OSError:
                    pass
        thread.join(1.0)
    return result.get("binary"), peak, stopped


def largest_process(build_log):
    sizes = re.findall(r"Maximum resident set size \(kbytes\): (\d+)", build_log.read_text(errors="replace"))
    return max(int(size) for size in sizes) * 1024 if sizes else None


def first_errors(log):
    lines = [line for line in log.read_text(errors="replace").splitlines()[1:]
             if run_tests.BAD_LINE.search(line)]
    return lines[:5]


def test_spec(entry):
    """name[:seed[:+PLUS...]] as a test of run_tests."""
    name, *fields = entry.split(":")
    seed = fields.pop(0) if fields else ""
    if not name or not re.fullmatch(r"\d*", seed):
        fail(f"test '{entry}' is not name[:seed[:+PLUS...]]")
    plusargs = [arg for field in fields for arg in field.split()]
    if any(not arg.startswith("+") for arg in plusargs):
        fail(f"test '{entry}': every field after the seed must be a plusarg")
    return {"kind": "top", "name": name, "seed": int(seed or 1), "plusargs": plusargs,
            "expect": "pass"}


def default_tests(units):
    if set(units) & set(FEC_UNITS) or units == ["cd_top"]:
        return [*TESTS, *FEC_TESTS]
    return list(TESTS)


def run_unit(group, tests, build, library, libraries, args):
    """Build the top testbench with the netlists of a group of units and run the tests.

    Returns True if every test passes.
    """
    units = group.split("+")
    tests = [test_spec(entry) for entry in tests or default_tests(units)]
    if units == ["cd_top"]:
        print("== cd_top: the netlist of the whole top in both dies", flush=True)
    else:
        print(f"== {', '.join(units)}: netlist in both dies, every other unit in RTL", flush=True)
    used_cells = set()
    macros = set()
    netlists = []
    for unit in units:
        netlist = netlist_of(unit, build)
        text = netlist.read_text()
        cells = CELL.findall(text)
        unit_macros = set(MACRO.findall(text))
        del text
        used_cells |= set(cells)
        macros |= unit_macros
        netlists.append(netlist)
        print(f"netlist {netlist}: {len(cells)} cells of {len(set(cells))} types, "
              f"macros {', '.join(sorted(unit_macros)) or 'none'}", flush=True)
    models = []
    for macro in sorted(macros):
        model = REPO / "rtl" / "common" / "models" / f"{macro}.v"
        if not model.is_file():
            fail(f"no simulation model for macro {macro} ({model})")
        models.append(model)
    if macros:
        models.append(REPO / "rtl" / "common" / "models" / "cd_regfile_model.v")

    # Cells from the liberty files
    work = build / "gate_top" / group
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    table_cells = sequential_cells(work, libraries, library, used_cells)
    gates = [inline_cells(netlist, work / f"{unit}_cells.v", library)
             for unit, netlist in zip(units, netlists)]
    flist = testbench_list(work, units, [*gates, table_cells, *models])

    # Testbench build
    lock = None
    if args.lock:
        lock = open(args.lock, "a")
        waited = time.time()
        fcntl.flock(lock, fcntl.LOCK_EX)
        print(f"lock {args.lock} after {time.time() - waited:.0f} s", flush=True)
    started = time.time()
    try:
        binary, peak, stopped = watched_build(flist, work, args.max_memory * 1e9)
    finally:
        if lock:
            lock.close()
    build_log = work / "sim" / "top" / "build.log"
    largest = largest_process(build_log)
    print(f"build: {time.time() - started:.0f} s, peak {peak / 1e9:.2f} GB for the whole build"
          + (f", {largest / 1e9:.2f} GB for its largest process" if largest else ""), flush=True)
    if stopped:
        print(f"FAIL gate_top {group}: build stopped above {args.max_memory} GB", flush=True)
        return False
    if binary is None:
        print("\n".join(build_log.read_text(errors="replace").splitlines()[-30:]))
        print(f"FAIL gate_top {group}: testbench build stopped, see {build_log}", flush=True)
        return False

    # Tests
    passed = True
    for test in tests:
        label = " ".join([test["name"], "seed", str(test["seed"]), *test["plusargs"]])
        started = time.time()
        reason, log, _ = run_tests.run(test, binary, test["name"], work, args.timeout, build_log, False)
        elapsed = time.time() - started
        if reason is None:
            print(f"PASS gate_top {group} {label}, {elapsed:.0f} s", flush=True)
        else:
            print(f"FAIL gate_top {group} {label} ({reason[1]}, {log}), {elapsed:.0f} s", flush=True)
            for line in first_errors(log):
                print(f"  {line}", flush=True)
            passed = False
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", action="append", default=[],
                        help="unit whose netlist replaces its RTL, units joined by + for one "
                        "build with all of them, cd_top for the whole top; every unit in turn "
                        "by default")
    parser.add_argument("--test", action="append", default=[],
                        help="top-level test as name[:seed[:+PLUS...]], seed 1 by default; "
                        "bringup_x16 and axi_basic by default, and axi_basic with +FEC "
                        f"too for a group holding any of {', '.join(FEC_UNITS)}")
    parser.add_argument("--build", default="build")
    parser.add_argument("--timeout", type=int, default=7200)
    parser.add_argument("--max-memory", type=float, default=7.0,
                        help="GB the whole testbench build may take before it is stopped")
    parser.add_argument("--lock", help="file to hold locked while the testbench builds")
    args = parser.parse_args()
    units = [unit for entry in args.unit for unit in entry.split()] or list(UNITS)
    for entry in args.test:
        test_spec(entry)
    build = Path(args.build).resolve()

    for tool in ("yosys", "verilator"):
        if shutil.which(tool) is None:
            fail(f"missing tool {tool}")
    for group in units:
        members = group.split("+")
        if members != ["cd_top"] and not set(members) <= set(UNITS):
            fail(f"unknown unit in {group}")
    lib_dir = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "lib" / "NLDM"

    started = time.time()
    libraries, library = liberty_cells(build / "gate_top", lib_dir)
    print(f"liberty cells: {time.time() - started:.0f} s", flush=True)

    failed = []
    for group in units:
        if not run_unit(group, args.test, build, library, libraries, args):
            failed.append(group)
    if failed:
        print(f"FAIL gate_top: {', '.join(failed)}", flush=True)
        return 1
    print(f"PASS gate_top: {', '.join(units)}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
