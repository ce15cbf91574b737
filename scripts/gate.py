#!/usr/bin/env python3
"""Simulate a synthesized unit in Icarus from X and check its outputs leave reset known."""
import argparse
import os
import re
import shutil
import subprocess
import sys

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

CLOCKS = ("lclk", "aclk")
RESETS = ("lrst_n", "arst_n")

# cd_lan's transmit clock is the gated lclk in cd_top
DERIVED_CLOCKS = {"tclk": "lclk"}

# Outputs left out of the check
# Each pattern names wide data buses only. Their value is qualified by a
# valid or ready that is checked, and a flop of a datapath register has no
# reset, so X there is legal until the first transfer.
DATA_PATTERNS = (
    (r"_data$", "flit and link message payload, qualified by its valid"),
    (r"_msg$", "sideband message payload, qualified by its valid"),
    (r"^prdata$", "APB read data, qualified by pready"),
    (r"_(w|r)data$", "AXI data beats, qualified by their valid"),
    (r"_tdata$", "stream beats, qualified by tvalid"),
)
DATA_MIN_WIDTH = 8

# The PHY takes lane words every cycle with no valid, so they are checked.
ALWAYS_CHECKED = ("phy_tx_data",)

# Inputs held at their idle level
# Active-low requests idle high, so qreqn does not ask for OFF during reset.
IDLE_HIGH = re.compile(r"(_n|reqn|_clk_en)$")

MACROS = re.compile(r"^\s*(fake\w+)\s+\S+\s*\(", re.M)


def fail(message):
    print(f"FAIL gate: {message}")
    sys.exit(1)


def newest_source():
    newest = 0.0
    for top in ("rtl", "syn"):
        for root, _, names in os.walk(os.path.join(REPO, top)):
            for name in names:
                newest = max(newest, os.path.getmtime(os.path.join(root, name)))
    return newest


def netlist_for(unit, build):
    netlist = os.path.join(build, "synth", "results", "asap7", unit, "base", "1_2_yosys.v")
    if os.path.isfile(netlist) and os.path.getmtime(netlist) >= newest_source():
        print(f"reusing {netlist}")
        return netlist

    # Synthesis
    flow = os.path.join(REPO, "syn", "flow.sh")
    result = subprocess.run([flow, "synth", unit, os.path.join(build, "synth")])
    if result.returncode != 0:
        fail(f"synthesis of {unit} stopped")
    if not os.path.isfile(netlist):
        fail(f"no netlist {netlist}")
    return netlist


def ports_of(netlist, unit):
    with open(netlist) as handle:
        text = handle.read()
    match = re.search(r"^module\s+%s\s*\((.*?)^endmodule" % re.escape(unit), text, re.M | re.S)
    if not match:
        fail(f"module {unit} not in {netlist}")
    body = match.group(1)
    ports = []
    for direction, msb, lsb, name in re.findall(
        r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?\\?(\S+?)\s*;", body, re.M
    ):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        ports.append((direction, name, width))
    if not ports:
        fail(f"no ports parsed from {unit}")
    defined = set(re.findall(r"^module\s+(\w+)", text, re.M))
    return ports, sorted(set(MACROS.findall(text)) - defined)


def excluded(name, width):
    if width < DATA_MIN_WIDTH or name in ALWAYS_CHECKED:
        return None
    for pattern, reason in DATA_PATTERNS:
        if re.search(pattern, name):
            return reason
    return None


def write_include(path, unit, ports):
    lines = []
    connections = []
    checks = []
    for direction, name, width in ports:
        vector = f"[{width - 1}:0] " if width > 1 else ""
        connections.append(f"      .{name}({name})")
        if direction == "input":
            if name in CLOCKS or name in RESETS:
                continue
            if name in DERIVED_CLOCKS:
                lines.append(f"  wire {name} = {DERIVED_CLOCKS[name]};")
                continue
            # A clock enable is tied open, as the gates are in normal operation
            if "clk" in name and name != "sb_rx_clk" and not name.endswith("_clk_en"):
                fail(f"input {name} looks like a clock the testbench does not drive")
            level = "1'b1" if IDLE_HIGH.search(name) else "1'b0"
            lines.append(f"  wire {vector}{name} = {{{width}{{{level}}}}};")
        else:
            lines.append(f"  wire {vector}{name};")
            if excluded(name, width) is None:
                checks.append(
                    f"      if (^{name} === 1'bx) begin\n"
                    f"        $display(\"X on {name} = %b at %0t ps\", {name}, $time);\n"
                    f"        unknown_ports = unknown_ports + 1;\n"
                    f"      end"
                )
    text = "\n".join(lines)
    text += f"\n\n  {unit} dut (\n" + ",\n".join(connections) + "\n  );\n"
    text += "\n  task check_outputs;\n    begin\n" + "\n".join(checks) + "\n    end\n  endtask\n"
    with open(path, "w") as handle:
        handle.write(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("--build", default="build")
    args = parser.parse_args()
    unit = args.unit
    build = os.path.abspath(args.build)

    # Tools and cell models
    for tool in ("iverilog", "vvp"):
        if shutil.which(tool) is None:
            fail(f"missing tool {tool}")
    flow_home = os.environ.get("FLOW_HOME", "")
    cells_dir = os.path.join(flow_home, "platforms", "asap7", "verilog", "stdcell")
    # dff.v redefines the flops without UDPs for Verilator, so it is left out.
    cells = sorted(
        os.path.join(cells_dir, name)
        for name in os.listdir(cells_dir)
        if name.startswith("asap7sc7p5t_") and name.endswith(".v")
    ) if os.path.isdir(cells_dir) else []
    if not cells:
        fail(f"no ASAP7 cell models under {cells_dir}")

    netlist = netlist_for(unit, build)
    ports, macros = ports_of(netlist, unit)
    models = []
    for macro in macros:
        model = os.path.join(REPO, "rtl", "common", "models", f"{macro}.v")
        if not os.path.isfile(model):
            fail(f"no simulation model for macro {macro} ({model})")
        models.append(model)
    if macros:
        models.append(os.path.join(REPO, "rtl", "common", "models", "cd_regfile_model.v"))

    # Port list
    print(f"{unit}: {netlist}")
    print(f"{'port':32} {'dir':6} {'width':>5}  check")
    for direction, name, width in ports:
        if direction == "input":
            if name in CLOCKS:
                role = "clock"
            elif name in DERIVED_CLOCKS:
                role = f"clock, {DERIVED_CLOCKS[name]}"
            elif name in RESETS:
                role = "reset"
            else:
                role = "tied " + ("1" if IDLE_HIGH.search(name) else "0")
        else:
            reason = excluded(name, width)
            role = f"skipped, {reason}" if reason else "checked"
        print(f"{name:32} {direction:6} {width:5}  {role}")

    # Compile and run
    work = os.path.join(build, "gate", unit)
    os.makedirs(work, exist_ok=True)
    write_include(os.path.join(work, "gate_dut.vh"), unit, ports)
    image = os.path.join(work, "tb_gate.vvp")
    compile_log = os.path.join(work, "compile.log")
    command = ["iverilog", "-g2005", "-o", image, "-I", work, "-s", "tb_gate",
               os.path.join(REPO, "dv", "gate", "tb_gate.v"), netlist] + models + cells
    with open(compile_log, "w") as log:
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        with open(compile_log) as log:
            print(log.read()[-3000:])
        fail(f"iverilog stopped, see {compile_log}")
    try:
        run = subprocess.run(["vvp", "-n", image], capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        fail(f"{unit} simulation ran past 30 minutes")
    with open(os.path.join(work, "run.log"), "w") as log:
        log.write(run.stdout + run.stderr)
    print(run.stdout, end="")
    checked = sum(1 for d, n, w in ports if d == "output" and excluded(n, w) is None)
    if run.returncode != 0 or "PASS gate" not in run.stdout:
        fail(f"{unit}, {checked} outputs checked")
    print(f"PASS gate {unit}: {checked} outputs known after reset")


if __name__ == "__main__":
    main()
