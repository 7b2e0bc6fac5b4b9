"""Verilator build and cocotb run shared by every testbench."""

import fcntl
import hashlib
import os
import re
import resource
import shutil
import time
from dataclasses import dataclass
from xml.etree import ElementTree
from pathlib import Path

import cocotb_tools.config
import cocotb_tools.runner as runner_module
from cocotb_tools.runner import Verilator, get_results

ROOT = Path(__file__).resolve().parents[1]
BUILD = Path(os.environ.get("LGS_BUILD", ROOT / "build")).resolve()
RTL = Path(os.environ.get("LGS_RTL", ROOT / "rtl")).resolve()

SIM_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "--output-split",
    "20000",
]

# The settle and constructor code (the Slow files) runs once at start-up and is
# left unoptimized, as Verilator's own makefile does; in a top-level build it is
# nearly half of the C++. GCC spends about half of its -O1 time on the alias
# queries of value numbering and dead store elimination over the very long
# functions of the model, so both are capped. The parser's coverage build then
# compiled in a third less processor time and simulated no slower.
MAKE_VARS = ["OPT_FAST=-O1 --param=dse-max-alias-queries-per-store=16 "
             "--param=sccvn-max-alias-queries-per-access=100",
             "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]


def cache_vars():
    """make variables that let every build compile the Verilator and cocotb runtime once.

    The runtime objects of one coverage setting are the same in every build, and ccache hands
    them from the first build to the others. The mutant runs set a cache of their own.
    """
    if "OBJCACHE" in os.environ or not shutil.which("ccache"):
        return []
    return ["OBJCACHE=ccache", f"CCACHE_DIR={BUILD / 'ccache'}", f"CCACHE_BASEDIR={BUILD}",
            "CCACHE_NOHASHDIR=1", "CCACHE_MAXSIZE=4G"]


# With LGS_COVERAGE=1 every build carries line, branch and cover-statement coverage, and every
# run writes its own data file for make coverage to merge.
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVERAGE_DATA = BUILD / "coverage" / "data"
COVERAGE_BINDS = ROOT / "dv" / "coverage"


def record_time(kind, name, start, cpu_start):
    """Append the wall and processor time of one build or run to times.tsv of the build folder."""
    cpu = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = cpu.ru_utime + cpu.ru_stime - cpu_start
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / "times.tsv", "a") as log:
        log.write(f"{kind}\t{name}\t{time.monotonic() - start:.1f}\t{cpu:.1f}\n")


def children_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def coverage_on():
    return os.environ.get("LGS_COVERAGE", "0") == "1"


# cocotb's main runs the final blocks before it writes the coverage data. The final block of a
# hierarchical block deletes that block's model, so the data of the separately verilated stage
# would be read from freed memory, which gives wrong counts or a crash at exit. Coverage builds
# therefore use a copy of the main that writes the data first.
MAIN_FINAL = "    top->final();\n\n    wrap_up();\n"
MAIN_WRITE_FIRST = "    wrap_up();\n\n    top->final();\n"


def coverage_main(build_dir):
    """cocotb's Verilator main with the coverage data written ahead of the final blocks."""
    source = Path(cocotb_tools.config.share_dir) / "lib" / "verilator" / "verilator.cpp"
    text = source.read_text()
    assert text.count(MAIN_FINAL) == 1, f"{source}: final and coverage write not found in the expected order"
    main = Path(build_dir) / "verilator_main.cpp"
    text = text.replace(MAIN_FINAL, MAIN_WRITE_FIRST)
    if not main.exists() or main.read_text() != text:
        main.write_text(text)
    return main


class _Verilator(Verilator):
    """cocotb's Verilator runner, with the optimization levels given to make."""

    def _build_command(self):
        cmds = super()._build_command()
        if coverage_on():
            cocotb_main = str(Path(cocotb_tools.config.share_dir) / "lib" / "verilator" / "verilator.cpp")
            assert cmds[0].count(cocotb_main) == 1, "cocotb's Verilator main not in the build command"
            cmds[0] = [str(coverage_main(self.build_dir)) if arg == cocotb_main else arg for arg in cmds[0]]
        cmds[-1] = [*cmds[-1], *MAKE_VARS, *cache_vars()]
        return cmds


def config_params(unit):
    """Parameters a unit is laid out with, from the layout or synthesis lists of syn/config.mk."""
    text = (ROOT / "syn" / "config.mk").read_text()
    for prefix in ("LAYOUT_PARAMS_", "PARAMS_"):
        match = re.search(rf"^{prefix}{unit}\s*=\s*(.*)$", text, re.M)
        if match:
            words = match.group(1).split()
            return dict(zip(words[::2], words[1::2]))
    return {}


def read_filelist(name):
    """Sources of rtl/<name>.f, with nested -f lists expanded."""
    out = []
    for line in (RTL / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            out += read_filelist(Path(line[3:].strip()).name)
        elif not line.startswith("+"):
            out.append(RTL.parent / line)
    return out


def build(toplevel, filelists, build_name, parameters=None, extra_sources=(), private=False,
          hierarchical=False):
    """Build the simulator of build_name unless the same sources are already built there.

    With private set, only the signals that a control file in extra_sources makes public are
    visible to the testbench (besides arrays marked public in the RTL and the decoder signals
    of dv/sim.vlt), which makes a large build run several times faster.

    With hierarchical set, the blocks of dv/hier.vlt are verilated once each as separate
    models, which every instance then shares.
    """
    # compile jobs at a time; the C++ is split into more, smaller files than that to keep
    # the memory of each compile low
    jobs = int(os.environ.get("LGS_BUILD_JOBS", "4"))
    runner_module.MAX_PARALLEL_BUILD_JOBS = jobs
    build_args = SIM_ARGS + (["--no-public-flat-rw"] if private else [])
    if coverage_on():
        build_args = build_args + COVERAGE_ARGS
    sources = [ROOT / "dv" / "sim.vlt"]
    build_dir = BUILD / build_name
    if hierarchical:
        # Without a parameter file, Verilator 5.052 ignores the models of parameterized blocks in
        # the top-level run and verilates the blocks there again, flat.
        # Any file turns the lookup on, so an empty one is given.
        params_file = build_dir / "hier_params.sv"
        build_args = build_args + ["--hierarchical", "--hierarchical-params-file", str(params_file)]
        sources.append(ROOT / "dv" / "hier.vlt")
    for f in filelists:
        sources += read_filelist(f)
    sources += [Path(s) for s in extra_sources]
    if coverage_on():
        # The cover points of the test plan are bound into every unit that the build compiles,
        # except inside the separately verilated stage of a hierarchical build, whose points
        # the stage's own testbench measures.
        inside = set(read_filelist("lgs_stage.f")) - set(read_filelist("lgs_common.f")) \
            if hierarchical else set()
        sources += [COVERAGE_BINDS / f"{Path(s).stem}_cover.sv" for s in sources
                    if (COVERAGE_BINDS / f"{Path(s).stem}_cover.sv").exists()
                    and Path(s) not in inside]
    sources = list(dict.fromkeys(sources))

    # a mutant run skips the builds that cannot reach the mutated file
    mutated = os.environ.get("LGS_MUTATED")
    if mutated:
        compiled = {Path(s).resolve() for s in sources + sorted((RTL / "include").glob("*"))}
        if (RTL.parent / mutated).resolve() not in compiled:
            import pytest

            pytest.skip(f"{build_name} does not compile {mutated}")

    build_dir.mkdir(parents=True, exist_ok=True)
    if hierarchical:
        params_file.touch()
    runner = _Verilator()

    # one build per source state; parallel test processes share it
    digest = hashlib.sha256(repr((toplevel, sorted((parameters or {}).items()), build_args,
                                  MAKE_VARS, coverage_on() and MAIN_WRITE_FIRST)).encode())
    for source in sources + sorted((RTL / "include").glob("*")):
        digest.update(Path(source).read_bytes())
    stamp = build_dir / "build.stamp"
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not (stamp.exists() and stamp.read_text() == digest.hexdigest() and (build_dir / toplevel).exists()):
            stamp.unlink(missing_ok=True)
            (build_dir / "Vtop__hierMkArgs.f").unlink(missing_ok=True)
            start, cpu_start = time.monotonic(), children_cpu()
            runner.build(
                sources=sources,
                includes=[RTL / "include"],
                hdl_toplevel=toplevel,
                parameters=parameters or {},
                build_args=build_args + ["-j", str(jobs), "--output-groups", "16"],
                build_dir=build_dir,
                timescale=("1ns", "1ps"),
            )
            record_time("build", build_name, start, cpu_start)
            stamp.write_text(digest.hexdigest())
        fcntl.flock(lock, fcntl.LOCK_UN)
    return runner, build_dir


def run(toplevel, filelists, test_module, test_dir, build_name, parameters=None,
        extra_sources=(), seed=1, testcase=None, plusargs=(), private=False, hierarchical=False):
    """Build once per build_name, run test_module, fail on any failed test."""
    # a mutant run may name the test cases that must catch it; every run without them is skipped
    selected = os.environ.get("LGS_TESTCASE")
    if selected:
        import pytest

        source = (Path(test_dir) / f"{test_module}.py").read_text()
        allowed = [testcase] if isinstance(testcase, str) else testcase
        names = [name for name in selected.split(",") if f"def {name}(" in source
                 and (allowed is None or name in allowed)]
        if not names:
            pytest.skip(f"{test_module} does not run {selected}")
        testcase = names

    runner, build_dir = build(toplevel, filelists, build_name, parameters=parameters,
                              extra_sources=extra_sources, private=private,
                              hierarchical=hierarchical)
    cases = "-".join(testcase) if isinstance(testcase, list) else testcase or "all"
    # a long list of cases would pass the file name limit of the results and coverage files,
    # and Verilator hangs when it cannot write its coverage file
    if len(cases) > 80:
        cases = f"{cases[:60]}-{hashlib.sha256(cases.encode()).hexdigest()[:12]}"
    # a mutant run of the combined copy selects its row at run time
    mutant = os.environ.get("LGS_MUTANT")
    if mutant:
        plusargs = [*plusargs, f"+lgs_mutant={mutant}"]
        cases = f"{cases}_{mutant}"
    results = build_dir / f"results_{test_module}_{cases}_{seed}.xml"

    # cocotb's runner selects a named case by suffix, so `latency` would also run every case whose
    # name ends in it; the filter below matches whole names
    names = testcase.split(",") if isinstance(testcase, str) else testcase
    test_filter = None if names is None else r"\.(" + "|".join(re.escape(n.strip()) for n in names) + ")$"
    if coverage_on():
        COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
        data = COVERAGE_DATA / f"{build_name}.{test_module}.{cases}.{seed}.dat"
        plusargs = [*plusargs, f"+verilator+coverage+file+{data}"]
    # the runner exits when a test fails; the results file then says which
    start, cpu_start = time.monotonic(), children_cpu()
    try:
        runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            build_dir=build_dir,
            test_dir=test_dir,
            seed=seed,
            test_filter=test_filter,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs],
            extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(test_dir)]),
                       "LGS_HIER_BLOCKS": " ".join(hier_blocks(build_dir))},
            results_xml=str(results),
        )
        exit_code = 0
    except SystemExit as stop:
        exit_code = stop.code
        if not results.exists():
            raise
    finally:
        record_time("run", f"{build_name} {test_module} {cases}", start, cpu_start)
    total, _ = get_results(results)
    assert total > 0, f"{test_module}: no test ran"
    failed = failed_tests(results)
    assert failed or exit_code == 0, f"{test_module}: simulator exit code {exit_code}"
    waived, unknown = sort_failures(test_module, failed, known_failures())
    for name, reason in waived:
        print(f"known failure: {test_module}.{name}: {reason}")
    assert not unknown, f"{test_module}: {len(unknown)} of {total} tests failed: " + \
        "; ".join(f"{name}: {message.splitlines()[0] if message else 'no message'}" for name, message in unknown)


def hier_blocks(build_dir):
    """module=model pairs of the hierarchical blocks of a build, empty for a flat one.

    The scopes of a block instance sit under a root named after the instance and the model
    (u_stage.lgs_stage_c). Verilator picks the suffix of the model, so a testbench learns the
    name from here.
    """
    args = Path(build_dir) / "Vtop__hierMkArgs.f"
    words = args.read_text().split() if args.exists() else []
    return sorted({"=".join(words[i + 1].split(",")[:2])
                   for i, word in enumerate(words[:-1]) if word == "--hierarchical-block"})


def failed_tests(results_xml):
    """Failed test cases of one cocotb results file, each with the type and message of its failure."""
    tree = ElementTree.parse(results_xml)
    out = {}
    for case in tree.iter("testcase"):
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        if failure is not None:
            out[case.get("name")] = (failure.get("type"), failure.get("message") or "")
    return out


@dataclass
class KnownFailure:
    waived: str
    reason: str


def known_failures(path=ROOT / "dv" / "known_failures.txt"):
    """Test cases of dv/known_failures.txt, each with the message prefix that is waived and the reason.

    A line reads `module.case | message prefix | reason`. These are the known issues of the
    README. Only an assertion whose message starts with the prefix is waived. Any other
    failure of a listed case, an error or a watchdog included, still fails the run.
    """
    out = {}
    for number, line in enumerate(path.read_text().splitlines() if path.exists() else [], 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|", 2)]
        assert len(fields) == 3 and all(fields), f"{path.name}:{number}: not `module.case | prefix | reason`"
        out[fields[0]] = KnownFailure(*fields[1:])
    return out


def sort_failures(test_module, failed, known):
    """(waived, unknown) failures: (name, reason) pairs and (name, message) pairs."""
    waived = []
    unknown = []
    for name, (kind, message) in sorted(failed.items()):
        entry = known.get(f"{test_module}.{name}")
        if entry and kind == "AssertionError" and message.startswith(entry.waived):
            waived.append((name, entry.reason))
        else:
            unknown.append((name, message))
    return waived, unknown


if __name__ == "__main__":
    import sys

    print("\n".join(str(p) for p in dict.fromkeys(s for f in sys.argv[1:] for s in read_filelist(f))))
