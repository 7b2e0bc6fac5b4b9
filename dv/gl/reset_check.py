#!/usr/bin/env python3
"""Reset of a leaf netlist from unknown state, in Icarus with the ASAP7 cell models."""

import argparse
import gzip
import os
import random
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import sim  # noqa: E402

RTL = sim.RTL
BUILD = Path(os.environ.get("LGS_BUILD", ROOT / "build")).resolve() / "gl"
MACROS = Path(__file__).resolve().parent / "lgs_gl_macros.v"

# handshake qualifiers and events; an event's valid is its top bit
CONTROL = re.compile(r"valid|ready|allow|done|busy|hit|write")
EVENT = re.compile(r"_evt_o$")

# Data outputs without reset that a valid qualifies, by leaf: (output, valid, parent outputs,
# reason). A valid written parent.port belongs to the parent. The check then runs the
# parent's RTL with the netlist in place of the leaf beside the parent's RTL alone, both
# driven by the parent's entry of STIMULUS, and compares the valid and, while it is high,
# the parent outputs listed. A leaf left with no checked output fails, because its check
# could not fail, and so does a parent run in which the valid never rises.
QUALIFIED = {
    "lgs_deparse_beat": [
        ("data_o", "lgs_deparse_lane.tx_tvalid_o", ("tx_tdata_o",),
         "the parent sends data_o as tx_tdata_o, qualified by tx_tvalid_o from its own "
         "reset flop"),
    ],
}

# Storage without reset whose data outputs a valid of the parent qualifies, by leaf: (output,
# valid, parent outputs, reason). The valid is parent.port, or a field of a packed port
# (parent.port.field). The netlist runs beside the leaf's own RTL on the same stimulus, every
# output must equal the RTL's in all four states in every cycle after reset, a data bit may be
# unknown only while the RTL's bit has never been known, and every data bit must be seen at
# both values.
STORAGE = {
    "lgs_parse_ctx_window": [
        ("window_o", "lgs_parse_ctx.view_o.ready", ("window_o",),
         "the context reads its window only once ready is set, which follows the write of "
         "every word up to the frame's limit"),
    ],
    "lgs_parse_ctx_phv": [
        ("phv_o", "lgs_parse_ctx.done_o", ("result_o",),
         "the context sends the phv in result_o, read only while done_o, and alloc_i clears "
         "it before the first write"),
    ],
    "lgs_parse_ctx_ctrl": [
        ("hdr_valid_o", "lgs_parse_ctx.done_o", ("result_o",),
         "the context sends the header valid bits in result_o, read only while done_o, and "
         "alloc_i clears them with the phv"),
    ],
    "lgs_parse_finish_slice": [
        ("result_o", "lgs_parse_finish.offer_o.valid", ("result_o",),
         "the finish unit sends the captured result in result_o, which is taken with the offer "
         "once the capture that follows the offer has passed"),
    ],
    "lgs_stage_out_slice": [
        ("phv_o", "lgs_stage_out.slot_o.meta.kind", ("slot_o",),
         "the stage sends the phv in slot_o, whose kind from a reset flop marks an empty slot"),
    ],
}

# Data outputs without reset that a valid of a sibling qualifies, by leaf: (output, unit,
# valid, select, carried, reason). The unit is the smallest RTL unit that holds the leaf and
# the sibling. Valid and select are instance.port of the sibling, and carried is a net of the
# unit, an array indexed by select whose entry is the qualified data. The unit's RTL runs with
# the netlist in place of the leaf beside the unit's RTL alone, its other children replaced by
# the models of UNIT_MODELS, and while the valid is high the selected entry must be known,
# equal the RTL's and reach every bit from the leaf, and every bit of it must be seen at both
# values but for the bits that the models hold with a reason.
ENCLOSED = {
    "lgs_parse_reorder_slice": [
        ("rdata_o", "lgs_parse", "u_order.out_valid_o", "u_order.out_port_o", "store_rdata",
         "the arbiter and the checksum unit take the store read data of out_port while "
         "out_valid, which the order leaf raises from a reset flop in the cycle after its "
         "release read"),
    ],
}
RESET_CYCLES = 8
FLUSH_CYCLES = 16
BLIND_CYCLES = 100
LIBRARIES = ["AO_RVT_SS_nldm_211120.lib.gz", "INVBUF_RVT_SS_nldm_220122.lib.gz",
             "OA_RVT_SS_nldm_211120.lib.gz", "SEQ_RVT_SS_nldm_220123.lib",
             "SIMPLE_RVT_SS_nldm_211120.lib.gz"]


def cell_models():
    cells = Path(os.environ["FLOW_HOME"]) / "platforms/asap7/verilog/stdcell"
    models = sorted(cells.glob("asap7sc7p5t_*.v"))
    if not models:
        sys.exit(f"no cell models in {cells}")
    # taps, fillers and decaps, which a laid-out netlist may keep
    return models + sorted(cells.glob("empty.v"))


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
    modules = re.findall(r"^\s*module\s+(\\\S+|\w+)", text, re.M)
    if len(modules) != 1:
        raise ValueError(f"expected one module, found {len(modules)}")
    header = re.search(r"^\s*module\s+(?:\\\S+\s|\w+)\s*\((.*?)\)\s*;", text, re.M | re.S)
    if not header:
        raise ValueError("no port list in the module header")
    names = [name.strip() for name in header.group(1).split(",") if name.strip()]
    body = text[header.end():].split("endmodule")[0]

    # Yosys writes a parallel case of elaborated RTL as a function, whose inputs are not ports
    # of the module.
    body = re.sub(r"^\s*function\b.*?^\s*endfunction\b", " ", body, flags=re.M | re.S)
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
    # an escaped name of plain characters is the same identifier (\name and name)
    module = modules[0][1:] if re.fullmatch(r"\\\w+", modules[0]) else modules[0]
    return module, [declared[name] for name in names]


def struct_fields(type_name):
    """Member names and types of a packed struct typedef of the RTL."""
    for path in sorted(RTL.rglob("*.sv")):
        text = re.sub(r"//[^\n]*", "", path.read_text())
        match = re.search(rf"typedef\s+struct\s+packed\s*\{{([^{{}}]*)\}}\s*{type_name}\s*;", text)
        if match:
            fields = {}
            for statement in match.group(1).split(";"):
                words = re.findall(r"\[[^\]]*\]|\w+", statement)
                names = [word for word in words if not word.startswith("[")]
                if len(names) >= 2:
                    fields[names[-1]] = names[0]
            return fields
    return {}


def port_field(header, port, path):
    """Whether an output of a module header is a packed struct holding the field path."""
    declaration = re.search(rf"^[ \t]*output[ \t]+(\w+)\b[^;\n]*?\b{port}\s*,?[ \t]*$", header,
                            re.M)
    kind = declaration.group(1) if declaration else None
    for field in path:
        kind = struct_fields(kind).get(field) if kind else None
    return kind is not None


def carries(text, instances, data, carried):
    """Whether the signal connected to data in the instance bodies reaches one of the carried
    outputs through the assignments of the parent's text. Other instances are not followed."""

    def names(expression):
        while re.search(r"\[[^\[\]]*\]", expression):
            expression = re.sub(r"\[[^\[\]]*\]", " ", expression)
        return set(re.findall(r"(?<![\w.'$])[A-Za-z_]\w*", expression))

    reached = set()
    for body in instances:
        connection = re.search(rf"\.{data}\s*\(((?:[^()]|\([^()]*\))*)\)", body)
        if connection:
            reached |= names(connection.group(1))
    assignments = []
    for statement in text.split(";"):
        target = re.search(r"\b([A-Za-z_]\w*)(?:\s*\[[^\]]*\]|\.\w+)*\s*<?=(?!=)", statement)
        if target:
            assignments.append((target.group(1), names(statement[target.end():])))
    size = None
    while size != len(reached):
        size = len(reached)
        reached.update(name for name, sources in assignments if sources & reached)
    return bool(reached & set(carried))


def qualified_outputs(module, ports, table=None):
    """Rows of QUALIFIED (or another table of that form) for the module, each (output, valid,
    parent, parent outputs, reason), after checking that every port they name exists.
    Raises ValueError on a stale row."""
    outputs = {name for direction, name, _ in ports if direction == "output"}
    rows = []
    for data, valid, carried, reason in (QUALIFIED if table is None else table).get(module, []):
        if data not in outputs:
            raise ValueError(f"qualified output {data} is not an output of the netlist")
        parent, port, *field = valid.split(".") if "." in valid else ("", valid)
        if not parent:
            if port not in outputs:
                raise ValueError(f"valid {port} of {data} is not an output of the netlist")
            if carried:
                raise ValueError(f"{data} has a valid of the leaf and parent outputs")
            rows.append((data, port, None, (), reason))
            continue
        if field and table is not STORAGE:
            raise ValueError(f"valid {valid} of {data} is a field, which the parent run "
                             f"cannot sample")
        sources = [path for path in RTL.rglob(f"{parent}.sv")
                   if re.search(rf"^module\s+{parent}\b", path.read_text(), re.M)]
        if len(sources) != 1:
            raise ValueError(f"no RTL of {parent}, the parent named for {data}")
        text = re.sub(r"//[^\n]*", "", sources[0].read_text())
        header = re.search(rf"^module\s+{parent}\b.*?^\);", text, re.M | re.S)
        for name in (port, *carried):
            if not header or not re.search(rf"^\s*output\b[^;]*?\b{name}\s*,?\s*$",
                                           header.group(0), re.M):
                raise ValueError(f"{parent} has no output {name}")
        if field and not port_field(header.group(0), port, field):
            raise ValueError(f"output {port} of {parent} has no field {'.'.join(field)}")
        if not carried:
            raise ValueError(f"no output of {parent} is named to carry {data}")
        instances = re.findall(rf"^\s*{module}\b(?:\s*#\s*\(.*?\))?\s+\w+\s*\((.*?)\);",
                               text, re.M | re.S)
        if not any(re.search(rf"\.{data}\s*\(", body) for body in instances):
            raise ValueError(f"{parent} does not connect {data} of {module}")
        if table is STORAGE and not carries(text, instances, data, carried):
            raise ValueError(f"no assignment of {parent} carries {data} to "
                             f"{', '.join(carried)}")
        rows.append((data, ".".join((port, *field)), parent, tuple(carried), reason))
    return rows


def checks(ports, unreset, qualified):
    """(label, failing condition, first cycle) of every check, and counts of the output
    bits left out. Control outputs are checked from the first cycle of reset, the other
    output bits that reset alone sets from the first cycle after it. An unreset bit of a
    qualified output is checked while its valid is high when the valid is the leaf's own,
    and counted otherwise. A leaf without control outputs also has every output that is
    not qualified checked after a flush with known inputs."""
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    qualifier = {data: (valid, parent) for data, valid, parent, _, _ in qualified}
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


def parent_sources(parent):
    """Sources of the smallest RTL file list that holds the parent."""
    lists = [sim.read_filelist(path.name) for path in sorted(RTL.glob("*.f"))]
    lists = [files for files in lists if any(path.stem == parent for path in files)]
    if not lists:
        raise ValueError(f"no file list holds {parent}")
    return min(lists, key=len)


def elaborate_parent(parent, leaf, work, reference=False, blackboxes=()):
    """The parent's RTL as Verilog that Icarus reads, with the RAM wrappers on the platform
    macros, as the flow builds them. The leaf is a black box, or with reference its RTL is
    flattened in and the module is renamed <parent>__reference. The modules of blackboxes stay
    black boxes in both, and their ports are written to <name>_boxes.v."""
    # Initial values are dropped, as the flow drops them, so that all state starts unknown.
    name = "reference" if reference else "parent"
    params = " ".join(f"-G {key}={value}" for key, value in sim.config_params(parent).items())
    sources = " ".join(str(path) for path in parent_sources(parent))
    boxes = list(blackboxes) if reference else [leaf, *blackboxes]
    blackbox = "".join(f"--blackboxed-module {box} " for box in boxes)
    script = [
        f"read_verilog -lib {MACROS}",
        f"read_slang -D SYNTHESIS -D LGS_MACROS --compat=vcs --ignore-assertions --top {parent} "
        f"-I {RTL / 'include'} {blackbox}{params} {sources}",
        "setattr -unset init",
        "proc",
        "bwmuxmap",
        "flatten",
        "opt_clean",
        f"write_verilog -noattr {work / f'{name}.v'}",
    ]
    if blackboxes:
        script.append(f"write_verilog -noattr -blackboxes {work / f'{name}_boxes.v'}")
    (work / f"{name}.ys").write_text("\n".join(script) + "\n")
    run = subprocess.run(["yosys", "-q", "-l", str(work / f"{name}.log"), "-s",
                          str(work / f"{name}.ys")], capture_output=True, text=True)
    if run.returncode != 0:
        raise ValueError(f"yosys failed on {parent}, see {name}.log")
    text = (work / f"{name}.v").read_text()
    if re.search(r"^\s*initial\b", text, re.M):
        raise ValueError(f"the elaborated {parent} sets an initial value")
    instances = len(re.findall(rf"^\s*{leaf}\s+(?:\\\S+\s|\w+)\s*\(", text, re.M))
    if reference:
        if instances or len(re.findall(r"^\s*module\b", text, re.M)) != 1:
            raise ValueError(f"the reference {parent} is not one flat module")
        text = re.sub(rf"^(\s*module\s+){parent}\b", rf"\g<1>{parent}__reference", text,
                      count=1, flags=re.M)
        (work / f"{name}.v").write_text(text)
    elif not instances:
        raise ValueError(f"the elaborated {parent} holds no instance of {leaf}")
    return work / f"{name}.v", instances


def leaf_shell(module, ports, blinded):
    """The leaf as a shell around its renamed netlist. Every instance reports itself, and a
    data output of the blinded list is driven unknown when the run names it (+blind_<name>)."""
    lines = [f"module {module} ({', '.join(name for _, name, _ in ports)});"]
    for direction, name, width in ports:
        lines.append(f"  {direction} [{width - 1}:0] {name};")
    for name in blinded:
        width = next(width for _, port, width in ports if port == name)
        lines += [f"  wire [{width - 1}:0] netlist_{name};", f"  reg blind_{name};"]
    lines.append("  initial begin")
    lines += [f'    blind_{name} = $test$plusargs("blind_{name}");' for name in blinded]
    lines += ['    $display("netlist in %m");', "  end"]
    connections = ",\n".join(f"      .{name}({'netlist_' if name in blinded else ''}{name})"
                             for _, name, _ in ports)
    lines.append(f"  {module}__netlist u_netlist (\n{connections}\n  );")
    for name in blinded:
        width = next(width for _, port, width in ports if port == name)
        lines.append(f"  assign {name} = blind_{name} ? {{{width}{{1'bx}}}} : netlist_{name};")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def package_layout(sources, type_name, fields, constants, work):
    """Lowest bit and width of each field of a packed type, its width, and the values of
    package constants, as slang elaborates them from the packages among the sources."""
    packages = []
    for path in sources:
        match = re.search(r"^package\s+(\w+)", path.read_text(), re.M)
        if match:
            packages.append((path, match.group(1)))
    imports = ", ".join(f"{name}::*" for _, name in packages)
    outputs = [f"    output {type_name} field_{index}" for index in range(len(fields))]
    outputs += [f"    output logic [31:0] value_{name}" for name in constants]
    lines = ["module lgs_gl_layout", f"  import {imports};", "(", ",\n".join(outputs), ");",
             "  always_comb begin"]
    for index, field in enumerate(fields):
        lines += [f"    field_{index} = '0;",
                  f"    field_{index}.{field} = type(field_{index}.{field})'"
                  f"({{$bits(field_{index}.{field}){{1'b1}}}});"]
    lines.append("  end")
    lines += [f"  assign value_{name} = 32'({name});" for name in constants]
    lines.append("endmodule")
    (work / "layout.sv").write_text("\n".join(lines) + "\n")
    sources_text = " ".join(str(path) for path, _ in packages)
    run = subprocess.run(["yosys", "-q", "-l", str(work / "layout.log"), "-p",
                          f"read_slang --top lgs_gl_layout {sources_text} {work / 'layout.sv'}; "
                          f"proc; opt; write_verilog -noattr {work / 'layout.v'}"],
                         capture_output=True, text=True)
    if run.returncode != 0:
        raise ValueError(f"layout of {type_name} not elaborated, see layout.log")
    values = {name: (int(width), int(value.replace("_", ""), 16 if base == "h" else 10))
              for name, width, base, value in
              re.findall(r"^\s*assign\s+(\w+)\s*=\s*(\d+)'([hd])([0-9a-fA-F_]+);",
                         (work / "layout.v").read_text(), re.M)}
    layout, total = {}, None
    for index, field in enumerate(fields):
        if f"field_{index}" not in values:
            raise ValueError(f"no value of field {field} of {type_name}")
        width, mask = values[f"field_{index}"]
        total = width
        low = (mask & -mask).bit_length() - 1
        size = mask.bit_length() - low
        if mask == 0 or mask != ((1 << size) - 1) << low:
            raise ValueError(f"field {field} of {type_name} is not one range of bits")
        layout[field] = (low, size)
    found = {}
    for name in constants:
        if f"value_{name}" not in values:
            raise ValueError(f"no value of {name}")
        found[name] = values[f"value_{name}"][1]
    return layout, total, found


ENTRY_FIELDS = ["info.discard", "info.reason", "info.user", "info.last_beat",
                "info.first_payload_beat", "info.last_bytes", "info.hdr_len", "info.shift",
                "info.has_payload", "info.extra_half", "info.halves", "info.free_blocks",
                "word_first", "word_count", "first_skip", "last_skip"]


def lane_entry(rng, constants):
    """Fields of one lane entry, worked out from a frame as the entry builder of the
    deparser does (frame length, payload offset, new header length and buffer pointer)."""
    beat_bytes, shift_width = constants["BeatBytes"], constants["ShiftW"]
    draw = rng.random()
    if draw < 0.4:
        frame_len = rng.randint(1, 128)
    elif draw < 0.9:
        frame_len = rng.randint(129, 600)
    else:
        frame_len = rng.randint(601, 1518)
    payload_off = rng.randint(0, min(frame_len, 128))
    hdr_len = rng.randint(max(0, payload_off - 64), min(constants["ImageBytes"], payload_off + 64))
    pay_len = max(frame_len - payload_off, 0)
    last_half = (frame_len - 1) >> shift_width
    distance = payload_off - hdr_len
    first_half = hdr_len >> shift_width
    half_start = first_half + (distance >> shift_width)
    total = hdr_len + pay_len
    beats = (total + beat_bytes - 1) >> shift_width
    discard = rng.random() < 0.1 or total == 0
    entry = {
        "info.discard": int(discard),
        "info.reason": rng.randrange(constants["NumTxDrop"]),
        "info.user": rng.getrandbits(64),
        "info.last_beat": beats - 1,
        "info.first_payload_beat": first_half,
        "info.last_bytes": total % beat_bytes or beat_bytes,
        "info.hdr_len": hdr_len,
        "info.shift": distance % beat_bytes,
        "info.free_blocks": -(-frame_len // constants["BufWordBytes"]),
    }
    if pay_len and not discard:
        word_start = half_start >> 1
        entry.update({
            "info.has_payload": 1,
            "info.extra_half": int(last_half == half_start + beats - first_half),
            "info.halves": last_half - half_start + 1,
            "word_first": rng.getrandbits(16) + word_start,
            "word_count": (last_half >> 1) - word_start + 1,
            "first_skip": half_start & 1,
            "last_skip": int(not last_half & 1),
        })
    return entry


def lane_stimulus(parent, ports, work, cycles):
    """Frames into the lane as its deparser sends them. Each entry is followed by its header
    row, at most eight frames are in the lane until their credits return, the port buffer
    refuses a read at most twice in a row and returns it two cycles after it is taken, and
    the transmit side is ready three cycles in four. Header rows and payload words are
    random."""
    expected = {"entry_valid_i", "entry_i", "row_valid_i", "row_i", "pay_allow_i",
                "pay_rvalid_i", "pay_rdata_i", "tx_tready_i"}
    inputs = {name: width for direction, name, width in ports
              if direction == "input" and name not in ("clk_i", "rst_ni")}
    outputs = {name for direction, name, _ in ports if direction == "output"}
    if set(inputs) != expected or not {"pay_req_o", "pay_addr_o", "credit_return_o"} <= outputs:
        raise ValueError(f"inputs of {parent} differ from those the stimulus drives: "
                         f"{', '.join(sorted(set(inputs) ^ expected))}")
    sources = parent_sources(parent)
    layout, width, constants = package_layout(
        sources, "lgs_lane_entry_t", ENTRY_FIELDS,
        ["BeatBytes", "ShiftW", "ImageBytes", "BufWordBytes", "NumTxDrop"], work)
    if width != inputs["entry_i"]:
        raise ValueError(f"entry_i has {inputs['entry_i']} bits and lgs_lane_entry_t {width}")
    for name in ("row_i", "pay_rdata_i"):
        if inputs[name] % 32:
            raise ValueError(f"{name} is not a whole number of 32-bit words")
    rng = random.Random(1)
    frames = cycles // 2
    words = []
    for _ in range(frames):
        value = 0
        for field, number in lane_entry(rng, constants).items():
            low, size = layout[field]
            value |= (number % (1 << size)) << low
        words.append(f"{value:0{-(-width // 4)}x}")
    (work / "entries.hex").write_text("\n".join(words) + "\n")

    row_delay = 4
    banks = inputs["pay_allow_i"]
    lines = [
        f"  reg [{width - 1}:0] entries [0:{frames - 1}];",
        "  integer issued = 0;",
        "  integer returned = 0;",
        "  integer gap = 0;",
        "  integer bank;",
        f"  integer refused [0:{banks - 1}];",
        f"  reg [{row_delay - 1}:0] rows_due = 0;",
        "  reg [1:0] taken = 0;",
        f'  initial $readmemh("{work / "entries.hex"}", entries);',
        "  initial begin",
        f"    for (bank = 0; bank < {banks}; bank = bank + 1) refused[bank] = 0;",
        "  end",
        "  task drive;",
        "    begin",
        "      if (credit_return_o === 1'b1) returned = returned + 1;",
        "",
        "      // entries at most every other cycle, so that rows never come back to back",
        "      entry_valid_i = 1'b0;",
        f"      entry_i = {width}'d0;",
        "      if (gap > 0) begin",
        "        gap = gap - 1;",
        f"      end else if (issued < {frames} && issued - returned < 8 && "
        "($random(seed) & 3) != 0) begin",
        "        entry_valid_i = 1'b1;",
        "        entry_i = entries[issued];",
        "        issued = issued + 1;",
        "        gap = 1 + ($random(seed) & 3);",
        "      end",
        f"      row_valid_i = rows_due[{row_delay - 1}];",
        f"      rows_due = {{rows_due[{row_delay - 2}:0], entry_valid_i}};",
        f"      for (index = 0; index < {inputs['row_i'] // 32}; index = index + 1) "
        "row_i[32*index+:32] = $random(seed);",
        "",
        "      // port buffer",
        "      pay_rvalid_i = taken[1];",
        f"      for (index = 0; index < {inputs['pay_rdata_i'] // 32}; index = index + 1) "
        "pay_rdata_i[32*index+:32] = $random(seed);",
        f"      for (bank = 0; bank < {banks}; bank = bank + 1) begin",
        "        pay_allow_i[bank] = ($random(seed) & 1) || refused[bank] == 2;",
        "        refused[bank] = pay_allow_i[bank] ? 0 : refused[bank] + 1;",
        "      end",
        "      taken = {taken[0], pay_req_o === 1'b1 && pay_allow_i[pay_addr_o[0]] === 1'b1};",
        "",
        "      tx_tready_i = ($random(seed) & 3) != 0;",
        "    end",
        "  endtask",
    ]
    return lines


# Stimulus of each parent that the check runs around a leaf: a task drive, called on every
# falling clock edge from the last cycle of reset on.
STIMULUS = {"lgs_deparse_lane": lane_stimulus}


def parent_testbench(parent, ports, rows, cycles, stimulus, reference=True):
    """Inputs are unknown while reset is asserted and set by the parent's stimulus after it.
    Each valid must be known from the first cycle of reset, and the outputs it qualifies are
    sampled bit by bit while it is high. With reference, the parent's RTL runs beside it on
    the same inputs, and the valids and, while they are high, the outputs they qualify must
    equal the RTL's."""
    lines = ["`timescale 1ns/1ps", "module tb;", "  reg clk_i = 1'b0;", "  reg rst_ni = 1'b0;"]
    for direction, name, width in ports:
        if name in ("clk_i", "rst_ni"):
            continue
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
        if reference and direction == "output":
            lines.append(f"  wire [{width - 1}:0] reference_{name};")
    widths = {name: width for _, name, width in ports}
    valids = sorted({valid for _, valid, _, _, _ in rows})
    carried = sorted({name for _, _, _, outputs, _ in rows for name in outputs})
    for valid in valids:
        lines.append(f"  integer high_{valid} = 0;")
    for name in carried:
        lines += [f"  reg [{widths[name] - 1}:0] seen_{name} = 0;",
                  f"  reg [{widths[name] - 1}:0] ones_{name} = 0;",
                  f"  reg [{widths[name] - 1}:0] zeros_{name} = 0;"]
    connections = ",\n".join(f"      .{name}({name})" for _, name, _ in ports)
    lines.append(f"  {parent} dut (\n{connections}\n  );")
    if reference:
        connections = ",\n".join(
            f"      .{name}({'reference_' if direction == 'output' else ''}{name})"
            for direction, name, _ in ports)
        lines.append(f"  {parent}__reference reference (\n{connections}\n  );")
    lines += ["  integer cycle;", "  integer index;", "  integer seed = 1;",
              "  integer fails = 0;", "  integer differ = 0;", "  reg unknown;"]
    lines.append("  always #0.5 clk_i = ~clk_i;")
    inputs = [(name, width) for direction, name, width in ports
              if direction == "input" and name not in ("clk_i", "rst_ni")]
    lines += stimulus

    def compare(name, indent):
        if not reference:
            return []
        pad = " " * indent
        return [
            f"{pad}if ({name} !== reference_{name}) begin",
            f'{pad}  if (differ < 20) $display("differ %s in cycle %0d: %h against %h", '
            f'"{name}", cycle, {name}, reference_{name});',
            f"{pad}  differ = differ + 1;",
            f"{pad}end",
        ]

    lines.append("  initial begin")
    lines += [f"    {name} = {width}'bx;" for name, width in inputs]
    lines += [
        f"    for (cycle = {1 - RESET_CYCLES}; cycle <= {cycles}; cycle = cycle + 1) begin",
        "      @(negedge clk_i);",
    ]
    for valid in valids:
        lines += [
            f"      if (^{valid} === 1'bx) begin",
            f'        if (fails < 20) $display("unknown %s in cycle %0d", "{valid}", cycle);',
            "        fails = fails + 1;",
            "      end",
        ]
        lines += compare(valid, 6)
    lines.append("      if (cycle >= 1) begin")
    for valid in valids:
        names = sorted({name for _, row_valid, _, outputs, _ in rows if row_valid == valid
                        for name in outputs})
        lines += [f"        if ({valid} === 1'b1) begin",
                  f"          high_{valid} = high_{valid} + 1;"]
        for name in names:
            lines += [
                "          unknown = 1'b0;",
                f"          for (index = 0; index < {widths[name]}; index = index + 1) begin",
                f"            if ({name}[index] === 1'b1) ones_{name}[index] = 1'b1;",
                f"            else if ({name}[index] === 1'b0) zeros_{name}[index] = 1'b1;",
                "            else begin",
                f"              seen_{name}[index] = 1'b1;",
                "              unknown = 1'b1;",
                "            end",
                "          end",
                "          if (unknown) begin",
                f'            if (fails < 20) $display("unknown %s while %s in cycle %0d", '
                f'"{name}", "{valid}", cycle);',
                "            fails = fails + 1;",
                "          end",
            ]
            lines += compare(name, 10)
        lines.append("        end")
    lines += [
        "      end",
        "      if (cycle == 0) rst_ni = 1'b1;",
        "      if (cycle >= 0) drive;",
        "    end",
    ]
    lines += [f'    $display("high {valid} %0d", high_{valid});' for valid in valids]
    for name in carried:
        lines += [f'    $display("seen {name} %b", seen_{name});',
                  f'    $display("toggled {name} %b", ones_{name} & zeros_{name});']
    lines += [
        f'    $display("checked %0d outputs, %0d unknown samples, %0d differing samples", '
        f"{len(valids) + len(carried)}, fails, differ);",
        "    $finish;",
        "  end",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def stimulus_legal(parent, bench, work, sources=None):
    """The testbench on the parent's RTL in Verilator with its assertions, so that a stimulus
    the parent does not allow fails the check instead of passing or failing the netlist."""
    legal = work / "legal"
    legal.mkdir(exist_ok=True)
    (legal / "tb.sv").write_text(re.sub(r"^`timescale.*$", "", bench, count=1, flags=re.M))
    sources = [str(path) for path in (sources or parent_sources(parent))]
    build = subprocess.run(["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
                            "-Wno-lint", "-Wno-style", f"-I{RTL / 'include'}", "--top-module",
                            "tb", "--Mdir", str(legal / "obj_dir"), "-j", "2", *sources,
                            str(legal / "tb.sv")], capture_output=True, text=True)
    (legal / "build.log").write_text(build.stdout + build.stderr)
    if build.returncode != 0:
        raise ValueError("Verilator build of the parent's RTL failed, see legal/build.log")
    run = subprocess.run([str(legal / "obj_dir" / "Vtb")], capture_output=True, text=True)
    (legal / "run.log").write_text(run.stdout + run.stderr)
    errors = [line for line in (run.stdout + run.stderr).splitlines() if "%Error" in line]
    if errors:
        raise ValueError(f"the stimulus breaks an assertion of {parent}: {errors[0]}")
    if run.returncode != 0 or "checked " not in run.stdout:
        raise ValueError("the parent's RTL run did not finish, see legal/run.log")


def parent_run(work, plusargs, instances):
    """High cycles of each valid, bits of each carried output seen unknown and bits seen at
    both values while its valid was high, the numbers of unknown samples and of samples that
    differ from the RTL, and the first messages, of one run of the parent's testbench."""
    run = subprocess.run(["vvp", "-n", str(work / "tb.vvp"), *plusargs], capture_output=True,
                         text=True)
    log = work / ("run" + "".join(f"_{arg.lstrip('+')}" for arg in plusargs) + ".log")
    log.write_text(run.stdout + run.stderr)
    summary = re.search(r"checked (\d+) outputs, (\d+) unknown samples, (\d+) differing "
                        r"samples", run.stdout)
    if run.returncode != 0 or not summary:
        raise ValueError(f"simulation did not finish, see {log.name}")
    taken = run.stdout.count("netlist in ")
    if taken != instances:
        raise ValueError(f"{taken} of the {instances} instances took the netlist")
    high = {name: int(count) for name, count in re.findall(r"^high (\w+) (\d+)$", run.stdout,
                                                           re.M)}
    seen = {name: bits.count("1") for name, bits in re.findall(r"^seen (\w+) ([01]+)$",
                                                               run.stdout, re.M)}
    toggled = {name: bits.count("1") for name, bits in
               re.findall(r"^toggled (\w+) ([01]+)$", run.stdout, re.M)}
    first = [line for line in run.stdout.splitlines() if line.startswith(("unknown", "differ"))]
    return high, seen, toggled, int(summary.group(2)), int(summary.group(3)), first


def parent_check(module, netlist, ports, rows, cycles):
    """The parent's RTL around the netlist, beside the parent's RTL alone. A row is checked
    only if its valid was high in the run, its data, driven unknown in a second run, reached
    the parent's outputs, and every bit they carry was seen at both values."""
    parent = rows[0][2]
    work = BUILD / module / parent
    work.mkdir(parents=True, exist_ok=True)
    try:
        parent_netlist, instances = elaborate_parent(parent, module, work)
        parent_module, parent_ports = read_ports(parent_netlist)
        reference, _ = elaborate_parent(parent, module, work, reference=True)
        _, reference_ports = read_ports(reference)
    except ValueError as error:
        return False, f"parent not elaborated: {error}"
    outputs = {name for direction, name, _ in parent_ports if direction == "output"}
    missing = {name for _, valid, _, carried, _ in rows for name in (valid, *carried)} - outputs
    if parent_module != parent or missing:
        return False, f"the elaborated {parent} lacks {', '.join(sorted(missing))}"
    if reference_ports != parent_ports:
        return False, f"the reference {parent} has other ports than the elaborated one"
    blinded = [data for data, _, _, _, _ in rows]
    (work / f"{module}.v").write_text(leaf_shell(module, ports, blinded))
    (work / f"{module}__netlist.v").write_text(
        re.sub(rf"^(\s*module\s+)\\?{module}\b", rf"\g<1>{module}__netlist",
               netlist.read_text(), count=1, flags=re.M))
    try:
        stimulus = STIMULUS[parent](parent, parent_ports, work, cycles)
    except KeyError:
        return False, f"no stimulus for {parent}"
    except ValueError as error:
        return False, f"stimulus of {parent}: {error}"
    (work / "tb.v").write_text(parent_testbench(parent, parent_ports, rows, cycles, stimulus))
    try:
        stimulus_legal(parent, parent_testbench(parent, parent_ports, rows, cycles, stimulus,
                                                reference=False), work)
    except ValueError as error:
        return False, f"stimulus of {parent}: {error}"
    failed = icarus_build(work, [parent_netlist, reference, work / f"{module}.v",
                                 work / f"{module}__netlist.v"], "parent's")
    if failed:
        return False, failed
    try:
        high, seen, toggled, samples, differ, first = parent_run(work, [], instances)
    except ValueError as error:
        return False, str(error)
    text = (f"in {parent} (netlist in {instances} instance{'s' * (instances != 1)}): "
            f"{samples} unknown samples and {differ} samples differing from the RTL in "
            f"{cycles} cycles")
    passed = samples == 0 and differ == 0
    for data, valid, _, carried, _ in rows:
        try:
            blind_high, blind_seen, _, _, _, _ = parent_run(work, [f"+blind_{data}"], instances)
        except ValueError as error:
            return False, text + f"; run with {data} unknown: {error}"
        reached = sum(blind_seen[name] for name in carried)
        width = sum(width for _, name, width in parent_ports if name in carried)
        data_width = next(width for _, name, width in ports if name == data)
        text += f"; {valid} high in {high[valid]} cycles"
        if high[valid] == 0:
            text += f", so {data} was not checked"
            passed = False
        elif reached < data_width:
            text += (f", and {data} driven unknown reached {reached} of {width} bits of "
                     f"{', '.join(carried)} while it was high, fewer than its {data_width}, so "
                     f"part of {data} was not checked")
            passed = False
        else:
            text += (f", {data} reached {reached} of {width} bits of {', '.join(carried)} "
                     f"while it was high, {sum(seen[name] for name in carried)} of them seen "
                     f"unknown")
            both = sum(toggled[name] for name in carried)
            if both < data_width:
                text += (f", but only {both} bits were seen at both values, so a stuck bit of "
                         f"{data} could pass")
                passed = False
            else:
                text += f" and {both} seen at both values"
        if blind_high[valid] != high[valid]:
            text += f" ({valid} high in {blind_high[valid]} cycles with {data} unknown)"
    if first:
        text += "; first: " + ", ".join(first[:3])
    return passed, text


def random_inputs(ports, held=()):
    """Lines that draw every input but clk_i, rst_ni and the held ones afresh. A single-bit
    input is high one cycle in four, so that enables and clears leave the state to settle."""
    lines = []
    for direction, name, width in ports:
        if direction != "input" or name in ("clk_i", "rst_ni", *held):
            continue
        if width == 1:
            lines.append(f"      {name} = ($random(seed) & 3) == 0;")
        else:
            lines.append(f"      for (index = 0; index < {width}; index = index + 1) "
                         f"{name}[index] = $random(seed);")
    return lines


def storage_stimulus(module, ports, work, cycles):
    """Random values on every input in every cycle."""
    return ["  task drive;", "    begin", *random_inputs(ports), "    end", "  endtask"]


def ctx_ctrl_stimulus(module, ports, work, cycles):
    """Frames through one context as its engine runs them: alloc_i while the context is idle,
    a word announced at a time up to the frame's limit, updates and the last one once it is
    ready, and free_i once it is done. Admission records and updates are random, and half the
    frames are shorter than the window."""
    expected = {"alloc_i", "admit_i", "win_ann_i", "apply_i", "last_i", "apply_data_i", "free_i"}
    inputs = {name for direction, name, _ in ports
              if direction == "input" and name not in ("clk_i", "rst_ni")}
    if inputs != expected:
        raise ValueError(f"inputs of {module} differ from those the stimulus drives: "
                         f"{', '.join(sorted(inputs ^ expected))}")
    layout, _, constants = package_layout(parent_sources(module), "lgs_parse_admit_t", ["len"],
                                          ["WindowBytes", "BufWordBytes"], work)
    low, size = layout["len"]
    window, word = constants["WindowBytes"], constants["BufWordBytes"]
    return [
        "  integer need = 0;",
        "  integer got = 0;",
        "  integer length;",
        "  task drive;",
        "    begin",
        *random_inputs(ports, held=expected - {"admit_i", "apply_data_i"}),
        "      alloc_i = 1'b0;",
        "      win_ann_i = 1'b0;",
        "      apply_i = 1'b0;",
        "      last_i = 1'b0;",
        "      free_i = 1'b0;",
        "      if (active_o === 1'b0) begin",
        "        if (($random(seed) & 3) == 0) begin",
        "          alloc_i = 1'b1;",
        f"          if ($random(seed) & 1) admit_i[{low}+:{size}] = 1 + {{$random(seed)}} % "
        f"{window};",
        f"          length = admit_i[{low}+:{size}];",
        "",
        "          // an empty frame never becomes ready, so none is sent",
        "          if (length == 0) begin",
        "            length = 1;",
        f"            admit_i[{low}+:{size}] = 1;",
        "          end",
        f"          need = ((length > {window} ? {window} : length) + {word - 1}) / {word};",
        "          got = 0;",
        "        end",
        "      end else if (done_o === 1'b1) begin",
        "        free_i = ($random(seed) & 3) == 0;",
        "      end else if (ready_o === 1'b1) begin",
        "        apply_i = $random(seed);",
        "        last_i = ($random(seed) & 7) == 0;",
        "      end else if (active_o === 1'b1 && got < need) begin",
        "        win_ann_i = $random(seed);",
        "        got = got + win_ann_i;",
        "      end",
        "    end",
        "  endtask",
    ]


def stage_out_slice_stimulus(module, ports, work, cycles):
    """Random inputs with slice_i held at the slice that holds the first control result
    word, so that the control result path is written too."""
    _, _, constants = package_layout(parent_sources(module), "", [],
                                     ["CtrlResultW0", "OutSliceCnts"], work)
    slice_index = constants["CtrlResultW0"] // constants["OutSliceCnts"]
    return ["  task drive;", "    begin", *random_inputs(ports, held=("slice_i",)),
            f"      slice_i = {slice_index};", "    end", "  endtask"]


def finish_slice_stimulus(module, ports, work, cycles):
    """Random results, captured from one context at a time in half the cycles, because the
    offer leaf raises at most one capture."""
    width = next(width for _, name, width in ports if name == "capture_i")
    return ["  task drive;", "    begin", *random_inputs(ports, held=("capture_i",)),
            f"      capture_i = {width}'d0;",
            f"      if ($random(seed) & 1) capture_i[{{$random(seed)}} % {width}] = 1'b1;",
            "    end", "  endtask"]


# Stimulus of each storage leaf, a task drive as for the parents; the others take
# storage_stimulus.
STORAGE_STIMULUS = {"lgs_parse_ctx_ctrl": ctx_ctrl_stimulus,
                    "lgs_parse_finish_slice": finish_slice_stimulus,
                    "lgs_stage_out_slice": stage_out_slice_stimulus}


def storage_testbench(module, ports, data, cycles, stimulus, reference=True):
    """Inputs are unknown while reset is asserted and set by the stimulus after it. With
    reference, the leaf's RTL runs beside the netlist on the same inputs and every output must
    equal the RTL's from the first cycle after reset. An output outside data must be known
    then, and a bit of data may be unknown only while the RTL's bit has never been known."""
    lines = ["`timescale 1ns/1ps", "module tb;", "  reg clk_i = 1'b0;", "  reg rst_ni = 1'b0;"]
    widths = {name: width for _, name, width in ports}
    for direction, name, width in ports:
        if name in ("clk_i", "rst_ni"):
            continue
        lines.append(f"  {'reg' if direction == 'input' else 'wire'} [{width - 1}:0] {name};")
        if reference and direction == "output":
            lines.append(f"  wire [{width - 1}:0] reference_{name};")
    for name in data:
        lines += [f"  reg [{widths[name] - 1}:0] {kind}_{name} = 0;"
                  for kind in ("known", "ones", "zeros")]
    connections = ",\n".join(f"      .{name}({name})" for _, name, _ in ports)
    lines.append(f"  {module} dut (\n{connections}\n  );")
    if reference:
        connections = ",\n".join(
            f"      .{name}({'reference_' if direction == 'output' else ''}{name})"
            for direction, name, _ in ports)
        lines.append(f"  {module}__reference reference (\n{connections}\n  );")
    lines += ["  integer cycle;", "  integer index;", "  integer seed = 1;",
              "  integer fails = 0;", "  integer differ = 0;", "  integer lost = 0;",
              "  reg unknown;"]
    lines.append("  always #0.5 clk_i = ~clk_i;")
    lines += stimulus
    inputs = [(name, width) for direction, name, width in ports
              if direction == "input" and name not in ("clk_i", "rst_ni")]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    lines.append("  initial begin")
    lines += [f"    {name} = {width}'bx;" for name, width in inputs]
    lines += [
        f"    for (cycle = {1 - RESET_CYCLES}; cycle <= {cycles}; cycle = cycle + 1) begin",
        "      @(negedge clk_i);",
        "      if (cycle >= 1) begin",
    ]
    for name, width in outputs:
        if reference:
            lines += [
                f"        if ({name} !== reference_{name}) begin",
                f'          if (differ < 20) $display("differ %s in cycle %0d: %h against %h", '
                f'"{name}", cycle, {name}, reference_{name});',
                "          differ = differ + 1;",
                "        end",
            ]
        if name not in data:
            lines += [
                f"        if (^{name} === 1'bx) begin",
                f'          if (fails < 20) $display("unknown %s in cycle %0d", "{name}", '
                "cycle);",
                "          fails = fails + 1;",
                "        end",
            ]
            continue
        source = f"reference_{name}" if reference else name
        lines += [
            "        unknown = 1'b0;",
            f"        for (index = 0; index < {width}; index = index + 1) begin",
            f"          if ({source}[index] !== 1'bx) known_{name}[index] = 1'b1;",
            f"          else if (known_{name}[index]) unknown = 1'b1;",
            f"          if ({name}[index] === 1'b1) ones_{name}[index] = 1'b1;",
            f"          if ({name}[index] === 1'b0) zeros_{name}[index] = 1'b1;",
            "        end",
            "        if (unknown) begin",
            f'          if (lost < 20) $display("lost %s in cycle %0d", "{name}", cycle);',
            "          lost = lost + 1;",
            "        end",
        ]
    lines += [
        "      end",
        "      if (cycle == 0) rst_ni = 1'b1;",
        "      if (cycle >= 0) drive;",
        "    end",
    ]
    lines += [f'    $display("toggled {name} %b", ones_{name} & zeros_{name});' for name in data]
    lines += [
        f'    $display("checked %0d outputs, %0d unknown samples, %0d differing samples, '
        f'%0d lost samples", {len(outputs)}, fails, differ, lost);',
        "    $finish;",
        "  end",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def storage_check(module, netlist, ports, rows, cycles):
    """The netlist beside the leaf's own RTL on the leaf's stimulus. Every output must equal
    the RTL's, outputs outside the rows must be known, a data bit may be unknown only while
    the RTL's has never been known, and every data bit must be seen at both values."""
    work = BUILD / module / "rtl"
    work.mkdir(parents=True, exist_ok=True)
    try:
        reference, _ = elaborate_parent(module, module, work, reference=True)
        _, reference_ports = read_ports(reference)
    except ValueError as error:
        return False, f"RTL not elaborated: {error}"
    if sorted(reference_ports) != sorted(ports):
        strays = sorted({name for _, name, _ in set(reference_ports) ^ set(ports)})
        return False, f"ports of the netlist and the RTL differ in {', '.join(strays[:5])}"
    data = [name for name, _, _, _, _ in rows]
    try:
        stimulus = STORAGE_STIMULUS.get(module, storage_stimulus)(module, ports, work, cycles)
        stimulus_legal(module, storage_testbench(module, ports, data, cycles, stimulus,
                                                 reference=False), work)
    except ValueError as error:
        return False, f"stimulus of {module}: {error}"
    (work / "tb.v").write_text(storage_testbench(module, ports, data, cycles, stimulus))
    failed = icarus_build(work, [netlist, reference], "RTL's")
    if failed:
        return False, failed
    run = subprocess.run(["vvp", "-n", str(work / "tb.vvp")], capture_output=True, text=True)
    (work / "run.log").write_text(run.stdout + run.stderr)
    summary = re.search(r"checked (\d+) outputs, (\d+) unknown samples, (\d+) differing "
                        r"samples, (\d+) lost samples", run.stdout)
    if run.returncode != 0 or not summary:
        return False, "simulation beside the RTL did not finish, see run.log"
    toggled = dict(re.findall(r"^toggled (\w+) ([01]+)$", run.stdout, re.M))
    unknown, differ, lost = (int(summary.group(index)) for index in (2, 3, 4))
    text = (f"beside its RTL in {cycles} cycles: {differ} samples differing from the RTL, "
            f"{unknown} unknown samples of other outputs, {lost} samples with data unknown "
            f"after the RTL's was known")
    passed = unknown == 0 and differ == 0 and lost == 0
    for name, valid, parent, _, _ in rows:
        width = next(width for _, port, width in ports if port == name)
        both = toggled.get(name, "").count("1")
        text += (f"; {both} of {width} bits of {name} seen at both values (qualified by "
                 f"{valid} of {parent})")
        if both < width:
            passed = False
    first = [line for line in run.stdout.splitlines()
             if line.startswith(("unknown", "differ", "lost"))]
    if first:
        text += "; first: " + ", ".join(first[:3])
    return passed, text


def module_sources():
    """The RTL file of every module."""
    found = {}
    for path in sorted(RTL.rglob("*.sv")):
        for name in re.findall(r"^module\s+(\w+)", path.read_text(), re.M):
            found[name] = path
    return found


def rtl_text(path):
    return re.sub(r"//[^\n]*", "", path.read_text())


def instances_of(text, known):
    """(module, instance, connections) of every instance in a module's text whose module is
    one of known."""
    names = "|".join(sorted(known, key=len, reverse=True))
    pattern = rf"^\s*({names})\b\s*(?:#\s*\([^;]*?\))?\s*(\w+)\s*\((.*?)\);"
    return re.findall(pattern, text, re.M | re.S)


def holds(module, leaf, sources, depth=0):
    if module == leaf:
        return True
    if module not in sources or depth > 8:
        return False
    return any(holds(child, leaf, sources, depth + 1)
               for child, _, _ in instances_of(rtl_text(sources[module]), sources))


def enclosed_rows(module, ports):
    """Rows of ENCLOSED for the module, after checking them against the RTL: the sibling's
    valid and select must be outputs that drive a net of the unit, the carried net must be
    declared and driven by the child that holds the leaf, and the unit's other children must be
    exactly those that UNIT_MODELS models. Raises ValueError on a stale row."""
    outputs = {name for direction, name, _ in ports if direction == "output"}
    sources = module_sources()
    rows = []
    for data, unit, valid, select, carried, reason in ENCLOSED.get(module, []):
        if data not in outputs:
            raise ValueError(f"qualified output {data} is not an output of the netlist")
        if unit not in sources:
            raise ValueError(f"no RTL of {unit}, the unit named for {data}")
        if unit not in UNIT_MODELS:
            raise ValueError(f"no models of the other children of {unit}")
        text = rtl_text(sources[unit])
        children = instances_of(text, sources)
        nets, kept = {}, set()
        for role, path in (("valid", valid), ("select", select)):
            instance, _, port = path.partition(".")
            found = [(kind, body) for kind, name, body in children if name == instance]
            if len(found) != 1:
                raise ValueError(f"{unit} has no instance {instance}")
            kind, body = found[0]
            header = re.search(rf"^module\s+{kind}\b.*?^\);", rtl_text(sources[kind]),
                               re.M | re.S)
            if not header or not re.search(rf"^\s*output\b[^;]*?\b{port}\s*,?\s*$",
                                           header.group(0), re.M):
                raise ValueError(f"{kind} has no output {port}")
            connection = re.search(rf"\.{port}\s*\(\s*(\w+)\s*\)", body)
            if not connection:
                raise ValueError(f"{port} of {instance} drives no net of {unit}")
            nets[role] = connection.group(1)
            kept.add(kind)
        if not re.search(rf"^[^;()]*\b{carried}\s*;", text, re.M):
            raise ValueError(f"{unit} declares no net {carried}")
        holders = [(kind, body) for kind, _, body in children if holds(kind, module, sources)]
        if not holders:
            raise ValueError(f"{unit} holds no instance of {module}")
        if not any(re.search(rf"\.\w+\s*\(\s*{carried}\b", body) for _, body in holders):
            raise ValueError(f"no child of {unit} that holds {module} drives {carried}")
        kept |= {kind for kind, _ in holders}
        modelled = set(UNIT_MODELS[unit][0])
        others = {kind for kind, _, _ in children} - kept
        if others != modelled:
            raise ValueError(f"the models of {unit} differ from its other children in "
                             f"{', '.join(sorted(others ^ modelled))}")
        rows.append({"data": data, "unit": unit, "label": valid, "valid": nets["valid"],
                     "select": nets["select"], "carried": carried, "reason": reason,
                     "modelled": sorted(modelled)})
    return rows


def parse_models(unit, ports, work):
    """Engines that take frames of random results and offer them to the reorder stores, each
    after a random delay of up to 15 cycles, so that the stores are written out of order. A
    port takes a new frame only while fewer than the store depth of its frames are unreleased,
    as dispatch allows. An engine drops its offer once it sees it taken and holds the result
    through the write that follows. The other children drive zeros."""
    sources = parent_sources(unit)
    offer, offer_width, constants = package_layout(
        sources, "lgs_parse_offer_t", ["valid", "port", "seq"],
        ["NumEngines", "NumPorts", "ReorderDepth", "SlotPkt", "SlotDrop", "SlotPunt"], work)
    result, result_width, _ = package_layout(sources, "lgs_parse_result_t", ["kind"], [], work)
    engines, count, depth = (constants[name] for name in ("NumEngines", "NumPorts",
                                                          "ReorderDepth"))
    kinds = [constants[name] for name in ("SlotPkt", "SlotDrop", "SlotPunt")]
    taken = re.search(r"\.taken_i\s*\(\s*(\w+)", rtl_text(module_sources()[unit]))
    if not taken:
        raise ValueError(f"{unit} connects no taken_i of its engines")
    valid_bit, (port_low, port_size), (seq_low, seq_size) = (
        offer["valid"][0], offer["port"], offer["seq"])
    kind_low, kind_size = result["kind"]

    # kind bits that every result the stores accept holds at one value
    held = {}
    for bit in range(kind_size):
        values = {(kind >> bit) & 1 for kind in kinds}
        if len(values) == 1:
            held[kind_low + bit] = (f"kind[{bit}] is {values.pop()} in every frame the store "
                                    f"accepts, by WriteFrame_A")

    slot = f"engine*{offer_width}"
    lines = [
        f"  reg [{engines * offer_width - 1}:0] offers = 0;",
        f"  reg [{engines * result_width - 1}:0] results = 0;",
        f"  reg [{result_width - 1}:0] result;",
        f"  wire [{engines - 1}:0] engine_taken = dut.{taken.group(1)};",
        f"  integer issued [0:{count - 1}];",
        f"  integer released [0:{count - 1}];",
        f"  integer delay [0:{engines - 1}];",
        f"  reg [{engines - 1}:0] claimed = 0;",
        "  integer engine;",
        "  integer port;",
        "  initial begin",
        f"    for (port = 0; port < {count}; port = port + 1) begin",
        "      issued[port] = 0;",
        "      released[port] = 0;",
        "    end",
        "  end",
        "  task drive;",
        "    begin",
        *random_inputs(ports),
        "      if (probe_valid === 1'b1) released[probe_select] = released[probe_select] + 1;",
        f"      for (engine = 0; engine < {engines}; engine = engine + 1) begin",
        f"        if (offers[{slot} + {valid_bit}]) begin",
        "          if (engine_taken[engine] === 1'b1) begin",
        f"            offers[{slot} + {valid_bit}] = 1'b0;",
        "            claimed[engine] = 1'b0;",
        "          end",
        "        end else if (claimed[engine]) begin",
        "          if (delay[engine] == 0) begin",
        f"            offers[{slot} + {valid_bit}] = 1'b1;",
        f"            for (index = 0; index < {result_width}; index = index + 1)",
        "              result[index] = $random(seed);",
        "            case ({$random(seed)} % 3)",
        *[f"              {index}: result[{kind_low}+:{kind_size}] = {kind};"
          for index, kind in enumerate(kinds)],
        "            endcase",
        f"            results[engine*{result_width}+:{result_width}] = result;",
        "          end else begin",
        "            delay[engine] = delay[engine] - 1;",
        "          end",
        "        end else begin",
        f"          port = {{$random(seed)}} % {count};",
        f"          if (issued[port] - released[port] < {depth}) begin",
        "            claimed[engine] = 1'b1;",
        "            delay[engine] = {$random(seed)} % 16;",
        f"            offers[{slot} + {port_low}+:{port_size}] = port;",
        f"            offers[{slot} + {seq_low}+:{seq_size}] = issued[port];",
        "            issued[port] = issued[port] + 1;",
        "          end",
        "        end",
        "      end",
        "    end",
        "  endtask",
    ]
    models = {"lgs_parse_engine": {
        "offer_o": f"tb.offers[engine_i*{offer_width} +: {offer_width}]",
        "result_o": f"tb.results[engine_i*{result_width} +: {result_width}]",
    }}
    return models, lines, held


# Children of a unit of ENCLOSED that the check replaces by testbench models, and the function
# that gives their outputs, the stimulus (a task drive, as for the parents) and the bits of the
# carried entry that the models hold at one value, with the reason.
UNIT_MODELS = {
    "lgs_parse": (("lgs_parse_engine", "lgs_parse_tcam", "lgs_parse_dispatch", "lgs_parse_fetch",
                   "lgs_parse_arbiter", "lgs_parse_csum"), parse_models),
}


def model_stubs(boxes, elaborated, modelled, models):
    """Verilog of each modelled child from its black box, with every parameter that an instance
    sets and every output driven by the model's expression or zero."""
    text, parent = boxes.read_text(), elaborated.read_text()
    lines = []
    for module in modelled:
        found = re.search(rf"^module\s+{module}\s*\((.*?)\);(.*?)^endmodule", text, re.M | re.S)
        if not found:
            raise ValueError(f"no black box of {module}")
        header, body = found.groups()
        params = set()
        for block in re.findall(rf"^\s*{module}\s*#\s*\((.*?)\)\s*(?:\\\S+|\w+)\s*\(", parent,
                                re.M | re.S):
            params.update(re.findall(r"\.(\w+)\s*\(", block))
        lines.append(f"module {module} ({' '.join(header.split())});")
        lines += [f"  parameter {name} = 0;" for name in sorted(params)]
        outputs = []
        for direction, width, name in re.findall(r"^\s*(input|output)\s*(\[\d+:\d+\])?\s*(\w+);",
                                                 body, re.M):
            lines.append(f"  {direction} {width} {name};".replace("  ;", ";"))
            if direction == "output":
                outputs.append(name)
        drives = models.get(module, {})
        if set(drives) - set(outputs):
            strays = sorted(set(drives) - set(outputs))
            raise ValueError(f"{module} has no output {', '.join(strays)}")
        lines += [f"  assign {name} = {drives.get(name, '0')};" for name in outputs]
        lines.append("endmodule")
    return "\n".join(lines) + "\n"


def unit_testbench(unit, ports, row, widths, cycles, stimulus, reference=True):
    """Inputs are unknown while reset is asserted and set by the unit's stimulus after it. The
    valid must be known from the first cycle of reset, and while it is high the select and the
    entry of the carried net that it names are sampled bit by bit. With reference, the unit's
    RTL runs beside it, and the valid and, while it is high, the select and the entry must
    equal the RTL's."""
    valid, select, carried = row["valid"], row["select"], row["carried"]
    select_width, carried_width = widths[select], widths[carried]
    entry = carried_width >> select_width
    lines = ["`timescale 1ns/1ps", "module tb;", "  reg clk_i = 1'b0;", "  reg rst_ni = 1'b0;"]
    for direction, name, width in ports:
        if name in ("clk_i", "rst_ni"):
            continue
        lines.append(f"  {'reg' if direction == 'input' else 'wire'} [{width - 1}:0] {name};")
        if reference and direction == "output":
            lines.append(f"  wire [{width - 1}:0] reference_{name};")
    connections = ",\n".join(f"      .{name}({name})" for _, name, _ in ports)
    lines.append(f"  {unit} dut (\n{connections}\n  );")
    sides = [("dut", "")]
    if reference:
        connections = ",\n".join(
            f"      .{name}({'reference_' if direction == 'output' else ''}{name})"
            for direction, name, _ in ports)
        lines.append(f"  {unit}__reference reference (\n{connections}\n  );")
        sides.append(("reference", "reference_"))
    for side, prefix in sides:
        lines += [
            f"  wire {prefix}probe_valid = {side}.{valid};",
            f"  wire [{select_width - 1}:0] {prefix}probe_select = {side}.{select};",
            f"  wire [{carried_width - 1}:0] {prefix}probe_carried = {side}.{carried};",
            f"  wire [{entry - 1}:0] {prefix}probe_entry = "
            f"{prefix}probe_carried[{prefix}probe_select*{entry} +: {entry}];",
        ]
    lines += [f"  integer high_{valid} = 0;",
              *[f"  reg [{entry - 1}:0] {kind}_{carried} = 0;"
                for kind in ("seen", "ones", "zeros")],
              "  integer cycle;", "  integer index;", "  integer seed = 1;",
              "  integer fails = 0;", "  integer differ = 0;", "  reg unknown;",
              "  integer wrong;", f"  integer last = {cycles};",
              "  always #0.5 clk_i = ~clk_i;"]
    lines += stimulus

    def compare(name, label, indent):
        if not reference:
            return []
        pad = " " * indent
        return [
            f"{pad}if ({name} !== reference_{name}) begin",
            f'{pad}  if (differ < 20) $display("differ %s in cycle %0d: %h against %h", '
            f'"{label}", cycle, {name}, reference_{name});',
            f"{pad}  differ = differ + 1;",
            f"{pad}end",
        ]

    inputs = [(name, width) for direction, name, width in ports
              if direction == "input" and name not in ("clk_i", "rst_ni")]
    lines.append("  initial begin")
    lines.append('    if ($value$plusargs("last=%d", last)) $display("last cycle %0d", last);')
    lines += [f"    {name} = {width}'bx;" for name, width in inputs]
    lines += [
        f"    for (cycle = {1 - RESET_CYCLES}; cycle <= last; cycle = cycle + 1) begin",
        "      @(negedge clk_i);",
        "      if (probe_valid === 1'bx) begin",
        f'        if (fails < 20) $display("unknown %s in cycle %0d", "{valid}", cycle);',
        "        fails = fails + 1;",
        "      end",
        *compare("probe_valid", valid, 6),
        "      if (cycle >= 1 && probe_valid === 1'b1) begin",
        f"        high_{valid} = high_{valid} + 1;",
        "        unknown = ^probe_select === 1'bx;",
        f"        for (index = 0; index < {entry}; index = index + 1) begin",
        f"          if (probe_entry[index] === 1'b1) ones_{carried}[index] = 1'b1;",
        f"          else if (probe_entry[index] === 1'b0) zeros_{carried}[index] = 1'b1;",
        "          else begin",
        f"            seen_{carried}[index] = 1'b1;",
        "            unknown = 1'b1;",
        "          end",
        "        end",
        "        if (unknown) begin",
        f'          if (fails < 20) $display("unknown %s while %s in cycle %0d", "{carried}", '
        f'"{valid}", cycle);',
        "          fails = fails + 1;",
        "        end",
        *compare("probe_select", select, 8),
    ]
    if reference:
        lines += [
            "        if (probe_entry !== reference_probe_entry) begin",
            f"          for (index = {entry - 1}; index >= 0; index = index - 1)",
            "            if (probe_entry[index] !== reference_probe_entry[index]) wrong = index;",
            f'          if (differ < 20) $display("differ %s in cycle %0d from bit %0d", '
            f'"{carried}", cycle, wrong);',
            "          differ = differ + 1;",
            "        end",
        ]
    lines += [
        "      end",
        "      if (cycle == 0) rst_ni = 1'b1;",
        "      if (cycle >= 0) drive;",
        "    end",
        f'    $display("high {valid} %0d", high_{valid});',
        f'    $display("seen {carried} %b", seen_{carried});',
        f'    $display("toggled {carried} %b", ones_{carried} & zeros_{carried});',
        '    $display("checked 2 outputs, %0d unknown samples, %0d differing samples", fails, '
        "differ);",
        "    $finish;",
        "  end",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def enclosed_check(module, netlist, ports, row, cycles):
    """The unit's RTL around the netlist, beside the unit's RTL alone, with the same models in
    place of its other children. The row is checked only if its valid was high, the leaf's
    data, driven unknown in a second run, reached every bit of the selected entry while it was
    high, and every bit of the entry but those the models hold was seen at both values."""
    unit, data, modelled = row["unit"], row["data"], row["modelled"]
    valid, select, carried = row["valid"], row["select"], row["carried"]
    work = BUILD / module / unit
    work.mkdir(parents=True, exist_ok=True)
    try:
        unit_netlist, instances = elaborate_parent(unit, module, work, blackboxes=modelled)
        unit_module, unit_ports = read_ports(unit_netlist)
        reference, _ = elaborate_parent(unit, module, work, reference=True,
                                        blackboxes=modelled)
        _, reference_ports = read_ports(reference)
    except ValueError as error:
        return False, f"unit not elaborated: {error}"
    if unit_module != unit or reference_ports != unit_ports:
        return False, f"the elaborated {unit} and its reference differ in name or ports"
    widths = {}
    for net in (valid, select, carried):
        found = [re.search(rf"^\s*wire\s*(?:\[(\d+):(\d+)\])?\s*{net}\s*;", path.read_text(),
                           re.M) for path in (unit_netlist, reference)]
        if not all(found) or found[0].groups() != found[1].groups():
            return False, f"{net} is not one net of both elaborations of {unit}"
        msb, lsb = found[0].groups()
        widths[net] = abs(int(msb) - int(lsb)) + 1 if msb else 1
    if widths[valid] != 1 or widths[carried] % (1 << widths[select]):
        return False, (f"{carried} of {widths[carried]} bits is no array indexed by {select} "
                       f"of {widths[select]} bits, or {valid} is not one bit")
    entry = widths[carried] >> widths[select]
    (work / f"{module}.v").write_text(leaf_shell(module, ports, [data]))
    (work / f"{module}__netlist.v").write_text(
        re.sub(rf"^(\s*module\s+)\\?{module}\b", rf"\g<1>{module}__netlist",
               netlist.read_text(), count=1, flags=re.M))
    try:
        models, stimulus, held = UNIT_MODELS[unit][1](unit, unit_ports, work)
        (work / "models.v").write_text(model_stubs(work / "parent_boxes.v", unit_netlist,
                                                   modelled, models))
    except ValueError as error:
        return False, f"models of {unit}: {error}"
    legal_sources = [path for path in parent_sources(unit) if path.stem not in modelled]
    try:
        stimulus_legal(unit, unit_testbench(unit, unit_ports, row, widths, cycles, stimulus,
                                            reference=False), work,
                       legal_sources + [work / "models.v"])
    except ValueError as error:
        return False, f"stimulus of {unit}: {error}"
    (work / "tb.v").write_text(unit_testbench(unit, unit_ports, row, widths, cycles, stimulus))
    failed = icarus_build(work, [unit_netlist, reference, work / "models.v", work / f"{module}.v",
                                 work / f"{module}__netlist.v"], "unit's")
    if failed:
        return False, failed
    # The run with the data unknown only shows which bits it reaches, which the first
    # releases already do, so it stops early to save the netlist simulation.
    try:
        high, seen, _, samples, differ, first = parent_run(work, [], instances)
        _, blind_seen, _, _, _, _ = parent_run(
            work, [f"+blind_{data}", f"+last={BLIND_CYCLES}"], instances)
    except ValueError as error:
        return False, str(error)
    toggled = re.search(rf"^toggled {carried} ([01]+)$", (work / "run.log").read_text(), re.M)
    both = {entry - 1 - index for index, bit in enumerate(toggled.group(1)) if bit == "1"}
    missing = set(range(entry)) - both - set(held)
    text = (f"in {unit} (netlist in {instances} instances, {', '.join(modelled)} modelled): "
            f"{samples} unknown samples and {differ} samples differing from the RTL in {cycles} "
            f"cycles; {row['label']} high in {high[valid]} cycles")
    passed = samples == 0 and differ == 0
    if high[valid] == 0:
        text += f", so {data} was not checked"
        passed = False
    elif blind_seen[carried] < entry:
        text += (f", and {data} driven unknown reached {blind_seen[carried]} of the {entry} bits "
                 f"of the {carried} entry while it was high, so part of the entry was not "
                 f"checked")
        passed = False
    else:
        text += (f", {data} driven unknown in the first {BLIND_CYCLES} cycles reached all "
                 f"{entry} bits of the {carried} entry while it was high, {seen[carried]} of "
                 f"them seen unknown, and {len(both)} seen at both values")
        if held:
            text += f" ({'; '.join(held[bit] for bit in sorted(held))})"
        if missing:
            text += (f", but {len(missing)} other bits were not, first bit {min(missing)}, so a "
                     f"stuck bit of {data} could pass")
            passed = False
    if first:
        text += "; first: " + ", ".join(first[:3])
    return passed, text


def icarus_build(work, sources, other):
    """Compiles tb.v of work with the sources; the reason it failed, or None."""
    compile_cmd = ["iverilog", "-o", str(work / "tb.vvp"), "-s", "tb", str(work / "tb.v"),
                   *map(str, sources), str(MACROS), *map(str, cell_models())]
    built = subprocess.run(compile_cmd, capture_output=True, text=True)
    errors = [line for line in built.stderr.splitlines() if "sorry: ifnone" not in line]
    if built.returncode != 0:
        return "compile failed: " + " | ".join(errors[:5])
    # Icarus pads or cuts a port of the wrong width with a warning only.
    widths = [line for line in errors if re.search(r"expects \d+ bit", line)]
    if widths:
        return f"ports of the netlist differ in width from the {other}: " + widths[0]
    return None


def leaf_check(module, netlist, ports, checked, cycles):
    """Unknown samples of the leaf's own testbench, and the first of them."""
    work = BUILD / module
    work.mkdir(parents=True, exist_ok=True)
    (work / "tb.v").write_text(testbench(module, ports, checked, cycles))
    failed = icarus_build(work, [netlist], "testbench's")
    if failed:
        raise ValueError(failed)
    run = subprocess.run(["vvp", "-n", str(work / "tb.vvp")], capture_output=True, text=True)
    (work / "run.log").write_text(run.stdout + run.stderr)
    summary = re.search(r"checked (\d+) outputs, (\d+) unknown samples", run.stdout)
    if run.returncode != 0 or not summary or int(summary.group(1)) != len(checked):
        raise ValueError("simulation did not finish, see run.log")
    unknown = [line for line in run.stdout.splitlines() if line.startswith("unknown")]
    return int(summary.group(2)), unknown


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
    try:
        storage = qualified_outputs(module, ports, STORAGE)
    except ValueError as error:
        return module, False, f"stale row of STORAGE: {error}"
    try:
        enclosed = enclosed_rows(module, ports)
    except ValueError as error:
        return module, False, f"stale row of ENCLOSED: {error}"
    parents = sorted({parent for _, _, parent, _, _ in qualified if parent})
    names = [row[0] for row in qualified + storage] + [row["data"] for row in enclosed]
    twice = {name for name in names if names.count(name) > 1}
    if twice:
        return module, False, f"{', '.join(sorted(twice))} in more than one table"
    parent_rows = list(qualified)
    qualified += storage
    qualified += [(row["data"], row["label"], row["unit"], (row["carried"],), row["reason"])
                  for row in enclosed]
    control, defined, gated, flushed, left, parent_bits = checks(ports, unreset, qualified)
    checked = control + defined + gated + flushed
    if not checked and not parents and not storage and not enclosed:
        return module, False, (f"no output checked, {left} output bits hold unreset state or "
                               f"RAM data and no valid of the leaf qualifies them")
    passed, parts, unknown = True, [], []
    if checked:
        try:
            samples, unknown = leaf_check(module, netlist, ports, checked, cycles)
        except ValueError as error:
            return module, False, str(error)
        passed = samples == 0
        text = (f"{len(control)} control outputs, {len(defined)} other outputs with bits set "
                f"by reset alone")
        if gated:
            text += f", {len(gated)} data outputs checked while their valid is high"
        if flushed:
            text += f", {len(flushed)} outputs after a flush with known inputs"
        text += f", {samples} unknown samples in {cycles} cycles after reset"
        parts.append(text)
    else:
        parts.append("no output checked in the leaf alone")
    parts[-1] += (f"; {left} output bits hold unreset state or RAM data in their fan-in")
    for data, valid, parent, _, _ in qualified:
        if parent:
            parts[-1] += (f", {parent_bits[data]} of them in {data}, qualified by {valid} of "
                          f"{parent}")
    if unknown:
        parts[-1] += "; first: " + ", ".join(unknown[:3])
    for parent in parents:
        rows = [row for row in parent_rows if row[2] == parent]
        parent_passed, text = parent_check(module, netlist, ports, rows, cycles)
        passed = passed and parent_passed
        parts.append(text)
    if storage:
        storage_passed, text = storage_check(module, netlist, ports, storage, cycles)
        passed = passed and storage_passed
        parts.append(text)
    for row in enclosed:
        enclosed_passed, text = enclosed_check(module, netlist, ports, row, cycles)
        passed = passed and enclosed_passed
        parts.append(text)
    return module, passed, "; ".join(parts)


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
