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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlists", nargs="+", type=Path)
    parser.add_argument("--build", default="top_s2")
    parser.add_argument("--test", default="tb_e2e")
    parser.add_argument("--testcase", default="ecmp_program")
    args = parser.parse_args()

    replaced = {}
    for netlist in args.netlists:
        modules = re.findall(r"^module\s+(\w+)", netlist.read_text(), re.M)
        if len(modules) != 1:
            sys.exit(f"{netlist}: expected one module, found {len(modules)}")
        replaced[modules[0]] = netlist.resolve()
    rtl = sim.read_filelist("lgs_top.f")
    missing = set(replaced) - {source.stem for source in rtl}
    if missing:
        sys.exit(f"not in the top-level build: {', '.join(sorted(missing))}")
    sources = [source for source in rtl if source.stem not in replaced]
    build_name = f"gl_{args.build}"
    models = cell_models(sim.BUILD / build_name)
    sources += [*replaced.values(), models, MACROS, TB_PUBLIC, TB]
    print(f"{args.test}.{args.testcase} on {args.build} with netlists of "
          f"{', '.join(sorted(replaced))}")

    plusargs = [f"+{key}={value}" for key, value in BUILDS[args.build].items()]
    sim.run(toplevel="lgs_tb", filelists=[], test_module=args.test,
            test_dir=ROOT / "dv" / "tests", build_name=build_name,
            parameters=BUILDS[args.build], extra_sources=sources, testcase=args.testcase,
            plusargs=plusargs, private=True, hierarchical=True)
    print("pass")


if __name__ == "__main__":
    main()
