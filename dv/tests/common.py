import json
import os
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TB = ROOT / "dv" / "tb" / "lgs_tb.sv"
TB_PUBLIC = ROOT / "dv" / "tb" / "lgs_tb.vlt"

BUILDS = {
    "top_s1": {"NUM_STAGES": 1, "EXACT_DEPTH": 256},
    "top_s2": {"NUM_STAGES": 2, "EXACT_DEPTH": 256, "SALU_DEPTH": 1024},
    "top_s8": {"NUM_STAGES": 8},
    "top_s12": {"NUM_STAGES": 12},
    "top_small": {"NUM_STAGES": 1, "EXACT_DEPTH": 256, "TCAM_ENTRIES": 16, "SALU_DEPTH": 256},
    "top_large": {"NUM_STAGES": 12, "EXACT_DEPTH": 4096, "TCAM_ENTRIES": 256, "SALU_DEPTH": 16384},
}

# The top builds verilate one stage model that every stage instance shares. Verilated flat,
# a build takes about 1.9 GB more for each stage, more than the machine has past eight stages.
HIERARCHICAL = set(BUILDS)


def hierarchical(build):
    """Whether build is verilated hierarchically; LGS_HIERARCHICAL=0 or 1 overrides it."""
    forced = os.environ.get("LGS_HIERARCHICAL")
    return build in HIERARCHICAL if forced is None else forced == "1"


def top_build(build):
    """Arguments of the build of the top-level testbench with the parameters of build."""
    return dict(toplevel="lgs_tb", filelists=["lgs_top.f"], build_name=build,
                parameters=BUILDS[build], extra_sources=[TB_PUBLIC, TB], private=True,
                hierarchical=hierarchical(build))


def run_top(test_module, build, testcase=None, seed=1):
    import sys
    sys.path.insert(0, str(ROOT / "dv"))
    from sim import run

    plusargs = [f"+{k}={v}" for k, v in BUILDS[build].items()]
    run(test_module=test_module, test_dir=Path(__file__).resolve().parent, seed=seed,
        testcase=testcase, plusargs=plusargs, **top_build(build))


def results_path():
    build = Path(os.environ.get("LGS_BUILD", ROOT / "build"))
    if not build.is_absolute():
        build = ROOT / build
    build.mkdir(parents=True, exist_ok=True)
    return build / "results.json"


def record_result(name, values):
    """Merge one target measurement into results.json of the build directory."""
    path = results_path()
    data = json.loads(path.read_text()) if path.exists() else {}
    data[name] = values
    path.write_text(json.dumps(data, indent=2, sort_keys=True) + "\n")


if __name__ == "__main__":
    import sys
    from concurrent.futures import ThreadPoolExecutor

    sys.path.insert(0, str(ROOT / "dv"))
    from sim import build as build_model

    # the named top-level builds side by side, ahead of their tests
    def attempt(name):
        try:
            build_model(**top_build(name))
            return None
        except Exception as error:
            return f"{name}: {error}"

    with ThreadPoolExecutor(len(sys.argv) - 1 or 1) as pool:
        errors = [e for e in pool.map(attempt, sys.argv[1:]) if e]
    print("\n".join(errors))
    sys.exit(1 if errors else 0)
