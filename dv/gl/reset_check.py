#!/usr/bin/env python3
"""Reset of a leaf netlist from unknown state, in Icarus with the ASAP7 cell models."""

import argparse
import gzip
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
BUILD = Path(os.environ.get("LGS_BUILD", ROOT / "build")).resolve() / "gl"
MACROS = Path(__file__).resolve().parent / "lgs_gl_macros.v"

# handshake qualifiers and events; an event's valid is its top bit
CONTROL = re.compile(r"valid|ready|allow|done|busy|hit|write")
EVENT = re.compile(r"_evt_o$")

# Data outputs without reset that a valid qualifies, by leaf: (output, valid, reason). A
# valid written parent.port belongs to the parent, which this check cannot simulate, so
# those bits are counted as data fed by unreset state and left unchecked. A leaf left with
# no checked output fails, because its check could not fail.
QUALIFIED = {
    "lgs_deparse_beat": [
        ("data_o", "lgs_deparse_lane.tx_tvalid_o",
         "the parent sends data_o as tx_tdata_o, qualified by tx_tvalid_o from its own "
         "reset flop"),
    ],
}
RESET_CYCLES = 8
FLUSH_CYCLES = 16
LIBRARIES = ["AO_RVT_SS_nldm_211120.lib.gz", "INVBUF_RVT_SS_nldm_220122.lib.gz",
             "OA_RVT_SS_nldm_211120.lib.gz", "SEQ_RVT_SS_nldm_220123.lib",
             "SIMPLE_RVT_SS_nldm_211120.lib.gz"]


def cell_models():
    cells = Path(os.environ["FLOW_HOME"]) / "platforms/asap7/verilog/stdcell"
    models = sorted(cells.glob("asap7sc7p5t_*.v"))
    if not models:
        sys.exit(f"no cell models in {cells}")
    return models


class CellLibrary:
    """Pin directions of the standard cells, and the clear and preset pins of their flops."""

    def __init__(self):
        lib_dir = Path(os.environ["FLOW_HOME"]) / "platforms/asap7/lib/NLDM"
        self.outputs, self.inputs, self.state, self.resets = {}, {}, set(), {}
        for name in LIBRARIES:
            path = lib_dir / f"asap7sc7p5t_{name}"
            opener = gzip.open if path.suffix == ".gz" else open
            with opener(path, "rt") as handle:
                self.read(handle.read())
        if not self.outputs:
            sys.exit(f"no cells read from {lib_dir}")

    def read(self, text):
        for block in re.split(r"\n\s*cell\s*\(", text)[1:]:
            cell = block.split(")", 1)[0].strip().strip('"')
            pins = re.findall(r"\bpin\s*\(\s*\"?(\w+)\"?\s*\)\s*\{\s*([^{}]*?)direction\s*:\s*(\w+)",
                              block)
            self.outputs[cell] = {pin for pin, _, direction in pins if direction == "output"}
            self.inputs[cell] = {pin for pin, _, direction in pins if direction == "input"}
            if re.search(r"\b(ff|latch)\s*\(", block):
                self.state.add(cell)
                names = re.findall(r"\b(?:clear|preset)\s*:\s*\"!?\s*(\w+)\"", block)
                self.resets[cell] = {name for name in names if name in self.inputs[cell]}
                if re.search(r"\blatch\s*\(", block):
                    self.resets[cell] = set()


def split_bits(expression, widths):
    """Bits of a port connection or assignment, most significant first; constants are None."""
    expression = expression.strip()
    if not expression:
        return []
    if expression.startswith("{"):
        bits = []
        for part in top_level_parts(expression[1:-1]):
            bits += split_bits(part, widths)
        return bits
    constant = re.fullmatch(r"(\d+)'[bhdo][0-9a-fA-FxXzZ_]+", expression)
    if constant:
        return [None] * int(constant.group(1))
    if re.fullmatch(r"\d+", expression):
        return [None] * 32
    select = re.fullmatch(r"(\\\S+\s|\w+)\s*\[(\d+)(?::(\d+))?\]", expression)
    if select:
        name, msb = select.group(1).strip(), int(select.group(2))
        lsb = int(select.group(3)) if select.group(3) else msb
        step = -1 if msb >= lsb else 1
        return [f"{name}[{bit}]" for bit in range(msb, lsb + step, step)]
    name = expression.strip()
    if name in widths:
        msb, lsb = widths[name]
        step = -1 if msb >= lsb else 1
        return [f"{name}[{bit}]" for bit in range(msb, lsb + step, step)]
    return [name]


def top_level_parts(text):
    parts, depth, start = [], 0, 0
    for index, char in enumerate(text):
        if char in "{(":
            depth += 1
        elif char in "})":
            depth -= 1
        elif char == "," and depth == 0:
            parts.append(text[start:index])
            start = index + 1
    parts.append(text[start:])
    return parts


def unreset_outputs(netlist, library):
    """Output bits whose sequential fan-in holds a flop without reset, a latch, a RAM
    macro or an undriven net. The other output bits are set by reset alone once the
    inputs are known."""
    text = re.sub(r"\(\*.*?\*\)|//[^\n]*|/\*.*?\*/", " ", netlist.read_text(), flags=re.S)
    body = text.split(";", 1)[1].split("endmodule")[0]
    widths, ports, drivers, loads = {}, {}, {}, {}
    sources, cells = set(), []
    for statement in body.split(";"):
        statement = statement.strip()
        if not statement:
            continue
        declaration = re.match(r"(input|output|inout|wire)\b\s*(?:\[(\d+):(\d+)\])?\s*(.+)$",
                               statement, re.S)
        if declaration:
            kind, msb, lsb, names = declaration.groups()
            for name in names.split(","):
                name = name.strip()
                if msb is not None:
                    widths[name] = (int(msb), int(lsb))
                if kind != "wire":
                    ports[name] = kind
            continue
        assignment = re.match(r"assign\s+(.+?)\s*=\s*(.+)$", statement, re.S)
        if assignment:
            left = split_bits(assignment.group(1), widths)
            right = split_bits(assignment.group(2), widths)
            right = [None] * (len(left) - len(right)) + right
            for target, source in zip(left, right[-len(left):]):
                drivers[target] = ("assign", source)
                if source is not None:
                    loads.setdefault(source, []).append(("net", target))
            continue
        instance = re.match(r"(\\\S+|\w+)\s+(\\\S+|\w+)\s*\((.*)\)$", statement, re.S)
        if not instance:
            raise ValueError(f"unparsed statement: {statement[:80]}")
        pins = {}
        pin_pattern = r"\.(\w+)\s*\(((?:[^()]|\([^()]*\))*)\)"
        for pin, expression in re.findall(pin_pattern, instance.group(3)):
            pins[pin] = split_bits(expression, widths)
        if re.sub(pin_pattern, "", instance.group(3)).replace(",", "").strip():
            raise ValueError(f"unparsed connection of {instance.group(2)}: {statement[:80]}")
        # taps, fillers and decaps have no signal pins
        if pins:
            cells.append((instance.group(1), pins))

    # drivers and loads of every net bit
    constants = set()
    for cell, pins in cells:
        if cell in library.outputs and not library.inputs[cell]:
            constants.update(bit for pin in library.outputs[cell] for bit in pins.get(pin, []))
    outputs_of = {}
    for index, (cell, pins) in enumerate(cells):
        if cell in library.outputs:
            outputs = library.outputs[cell]
            unknown = set(pins) - outputs - library.inputs[cell]
            if unknown:
                raise ValueError(f"cell {cell} has no pin {', '.join(sorted(unknown))}")
            if cell in library.state:
                reset_bits = [bit for pin in library.resets[cell] for bit in pins.get(pin, [])]
                if all(bit is None or bit in constants for bit in reset_bits):
                    sources.add(index)
        elif cell.startswith("fake"):
            outputs = {pin for pin in pins if pin.endswith("_out")}
            sources.add(index)
        else:
            raise ValueError(f"cell {cell} is in no library the check reads")
        for pin, bits in pins.items():
            for bit in bits:
                if bit is None:
                    continue
                if pin in outputs:
                    drivers[bit] = ("cell", index)
                    outputs_of.setdefault(index, []).append(bit)
                else:
                    loads.setdefault(bit, []).append(("cell", index))

    # A floating net would spread unknowns and so excuse the outputs behind it from the
    # check, so it fails the netlist instead.
    port_bits = {bit for name in ports for bit in split_bits(name, widths)}
    undriven = sorted(bit for bit in loads if bit not in drivers and bit not in port_bits)
    if undriven:
        raise ValueError(f"{len(undriven)} nets without a driver, first {undriven[0]}")

    # unknown values spread forward from their sources through every cell
    stack = [bit for index in sources for bit in outputs_of.get(index, [])]
    tainted, tainted_cells = set(), set(sources)
    while stack:
        bit = stack.pop()
        if bit in tainted:
            continue
        tainted.add(bit)
        for kind, target in loads.get(bit, []):
            if kind == "net":
                stack.append(target)
            elif target not in tainted_cells:
                tainted_cells.add(target)
                stack += outputs_of.get(target, [])
    result = set()
    for name, kind in ports.items():
        if kind == "output":
            result.update(bit for bit in split_bits(name, widths) if bit in tainted)
    return result


def read_ports(netlist):
    """Module name and (direction, name, width) of the netlist's single module, in the
    order of its header. Raises ValueError on a port without exactly one declaration."""
    text = re.sub(r"\(\*.*?\*\)|//[^\n]*|/\*.*?\*/", " ", netlist.read_text(), flags=re.S)
    modules = re.findall(r"^\s*module\s+(\S+)", text, re.M)
    if len(modules) != 1:
        raise ValueError(f"expected one module, found {len(modules)}")
    header = re.search(r"^\s*module\s+\S+\s*\((.*?)\)\s*;", text, re.M | re.S)
    if not header:
        raise ValueError("no port list in the module header")
    names = [name.strip() for name in header.group(1).split(",") if name.strip()]
    body = text[header.end():].split("endmodule")[0]
    declared = {}
    for statement in body.split(";"):
        declaration = re.fullmatch(r"\s*(input|output|inout)\b\s*(?:\[(\d+):(\d+)\])?(.*)",
                                   statement, re.S)
        if not declaration:
            continue
        direction, msb, lsb, rest = declaration.groups()
        for name in rest.split(","):
            name = name.strip()
            if name in declared:
                raise ValueError(f"port {name} declared twice")
            width = abs(int(msb) - int(lsb)) + 1 if msb else 1
            declared[name] = (direction, name, width)
    if set(declared) != set(names) or len(names) != len(set(names)):
        strays = sorted(set(names) ^ set(declared))
        raise ValueError(f"header and declarations differ in {', '.join(strays[:5])}")
    for direction, name, _ in declared.values():
        if direction == "inout" or not re.fullmatch(r"\w+", name):
            raise ValueError(f"port {name} ({direction}) cannot be driven by the testbench")
    return modules[0], [declared[name] for name in names]


def qualified_outputs(module, ports):
    """Rows of QUALIFIED for the module, each (output, valid, parent, reason), after
    checking that every port they name exists. Raises ValueError on a stale row."""
    outputs = {name for direction, name, _ in ports if direction == "output"}
    rows = []
    for data, valid, reason in QUALIFIED.get(module, []):
        if data not in outputs:
            raise ValueError(f"qualified output {data} is not an output of the netlist")
        parent, _, port = valid.rpartition(".")
        if not parent:
            if port not in outputs:
                raise ValueError(f"valid {port} of {data} is not an output of the netlist")
            rows.append((data, port, None, reason))
            continue
        sources = [path for path in RTL.rglob(f"{parent}.sv")
                   if re.search(rf"^module\s+{parent}\b", path.read_text(), re.M)]
        if len(sources) != 1:
            raise ValueError(f"no RTL of {parent}, the parent named for {data}")
        text = re.sub(r"//[^\n]*", "", sources[0].read_text())
        header = re.search(rf"^module\s+{parent}\b.*?^\);", text, re.M | re.S)
        if not header or not re.search(rf"^\s*output\b[^;]*?\b{port}\s*,?\s*$",
                                       header.group(0), re.M):
            raise ValueError(f"{parent} has no output {port}")
        instances = re.findall(rf"^\s*{module}\b(?:\s*#\s*\(.*?\))?\s+\w+\s*\((.*?)\);",
                               text, re.M | re.S)
        if not any(re.search(rf"\.{data}\s*\(", body) for body in instances):
            raise ValueError(f"{parent} does not connect {data} of {module}")
        rows.append((data, port, parent, reason))
    return rows


def checks(ports, unreset, qualified):
    """(label, failing condition, first cycle) of every check, and counts of the output
    bits left out. Control outputs are checked from the first cycle of reset, the other
    output bits that reset alone sets from the first cycle after it. An unreset bit of a
    qualified output is checked while its valid is high when the valid is the leaf's own,
    and counted otherwise. A leaf without control outputs also has every output that is
    not qualified checked after a flush with known inputs."""
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    qualifier = {data: (valid, parent) for data, valid, parent, _ in qualified}
    own_valids = {valid for valid, parent in qualifier.values() if parent is None}

    def unknown(expression):
        return f"^{expression} === 1'bx"

    def masked(name, width, kept):
        if len(kept) == width:
            return name
        mask = "".join("1" if bit in kept else "0" for bit in reversed(range(width)))
        return f"({name} & {width}'b{mask})"

    control, defined, gated = [], [], []
    left, parent_bits = 0, {}
    for name, width in outputs:
        bits = [f"{name}[{bit}]" if width > 1 else name for bit in range(width)]
        covered = set()
        data = name in qualifier
        if not data and EVENT.search(name):
            control.append((name, unknown(f"{name}[{width - 1}]"), 1 - RESET_CYCLES))
            covered.add(width - 1)
        elif not data and (CONTROL.search(name) or name in own_valids):
            control.append((name, unknown(name), 1 - RESET_CYCLES))
            covered.update(range(width))
        clean = [bit for bit in range(width) if bits[bit] not in unreset and bit not in covered]
        dirty = [bit for bit in range(width) if bits[bit] in unreset and bit not in covered]
        if clean:
            defined.append((name, unknown(masked(name, width, clean)), 1))
        if data and dirty and qualifier[name][1] is None:
            valid = qualifier[name][0]
            gated.append((f"{name} while {valid}",
                          f"{valid} === 1'b1 && {unknown(masked(name, width, dirty))}", 1))
            continue
        if data:
            parent_bits[name] = len(dirty)
        left += len(dirty)
    flushed = []
    if not control:
        flushed = [(name, unknown(name), FLUSH_CYCLES) for name, _ in outputs
                   if name not in qualifier]
    return control, defined, gated, flushed, left, parent_bits


def testbench(module, ports, checked, cycles):
    """Inputs are unknown while reset is asserted and idle after it, so that a
    checked output passes only if reset alone makes it known."""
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
    lines.append("      end")
    for label, condition, first in checked:
        lines += [
            f"      if (cycle >= {first} && ({condition})) begin",
            f'        if (fails < 20) $display("unknown %s in cycle %0d", "{label}", cycle);',
            "        fails = fails + 1;",
            "      end",
        ]
    lines += [
        "    end",
        f'    $display("checked %0d outputs, %0d unknown samples", {len(checked)}, fails);',
        "    $finish;",
        "  end",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def check(netlist, library, cycles):
    try:
        module, ports = read_ports(netlist)
    except ValueError as error:
        return netlist.parent.parent.name, False, f"ports not read: {error}"
    names = {name for _, name, _ in ports}
    if "clk_i" not in names:
        return module, False, "no clk_i port"
    try:
        unreset = unreset_outputs(netlist, library)
    except ValueError as error:
        return module, False, f"netlist not read: {error}"
    try:
        qualified = qualified_outputs(module, ports)
    except ValueError as error:
        return module, False, f"stale row of QUALIFIED: {error}"
    control, defined, gated, flushed, left, parent_bits = checks(ports, unreset, qualified)
    checked = control + defined + gated + flushed
    if not checked:
        return module, False, (f"no output checked, {left} output bits hold unreset state or "
                               f"RAM data and no valid of the leaf qualifies them")
    work = BUILD / module
    work.mkdir(parents=True, exist_ok=True)
    (work / "tb.v").write_text(testbench(module, ports, checked, cycles))
    compile_cmd = ["iverilog", "-o", str(work / "tb.vvp"), "-s", "tb", str(work / "tb.v"),
                   str(netlist), str(MACROS), *map(str, cell_models())]
    built = subprocess.run(compile_cmd, capture_output=True, text=True)
    errors = [line for line in built.stderr.splitlines() if "sorry: ifnone" not in line]
    if built.returncode != 0:
        return module, False, "compile failed: " + " | ".join(errors[:5])
    run = subprocess.run(["vvp", "-n", str(work / "tb.vvp")], capture_output=True, text=True)
    (work / "run.log").write_text(run.stdout + run.stderr)
    summary = re.search(r"checked (\d+) outputs, (\d+) unknown samples", run.stdout)
    if run.returncode != 0 or not summary or int(summary.group(1)) != len(checked):
        return module, False, "simulation did not finish, see run.log"
    unknown = [line for line in run.stdout.splitlines() if line.startswith("unknown")]
    text = (f"{len(control)} control outputs, {len(defined)} other outputs with bits set by "
            f"reset alone")
    if gated:
        text += f", {len(gated)} data outputs checked while their valid is high"
    if flushed:
        text += f", {len(flushed)} outputs after a flush with known inputs"
    text += (f", {summary.group(2)} unknown samples in {cycles} cycles after reset; "
             f"{left} output bits hold unreset state or RAM data in their fan-in")
    for data, valid, parent, reason in qualified:
        if parent:
            text += (f"; {parent_bits[data]} of them are {data}, data qualified by {valid} of "
                     f"the parent {parent} and not checked, because {reason}")
    if unknown:
        text += "; first: " + ", ".join(unknown[:3])
    return module, int(summary.group(2)) == 0, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlists", nargs="+", type=Path)
    parser.add_argument("--cycles", type=int, default=1100)
    args = parser.parse_args()
    library = CellLibrary()
    failed = 0
    for netlist in args.netlists:
        if not netlist.is_file():
            print(f"{netlist}: missing")
            failed += 1
            continue
        module, passed, text = check(netlist.resolve(), library, args.cycles)
        print(f"{module}: {'pass' if passed else 'FAIL'}, {text}")
        failed += not passed
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
