#!/usr/bin/env python3
"""Run a top-level test on the synthesized cd_top netlist in Verilator."""
import argparse
import functools
import gzip
import os
import re
import resource
import shutil
import subprocess
import sys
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


def inline_cells(netlist, work, library):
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
    output = work / "cd_top_cells.v"
    output.write_text(INSTANCE.sub(replace, text))
    print(f"netlist: {counts['assign']} cells written as assigns, {counts['flop']} as always blocks, "
          f"{counts['instance']} kept as instances",
          flush=True)
    return output


def testbench_list(work, gates, table_cells, models):
    """dv/tb/tb.f with the netlist in place of the RTL and without the bound checkers.

    The checkers read RTL internals, which the netlist does not keep.
    """
    source = REPO / "dv" / "tb" / "tb.f"
    lines = []
    found = False
    for line in source.read_text().splitlines():
        entry = line.strip()
        if not entry:
            continue
        if entry == "-F ../../rtl/top/cd_top.f":
            found = True
            lines += [str(gates), str(table_cells)] + [str(model) for model in models]
            continue
        if entry.endswith("_chk.sv"):
            continue
        if entry.startswith("+incdir+"):
            lines.append("+incdir+" + str((source.parent / entry[len("+incdir+"):]).resolve()))
        else:
            lines.append(str((source.parent / entry).resolve()))
    if not found:
        fail(f"{source} no longer takes the design from rtl/top/cd_top.f")
    flist = work / "tb_gate_top.f"
    flist.write_text("\n".join(lines) + "\n")
    return flist


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", action="append", default=[],
                        help="top-level test, seed 1 unless given as name:seed")
    parser.add_argument("--build", default="build")
    parser.add_argument("--timeout", type=int, default=7200)
    args = parser.parse_args()
    tests = args.test or ["bringup_x16"]
    build = Path(args.build).resolve()

    for tool in ("yosys", "verilator"):
        if shutil.which(tool) is None:
            fail(f"missing tool {tool}")
    lib_dir = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "lib" / "NLDM"

    # Netlist of make synth
    netlist = build / "synth" / "results" / "asap7" / "cd_top" / "base" / "1_2_yosys.v"
    if not netlist.is_file():
        fail(f"no netlist {netlist}, run make synth first")
    text = netlist.read_text()
    used_cells = set(CELL.findall(text))
    macros = sorted(set(MACRO.findall(text)))
    del text
    models = []
    for macro in macros:
        model = REPO / "rtl" / "common" / "models" / f"{macro}.v"
        if not model.is_file():
            fail(f"no simulation model for macro {macro} ({model})")
        models.append(model)
    print(f"netlist {netlist}: {len(used_cells)} cell types, macros {', '.join(macros) or 'none'}",
          flush=True)

    # Cells from the liberty files
    work = build / "gate_top"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    started = time.time()
    libraries, library = liberty_cells(work, lib_dir)
    table_cells = sequential_cells(work, libraries, library, used_cells)
    gates = inline_cells(netlist, work, library)
    print(f"cells: {time.time() - started:.0f} s", flush=True)
    if macros:
        models.append(REPO / "rtl" / "common" / "models" / "cd_regfile_model.v")
    flist = testbench_list(work, gates, table_cells, models)

    # Testbench build, with the flags of make test
    started = time.time()
    binary = run_tests.build("top", flist, "tb_top", work / "sim", False)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    build_log = work / "sim" / "top" / "build.log"
    print(f"build: {time.time() - started:.0f} s, largest process {usage.ru_maxrss / 1e6:.2f} GB",
          flush=True)
    if binary is None:
        print("\n".join(build_log.read_text(errors="replace").splitlines()[-30:]))
        fail(f"testbench build stopped, see {build_log}")

    # Tests
    failed = 0
    for entry in tests:
        name, _, seed = entry.partition(":")
        test = {"kind": "top", "name": name, "seed": int(seed or 1), "plusargs": [],
                "expect": "pass"}
        started = time.time()
        reason, log = run_tests.run(test, binary, name, work, args.timeout, build_log, False)
        elapsed = time.time() - started
        if reason is None:
            print(f"PASS gate_top {name} seed {test['seed']} on the netlist, {elapsed:.0f} s", flush=True)
        else:
            print(f"FAIL gate_top {name} seed {test['seed']} ({reason[1]}, {log}), {elapsed:.0f} s",
                  flush=True)
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
