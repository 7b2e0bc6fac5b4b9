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


def config_params(unit):
    """Parameters a leaf is laid out with, from the layout or synthesis lists of syn/config.mk."""
    text = (ROOT / "syn" / "config.mk").read_text()
    for prefix in ("LAYOUT_PARAMS_", "PARAMS_"):
        match = re.search(rf"^{prefix}{unit}\s*=\s*(.*)$", text, re.M)
        if match:
            words = match.group(1).split()
            return dict(zip(words[::2], words[1::2]))
    return {}


def wrap(module, netlist, source, work):
    """A module of the leaf's name that holds the netlist where the instance's parameters are
    those of the layout, and the RTL elsewhere (the netlist and the RTL are renamed)."""
    text = source.read_text()
    header = re.search(rf"^module\s+{module}\b.*?^\);", text, re.M | re.S)
    if not header:
        sys.exit(f"{source}: no header of {module}")
    params = dict(re.findall(r"\bparameter\s+(?:[\w\s]*?\s)?(\w+)\s*=\s*([^,\n]+?)\s*,?\s*$",
                             header.group(0), re.M))
    if not params:
        return [netlist], True
    laid_out = config_params(module)
    unknown = set(laid_out) - set(params)
    if unknown:
        sys.exit(f"{module}: syn/config.mk gives parameters it lacks: {', '.join(sorted(unknown))}")
    match = " && ".join(f"({name} == ({laid_out.get(name, default)}))"
                        for name, default in params.items())
    ports = re.findall(r"^\s*(?:input|output)\b.*?(\w+)\s*;", netlist.read_text(), re.M)
    overrides = ",\n".join(f"        .{name}({name})" for name in params)
    connections = ",\n".join(f"        .{port}({port})" for port in ports)
    lines = [
        "`include \"lgs_assert.svh\"",
        "",
        header.group(0),
        "",
        f"  if ({match}) begin : g_netlist",
        "    initial begin",
        "      int file;",
        f"      file = $fopen(\"{work / 'used.txt'}\", \"a\");",
        f"      $fdisplay(file, \"{module} %m\");",
        "      $fclose(file);",
        "    end",
        f"    {module}__netlist u_netlist (\n{connections}\n    );",
        "  end else begin : g_rtl",
        f"    {module}__rtl #(\n{overrides}\n    ) u_rtl (.*);",
        "  end",
        "",
        "endmodule",
    ]
    work.mkdir(parents=True, exist_ok=True)
    shell = work / f"{module}.sv"
    shell.write_text("\n".join(lines) + "\n")
    renamed_netlist = work / f"{module}__netlist.v"
    renamed_netlist.write_text(re.sub(rf"^module\s+{module}\b", f"module {module}__netlist",
                                      netlist.read_text(), flags=re.M))
    renamed_rtl = work / f"{module}__rtl.sv"
    renamed_rtl.write_text(re.sub(rf"^module\s+{module}\b", f"module {module}__rtl", text,
                                  flags=re.M))
    return [shell, renamed_netlist, renamed_rtl], False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlists", nargs="+", type=Path)
    parser.add_argument("--build", default="top_s2")
    parser.add_argument("--test", default="tb_e2e")
    parser.add_argument("--testcase", default="ecmp_program")
    args = parser.parse_args()

    replaced, absent = {}, []
    for netlist in args.netlists:
        if not netlist.is_file():
            print(f"{netlist}: missing")
            absent.append(netlist)
            continue
        modules = re.findall(r"^module\s+(\w+)", netlist.read_text(), re.M)
        if len(modules) != 1:
            sys.exit(f"{netlist}: expected one module, found {len(modules)}")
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
    wrapped = []
    for module, netlist in replaced.items():
        files, whole = wrap(module, netlist, rtl_of[module], work)
        if whole and module in left_out:
            sys.exit(f"{module}: listed as left out, but without parameters every instance "
                     f"takes its netlist")
        sources += files
        if not whole:
            wrapped.append(module)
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

    # a leaf laid out at other parameters than the build's is left as RTL, which must not pass
    instances = used.read_text().splitlines() if used.exists() else []
    failed = [f"{netlist}: missing" for netlist in absent]
    for module in wrapped:
        count = sum(1 for line in instances if line.split()[0] == module)
        print(f"{module}: netlist in {count} instances, RTL in the others")
        if module in left_out and count:
            failed.append(f"{module}: listed as left out, but {count} instances take its netlist")
        elif module not in left_out and count == 0:
            failed.append(f"{module}: no instance of the build has the parameters of its layout")
    if failed:
        sys.exit("\n".join(failed))
    print("pass")


if __name__ == "__main__":
    main()
