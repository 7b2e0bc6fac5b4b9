#!/usr/bin/env python3
"""Reset of a leaf netlist from unknown state, in Icarus with the ASAP7 cell models."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("LGS_BUILD", ROOT / "build")).resolve() / "gl"
MACROS = Path(__file__).resolve().parent / "lgs_gl_macros.v"

# handshake qualifiers and events; an event's valid is its top bit
CONTROL = re.compile(r"valid|ready|allow|done|busy|hit|write")
EVENT = re.compile(r"_evt_o$")
RESET_CYCLES = 8
FLUSH_CYCLES = 16


def cell_models():
    cells = Path(os.environ["FLOW_HOME"]) / "platforms/asap7/verilog/stdcell"
    models = sorted(cells.glob("asap7sc7p5t_*.v"))
    if not models:
        sys.exit(f"no cell models in {cells}")
    return models


def read_ports(netlist):
    """Module name and (direction, name, width) of the netlist's single module."""
    text = netlist.read_text()
    modules = re.findall(r"^module\s+(\w+)", text, re.M)
    if len(modules) != 1:
        sys.exit(f"{netlist}: expected one module, found {len(modules)}")
    body = text.split(";", 1)[1].split("endmodule")[0]
    ports = []
    for direction, msb, lsb, name in re.findall(
        r"^\s*(input|output)\s*(?:\[(\d+):(\d+)\])?\s*(\w+)\s*;", body, re.M
    ):
        width = int(msb) - int(lsb) + 1 if msb else 1
        ports.append((direction, name, width))
    return modules[0], ports


def checked_bits(ports):
    """Expressions checked after reset and whether they are control outputs."""
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    control = []
    for name, width in outputs:
        if EVENT.search(name):
            control.append(f"{name}[{width - 1}]")
        elif CONTROL.search(name):
            control.append(name)
    if control:
        return control, True
    return [name for name, _ in outputs], False


def testbench(module, ports, cycles):
    """Inputs are unknown while reset is asserted and idle after it, so that a
    control output passes only if reset alone makes it known."""
    checked, is_control = checked_bits(ports)
    first = 1 - RESET_CYCLES if is_control else FLUSH_CYCLES
    inputs = [(name, width) for direction, name, width in ports
              if direction == "input" and name not in ("clk_i", "rst_ni")]
    lines = ["`timescale 1ns/1ps", "module tb;", "  reg clk_i = 1'b0;", "  reg rst_ni = 1'b0;"]
    for direction, name, width in ports:
        if name in ("clk_i", "rst_ni"):
            continue
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    connections = ",\n".join(f"      .{name}({name})" for _, name, _ in ports)
    lines += [f"  {module} dut (\n{connections}\n  );", "  integer cycle;", "  integer fails = 0;"]
    lines.append("  always #0.5 clk_i = ~clk_i;")
    lines.append("  initial begin")
    lines += [f"    {name} = {width}'bx;" for name, width in inputs]
    lines += [
        f"    for (cycle = {1 - RESET_CYCLES}; cycle <= {cycles}; cycle = cycle + 1) begin",
        "      @(negedge clk_i);",
        "      if (cycle == 0) begin",
        "        rst_ni = 1'b1;",
    ]
    lines += [f"        {name} = {width}'d0;" for name, width in inputs]
    lines += ["      end", f"      if (cycle >= {first}) begin"]
    for expression in checked:
        lines += [
            f"        if (^{expression} === 1'bx) begin",
            f'          if (fails < 20) $display("unknown %s in cycle %0d", "{expression}", cycle);',
            "          fails = fails + 1;",
            "        end",
        ]
    lines += [
        "      end",
        "    end",
        f'    $display("checked %0d {"control" if is_control else "data"} outputs, %0d unknown samples",'
        f" {len(checked)}, fails);",
        "    $finish;",
        "  end",
        "endmodule",
    ]
    return "\n".join(lines) + "\n", len(checked), is_control


def check(netlist, cycles):
    module, ports = read_ports(netlist)
    names = {name for _, name, _ in ports}
    if "clk_i" not in names:
        return module, False, "no clk_i port"
    work = BUILD / module
    work.mkdir(parents=True, exist_ok=True)
    text, count, is_control = testbench(module, ports, cycles)
    (work / "tb.v").write_text(text)
    compile_cmd = ["iverilog", "-o", str(work / "tb.vvp"), "-s", "tb", str(work / "tb.v"),
                   str(netlist), str(MACROS), *map(str, cell_models())]
    built = subprocess.run(compile_cmd, capture_output=True, text=True)
    errors = [line for line in built.stderr.splitlines() if "sorry: ifnone" not in line]
    if built.returncode != 0:
        return module, False, "compile failed: " + " | ".join(errors[:5])
    run = subprocess.run(["vvp", "-n", str(work / "tb.vvp")], capture_output=True, text=True)
    (work / "run.log").write_text(run.stdout + run.stderr)
    summary = re.search(r"checked (\d+) \w+ outputs, (\d+) unknown samples", run.stdout)
    if run.returncode != 0 or not summary or int(summary.group(1)) != count:
        return module, False, "simulation did not finish, see run.log"
    unknown = [line for line in run.stdout.splitlines() if line.startswith("unknown")]
    kind = "control outputs" if is_control else "outputs after a flush with known inputs"
    text = f"{count} {kind}, {summary.group(2)} unknown samples in {cycles} cycles after reset"
    if unknown:
        text += "; first: " + ", ".join(unknown[:3])
    return module, int(summary.group(2)) == 0, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlists", nargs="+", type=Path)
    parser.add_argument("--cycles", type=int, default=1100)
    args = parser.parse_args()
    failed = 0
    for netlist in args.netlists:
        if not netlist.is_file():
            print(f"{netlist}: missing")
            failed += 1
            continue
        module, passed, text = check(netlist.resolve(), args.cycles)
        print(f"{module}: {'pass' if passed else 'FAIL'}, {text}")
        failed += not passed
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
