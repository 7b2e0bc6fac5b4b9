"""Lint every unit of the rtl/*.f lists on its own, and lgs_top over stubs of the units.

Verilator -Wall runs once per unit and distinct parameter set of the shipped builds that
reaches it. The top is linted with each unit replaced by a stub of its ports, because a flat
lint of the whole top takes 15 to 22 GB. Slang reads the whole top flat at each build.
Usage: run.py [--jobs N] [--tool verilator|slang]... [--only PATTERN]
"""

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
LINT = RTL / "lint"
BUILD = Path(os.environ.get("LGS_BUILD", ROOT / "build"))
WORK = (BUILD if BUILD.is_absolute() else ROOT / BUILD) / "lint"
TOP = "lgs_top"

# shipped builds: the ends of every parameter range, and the default
BUILDS = [
    {"NUM_STAGES": 1, "EXACT_DEPTH": 256, "TCAM_ENTRIES": 16, "SALU_DEPTH": 256},
    {"NUM_STAGES": 8, "EXACT_DEPTH": 1024, "TCAM_ENTRIES": 128, "SALU_DEPTH": 4096},
    {"NUM_STAGES": 12, "EXACT_DEPTH": 4096, "TCAM_ENTRIES": 256, "SALU_DEPTH": 16384},
]

# Parts of a unit that no build parameter reaches are linted once on their own, and the unit
# at each of its parameter sets over port stubs of them.
PARTS = {"lgs_stage": ["lgs_xbar_hash"], "lgs_parse": ["lgs_parse_engine", "lgs_parse_tcam"]}

# a unit this size takes Verilator about 3 GB; jobs are limited by the free memory
MEMORY_PER_JOB = 3 << 30


def read_filelist(path, nested=True):
    out = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            if nested:
                out += read_filelist(ROOT / line[3:].strip())
        elif not line.startswith("+"):
            out.append(ROOT / line)
    return list(dict.fromkeys(out))


def module_names(path):
    return re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)


def parameters(path, module):
    """Names of the value parameters of module, from its header."""
    return re.findall(r"\bparameter\s+int\s+unsigned\s+([A-Z_]+)", module_header(path, module))


def module_header(path, module):
    """The text from 'module' to the semicolon after its port list."""
    text = path.read_text()
    # parentheses in line comments are blanked for the count
    code = re.sub(r"//[^\n]*", lambda match: " " * len(match.group(0)), text)
    start = re.search(rf"^\s*module\s+{module}\b", code, re.MULTILINE).start()
    depth = 0
    lists = 0
    for i in range(start, len(code)):
        if code[i] == "(":
            depth += 1
        elif code[i] == ")":
            depth -= 1
            if depth == 0:
                lists += 1
        elif code[i] == ";" and depth == 0 and lists:
            return text[start:i + 1]
    raise ValueError(f"no port list for {module} in {path}")


def units():
    """(name, top module, sources) of every unit; lgs_common's modules are units of their own."""
    out = []
    for filelist in sorted(RTL.glob("*.f")):
        name = filelist.stem
        sources = read_filelist(filelist)
        if name == TOP:
            continue
        tops = [(m, s) for s in sources for m in module_names(s) if m == name]
        if tops:
            for part in PARTS.get(name, []):
                source = next(s for s in sources if part in module_names(s))
                out.append((part, source, sources[:sources.index(source) + 1]))
            out.append((name, tops[0][1], sources))
            continue
        for source in sources:
            for module in module_names(source):
                out.append((module, source, sources[:sources.index(source) + 1]))
    return out


def write_stub(path, module, stub_dir):
    header = module_header(path, module)
    includes = re.findall(r'^`include\s+"[^"]+"', path.read_text(), re.MULTILINE)
    stub = stub_dir / f"{module}.sv"
    stub.write_text("\n".join(includes + [header, "endmodule", ""]))
    return stub


def top_sources(unit_list, stub_dir):
    """Sources of lgs_top with every unit of its own list replaced by a stub."""
    sources = read_filelist(RTL / f"{TOP}.f")
    stubbed = set()
    stubs = []
    for name, top, unit_sources in unit_list:
        if not (RTL / f"{name}.f").exists() or top not in sources:
            continue
        stubs.append(write_stub(top, name, stub_dir))
        stubbed |= {s for s in unit_sources if not s.stem.endswith("_pkg")
                    and s not in read_filelist(RTL / "lgs_common.f")}
    return [s for s in sources if s not in stubbed] + stubs


def distinct_sets(names):
    sets = []
    for build in BUILDS:
        chosen = {k: v for k, v in build.items() if k in names}
        if chosen not in sets:
            sets.append(chosen)
    return sets


def run(job):
    label, command = job
    start = time.monotonic()
    log = WORK / (re.sub(r"[^\w.=-]+", "_", label) + ".log")
    with open(log, "w") as out:
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, cwd=ROOT)
        _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    seconds = time.monotonic() - start
    peak = usage.ru_maxrss / (1 << 20)
    cpu = usage.ru_utime + usage.ru_stime
    return label, process.returncode, seconds, cpu, peak, log


def jobs_default():
    cores = os.cpu_count() or 1
    available = 0
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            available = int(line.split()[1]) * 1024
    return max(1, min(cores // 2, available // MEMORY_PER_JOB))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=0)
    parser.add_argument("--tool", action="append", choices=["verilator", "slang"])
    parser.add_argument("--only", help="runs whose label matches this pattern")
    args = parser.parse_args()
    tools = args.tool or ["slang", "verilator"]
    jobs = args.jobs or jobs_default()
    stub_dir = WORK / "stubs"
    stub_dir.mkdir(parents=True, exist_ok=True)
    include = f"-I{RTL / 'include'}"
    unit_list = units()

    work = []
    if "slang" in tools:
        files = [str(s) for s in read_filelist(RTL / f"{TOP}.f")]
        for build in BUILDS:
            values = [f"-G{k}={v}" for k, v in build.items()]
            label = f"slang {TOP} " + " ".join(f"{k}={v}" for k, v in build.items())
            work.append((label, ["slang", "-q", "--error-limit", "20", include, "--top", TOP,
                                 *values, *files]))
    if "verilator" in tools:
        lint = ["verilator", "--lint-only", "-Wall", include, str(LINT / "lgs.vlt")]
        paths = {module: top for module, top, _ in unit_list}
        for module, top, sources in unit_list:
            parts = PARTS.get(module, [])
            stubs = [write_stub(paths[part], part, stub_dir) for part in parts]
            sources = [s for s in sources if s not in {paths[part] for part in parts}] + stubs
            # a part or a unit over stubs leaves some constants of its package unread
            split = parts or any(module in names for names in PARTS.values())
            waivers = [str(LINT / "lgs_stub.vlt")] if split else []
            for chosen in distinct_sets(parameters(top, module)):
                values = [f"-G{k}={v}" for k, v in chosen.items()]
                label = f"verilator {module} " + " ".join(f"{k}={v}" for k, v in chosen.items())
                work.append((label.strip(), [*lint, *waivers, *map(str, sources), "--top-module",
                                             module, *values]))
        sources = top_sources(unit_list, stub_dir)
        for build in BUILDS:
            values = [f"-G{k}={v}" for k, v in build.items()]
            label = f"verilator {TOP} " + " ".join(f"{k}={v}" for k, v in build.items())
            work.append((label, [*lint, str(LINT / "lgs_stub.vlt"), *map(str, sources),
                                 "--top-module", TOP, *values]))

    if args.only:
        work = [job for job in work if re.search(args.only, job[0])]
    print(f"{len(work)} lint runs, {jobs} at a time")
    failed = 0
    with ThreadPoolExecutor(jobs) as pool:
        for label, code, seconds, cpu, peak, log in pool.map(run, work):
            verdict = "ok" if code == 0 else "FAILED"
            print(f"{label}: {verdict}, {seconds:.0f} s ({cpu:.0f} s CPU), {peak:.2f} GB peak",
                  flush=True)
            if code:
                failed += 1
                print(log.read_text()[-4000:])
    print(f"lint: {len(work) - failed} of {len(work)} runs passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
