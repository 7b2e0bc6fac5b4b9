#!/usr/bin/env python3
"""A top-level test with leaf netlists in place of their RTL, in Verilator."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import sim  # noqa: E402
from common import BUILDS, TB, TB_PUBLIC  # noqa: E402

MACROS = Path(__file__).resolve().parent / "lgs_gl_macros.v"
LIBRARIES = ["AO_RVT_SS_nldm_211120.lib.gz", "INVBUF_RVT_SS_nldm_220122.lib.gz",
             "OA_RVT_SS_nldm_211120.lib.gz", "SEQ_RVT_SS_nldm_220123.lib",
             "SIMPLE_RVT_SS_nldm_211120.lib.gz"]

# Leaves that a build does not hold at their layout parameters, with the reason. Their
# netlists are still compiled in, and the check fails if an instance takes one after all.
LEFT_OUT = {
    "top_s2": {
        "lgs_ctrl_host": "laid out at the parameters of the eight-stage default build, "
                         "and the two-stage build has two stages and other array sizes",
        "lgs_ctrl_engine": "laid out at the parameters of the eight-stage default build, "
                           "and the two-stage build has two stages and other array sizes",
        "lgs_tcam": "laid out at 16 entries, and the two-stage build has 128",
        "lgs_salu": "laid out at depth 256, and the two-stage build has depth 1,024",
    },
}


def cell_models(work):
    """Verilog of the standard cells from their Liberty functions, since Verilator takes no UDPs."""
    models = work / "asap7_cells.v"
    if not models.exists():
        lib_dir = Path(os.environ["FLOW_HOME"]) / "platforms/asap7/lib/NLDM"
        libs = " ".join(str(lib_dir / f"asap7sc7p5t_{name}") for name in LIBRARIES)
        work.mkdir(parents=True, exist_ok=True)
        subprocess.run(["yosys", "-q", "-p", f"read_liberty -ignore_miss_func {libs}; "
                        f"write_verilog -noattr {models}.tmp"], check=True)
        Path(f"{models}.tmp").rename(models)
    return models


def netlist_ports(netlist):
    """(name, width) of the netlist's ports in header order; exits on a port that the header
    and the declarations do not agree on."""
    text = re.sub(r"\(\*.*?\*\)|//[^\n]*|/\*.*?\*/", " ", netlist.read_text(), flags=re.S)
    header = re.search(r"^\s*module\s+(?:\\\S+\s|\w+)\s*\((.*?)\)\s*;", text, re.M | re.S)
    if not header:
        sys.exit(f"{netlist}: no port list in the module header")
    names = [name.strip() for name in header.group(1).split(",") if name.strip()]
    widths = {}
    for statement in text[header.end():].split("endmodule")[0].split(";"):
        declaration = re.fullmatch(r"\s*(input|output|inout)\b\s*(?:\[(\d+):(\d+)\])?(.*)",
                                   statement, re.S)
        if declaration:
            _, msb, lsb, rest = declaration.groups()
            for name in rest.split(","):
                widths[name.strip()] = abs(int(msb) - int(lsb)) + 1 if msb else 1
    if set(widths) != set(names) or not all(re.fullmatch(r"\w+", name) for name in names):
        sys.exit(f"{netlist}: header and port declarations differ")
    return [(name, widths[name]) for name in names]


def wrap(module, netlist, source, work):
    """A module of the leaf's name that holds the netlist where the instance's parameters are
    those of the layout, and the RTL elsewhere (the netlist and the RTL are renamed). Every
    instance that takes the netlist writes a line to used.txt with the number of its ports
    whose width differs from the RTL's, because Verilator only warns on a width mismatch."""
    text = source.read_text()
    header = re.search(rf"^module\s+{module}\b.*?^\);", text, re.M | re.S)
    if not header:
        sys.exit(f"{source}: no header of {module}")
    uncommented = re.sub(r"//[^\n]*", "", header.group(0))
    params = dict(re.findall(r"\bparameter\s+(?:[\w\s]*?\s)?(\w+)\s*=\s*([^,\n]+?)\s*,?\s*$",
                             uncommented, re.M))
    if len(params) != len(re.findall(r"\bparameter\b", uncommented)):
        sys.exit(f"{source}: parameters of {module} not read")
    rtl_ports = re.findall(r"^\s*(?:input|output|inout)\b[^;]*?(\w+)\s*(?:\[[^\]]*\]\s*)*,?\s*$",
                           uncommented, re.M)
    ports = netlist_ports(netlist)
    if sorted(rtl_ports) != sorted(name for name, _ in ports):
        differ = sorted(set(rtl_ports) ^ {name for name, _ in ports})
        sys.exit(f"{module}: ports of the netlist and the RTL differ in {', '.join(differ[:5])}")
    laid_out = sim.config_params(module)
    unknown = set(laid_out) - set(params)
    if unknown:
        sys.exit(f"{module}: syn/config.mk gives parameters it lacks: {', '.join(sorted(unknown))}")
    mismatches = " + ".join(f"int'($bits({name}) != {width})" for name, width in ports)
    connections = ",\n".join(f"        .{name}({name})" for name, _ in ports)
    netlist_lines = [
        "    initial begin",
        "      int file;",
        f"      file = $fopen(\"{work / 'used.txt'}\", \"a\");",
        f"      $fdisplay(file, \"{module} %m %0d\", {mismatches});",
        "      $fclose(file);",
        "    end",
        f"    {module}__netlist u_netlist (\n{connections}\n    );",
    ]
    lines = ["`include \"lgs_assert.svh\"", "", header.group(0), ""]
    if params:
        match = " && ".join(f"({name} == ({laid_out.get(name, default)}))"
                            for name, default in params.items())
        overrides = ",\n".join(f"        .{name}({name})" for name in params)
        lines += [f"  if ({match}) begin : g_netlist", *netlist_lines,
                  "  end else begin : g_rtl",
                  f"    {module}__rtl #(\n{overrides}\n    ) u_rtl (.*);",
                  "  end"]
    else:
        lines += [line[2:] for line in netlist_lines]
    lines += ["", "endmodule"]
    work.mkdir(parents=True, exist_ok=True)
    shell = work / f"{module}.sv"
    shell.write_text("\n".join(lines) + "\n")
    renamed_netlist = work / f"{module}__netlist.v"
    renamed_netlist.write_text(re.sub(rf"^module\s+\\?{module}\b", f"module {module}__netlist",
                                      netlist.read_text(), flags=re.M))
    files = [shell, renamed_netlist]
    if params:
        renamed_rtl = work / f"{module}__rtl.sv"
        renamed_rtl.write_text(re.sub(rf"^module\s+{module}\b", f"module {module}__rtl", text,
                                      flags=re.M))
        files.append(renamed_rtl)
    return files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlists", nargs="+", type=Path)
    parser.add_argument("--build", default="top_s2")
    parser.add_argument("--test", default="tb_e2e")
    parser.add_argument("--testcase", default="ecmp_program")
    args = parser.parse_args()

    # a listed known failure would pass the run whatever the netlists do
    if f"{args.test}.{args.testcase}" in sim.known_failures():
        sys.exit(f"{args.test}.{args.testcase} is a known failure and cannot check the netlists")

    replaced, absent = {}, []
    for netlist in args.netlists:
        if not netlist.is_file():
            print(f"{netlist}: missing")
            absent.append(netlist)
            continue
        modules = re.findall(r"^\s*module\s+(\\\S+|\w+)", netlist.read_text(), re.M)
        if len(modules) != 1:
            sys.exit(f"{netlist}: expected one module, found {len(modules)}")
        # an escaped name of plain characters is the same identifier (\name and name)
        if re.fullmatch(r"\\\w+", modules[0]):
            modules[0] = modules[0][1:]
        if modules[0] in replaced:
            sys.exit(f"{netlist}: a second netlist of {modules[0]}")
        replaced[modules[0]] = netlist.resolve()
    if not replaced:
        sys.exit("no netlist to check")
    rtl = sim.read_filelist("lgs_top.f")
    missing = set(replaced) - {source.stem for source in rtl}
    if missing:
        sys.exit(f"not in the top-level build: {', '.join(sorted(missing))}")
    left_out = LEFT_OUT.get(args.build, {})
    sources = [source for source in rtl if source.stem not in replaced]
    build_name = f"gl_{args.build}"
    models = cell_models(sim.BUILD / build_name)
    rtl_of = {source.stem: source for source in rtl}
    work = sim.BUILD / build_name / "netlists"
    used = work / "used.txt"
    used.unlink(missing_ok=True)
    parameterized = set()
    for module, netlist in replaced.items():
        files = wrap(module, netlist, rtl_of[module], work)
        if len(files) > 2:
            parameterized.add(module)
        sources += files
    sources += [models, MACROS, TB_PUBLIC, TB]
    taken = sorted(module for module in replaced if module not in left_out)
    print(f"{args.test}.{args.testcase} on {args.build} with netlists of {', '.join(taken)}")
    for module in sorted(set(replaced) & set(left_out)):
        print(f"{module}: left out, {left_out[module]}")

    plusargs = [f"+{key}={value}" for key, value in BUILDS[args.build].items()]
    sim.run(toplevel="lgs_tb", filelists=[], test_module=args.test,
            test_dir=ROOT / "dv" / "tests", build_name=build_name,
            parameters=BUILDS[args.build], extra_sources=sources, testcase=args.testcase,
            plusargs=plusargs, private=True, hierarchical=True)

    # A netlist that no instance took was not checked, so it fails unless the build is
    # listed as not holding it, and a listed one must then be RTL in every instance.
    instances = [line.split() for line in used.read_text().splitlines()] if used.exists() else []
    failed = [f"{netlist}: missing" for netlist in absent]
    for module in sorted(replaced):
        taking = [line for line in instances if line[0] == module]
        widths = sum(int(line[2]) for line in taking)
        rest = ", RTL in the others" if module in parameterized else ""
        print(f"{module}: netlist in {len(taking)} instances{rest}")
        if widths:
            failed.append(f"{module}: {widths} ports differ in width from the RTL")
        if module in left_out and taking:
            failed.append(f"{module}: listed as left out, but {len(taking)} instances take its "
                          f"netlist")
        elif module not in left_out and not taking:
            failed.append(f"{module}: no instance of the build takes its netlist")
    if failed:
        sys.exit("\n".join(failed))
    print("pass")


if __name__ == "__main__":
    main()
