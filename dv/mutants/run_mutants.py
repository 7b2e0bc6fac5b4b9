"""Apply each mutant of the enabled units to a copy of the tree and run its test.

A mutant is killed when its test fails with a built simulator: a failed cocotb
test (the cycle watchdog counts) or an assertion of the RTL. A build error, a
simulator crash or a wall-clock time-out is never a kill and fails the run, as
does a row whose line is gone. Every test is first run on the unchanged RTL and
must pass there. Any survivor that is neither waived nor listed in proved.txt
fails the run; prove.py runs the proofs of the listed ones. Every row of
regressions.tsv must be killed. Row ids given on the command line run only
those rows.
"""

import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
WORK = Path(os.environ.get("LGS_BUILD", ROOT / "build")).resolve() / "mutants"
TIMEOUT = int(os.environ.get("LGS_MUTANT_TIMEOUT", "1500"))
# a test on the unchanged RTL builds from nothing and may wait for another test's build
BASE_TIMEOUT = int(os.environ.get("LGS_MUTANT_RTL_TIMEOUT", "3600"))
JOBS = int(os.environ.get("LGS_MUTANT_JOBS", "2"))

# units whose test builds take longest start first, so that no long mutant is
# left running alone at the end
FIRST = ["stage", "parse", "deparse", "ctrl", "exact", "stateful"]


def listed(name):
    path = HERE / name
    if not path.exists():
        return {}
    out = {}
    for line in path.read_text().splitlines():
        line = line.split("#")[0].strip()
        if line:
            key, _, reason = line.partition(" ")
            out[key] = reason.strip()
    return out


def table(name):
    with (HERE / name).open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def locate(row, lines):
    """Index of the row's line, found by its old text, and why not when it cannot be."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index, ""
    found = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if not found:
        return None, "line gone"
    if len(found) > 1:
        return None, "line moved and its old text is on lines " + ", ".join(str(i + 1) for i in found)
    return found[0], ""


def mutated_text(row, text):
    """The text with the row's line replaced, the line number used, and the reason when it fails."""
    lines = text.splitlines(keepends=True)
    index, reason = locate(row, lines)
    if index is None:
        return None, None, reason
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    return "".join(lines), index + 1, ""


def test_args(row):
    """The pytest arguments of the row's test, and the cocotb cases named by case=."""
    words = row["test"].split()
    cases = [w[len("case="):] for w in words if w.startswith("case=")]
    return [w for w in words if not w.startswith("case=")], ",".join(cases)


def copy_tree(tree, keep_builds=False):
    """A copy of rtl/ and dv/. Kept builds are used again only if their sources are unchanged."""
    if keep_builds:
        for item in ("rtl", "dv"):
            shutil.rmtree(tree / item, ignore_errors=True)
    else:
        shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True, exist_ok=True)
    for item in ("rtl", "dv"):
        shutil.copytree(ROOT / item, tree / item, ignore=shutil.ignore_patterns("__pycache__"))


def environment(tree, cases, mutated=None):
    env = dict(os.environ, LGS_BUILD=str(tree / "build"))
    env.pop("LGS_TESTCASE", None)
    env.pop("LGS_MUTATED", None)
    if cases:
        env["LGS_TESTCASE"] = cases
    if mutated:
        env["LGS_MUTATED"] = mutated
    # the copies differ from the RTL in one line, so most of their C++ compiles
    # to objects already built for the unchanged RTL or an earlier mutant
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_DIR=str(WORK / "ccache"), CCACHE_BASEDIR=str(WORK),
                   CCACHE_NOHASHDIR="1", CCACHE_MAXSIZE="8G")
    return env


def run_pytest(tree, args, env, log_name="pytest.log", timeout=TIMEOUT):
    """Return code (None on time-out), wall seconds and CPU seconds of one pytest run."""
    start = time.monotonic()
    with (tree / log_name).open("w") as log:
        proc = subprocess.Popen(
            [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", *args],
            cwd=tree, env=env, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() - start > timeout:
                os.killpg(proc.pid, signal.SIGKILL)
                _, status, usage = os.wait4(proc.pid, 0)
                status = None
                break
            time.sleep(1)
    cpu = usage.ru_utime + usage.ru_stime
    code = None if status is None else os.waitstatus_to_exitcode(status)
    return code, time.monotonic() - start, cpu


def verdict(tree, code, log_name="pytest.log"):
    """Outcome of one run and its detail: the failed cases or assertions of a kill."""
    text = (tree / log_name).read_text()
    if code is None:
        return "timeout", ""
    if code == 0:
        if not re.search(r"\b\d+ passed\b", text):
            return "no test ran", ""
        return "passed", ""
    # a build is stamped only when it has finished
    builds = [p for p in (tree / "build").glob("*") if p.is_dir() and p.name != "coverage"]
    if any(not (p / "build.stamp").exists() for p in builds):
        return "build error", ""
    cases = re.findall(r"^E +AssertionError: (\S+): \d+ of \d+ tests failed: (.+)$", text, re.M)
    names = [f"{module}.{name}" for module, found in cases for name in found.split(", ")]
    # an assertion stops the simulator before cocotb can record its case
    asserted = re.findall(r"%Error: [^\n]*?: ([A-Za-z]\w*_A)\b", text)
    names += [f"assertion {name}" for name in dict.fromkeys(asserted)]
    if names:
        return "failed", ", ".join(names)
    return "crash", ""


def baseline(spec):
    """Run one test on the unchanged RTL, in one tree shared by every test, so that tests of
    one build build it once. Its objects are left for the mutants' copies to reuse."""
    args, cases = spec
    tree = WORK / "rtl"
    log_name = re.sub(r"[^\w.-]+", "_", " ".join(args + [cases]))[-120:] + ".log"
    code, wall, cpu = run_pytest(tree, args, environment(tree, cases), log_name, BASE_TIMEOUT)
    outcome, detail = verdict(tree, code, log_name)
    print(f'RTL {" ".join(args)}{" case=" + cases if cases else ""} {outcome} {wall:.0f} s', flush=True)
    return spec, (outcome, detail, wall, cpu)


def mutant(row):
    tree = WORK / row["id"]
    copy_tree(tree)
    source = tree / row["file"]
    text, line, reason = mutated_text(row, source.read_text())
    if text is None:
        return row["id"], (reason, "", None, 0.0, 0.0)
    source.write_text(text)
    args, cases = test_args(row)
    code, wall, cpu = run_pytest(tree, args, environment(tree, cases, mutated=row["file"]))
    outcome, detail = verdict(tree, code)
    outcome = {"passed": "survived", "failed": "killed"}.get(outcome, outcome)
    print(f'{row["id"]} {outcome} {detail} {wall:.0f} s', flush=True)
    return row["id"], (outcome, detail, line, wall, cpu)


def main(selected):
    enabled = listed("enabled.txt")
    waived = listed("waived.txt")
    proved = listed("proved.txt")
    drawn = [r for r in table("mutants.tsv") if r["unit"] in enabled]
    regressions = table("regressions.tsv")
    if selected:
        drawn = [r for r in drawn if r["id"] in selected]
        regressions = [r for r in regressions if r["id"] in selected]
        if not drawn and not regressions:
            print("no row selected")
            return 1
    elif not drawn:
        print("no unit enabled for mutants")
        return 1
    if not shutil.which("ccache"):
        print("ccache not found: every mutant compiles all of its C++")
    WORK.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    rows = sorted(drawn + regressions,
                  key=lambda r: FIRST.index(r["unit"]) if r["unit"] in FIRST else len(FIRST))
    specs = list(dict.fromkeys(tuple((tuple(a), c)) for a, c in map(test_args, rows)))
    specs = [(list(a), c) for a, c in specs]
    copy_tree(WORK / "rtl", keep_builds=True)
    with ThreadPoolExecutor(JOBS) as pool:
        base = {(tuple(s[0]), s[1]): r for s, r in pool.map(baseline, specs)}
    with ThreadPoolExecutor(JOBS) as pool:
        results = dict(pool.map(mutant, rows))
    wall = time.monotonic() - start

    print()
    bad = 0
    for spec, (outcome, detail, seconds, cpu) in base.items():
        ok = outcome == "passed"
        bad += not ok
        print(f'RTL {" ".join(spec[0])}{" case=" + spec[1] if spec[1] else ""} '
              f'{"passed" if ok else outcome + " " + detail + " (no kill of its rows counts)"} '
              f'{seconds:.0f} s, {cpu:.0f} s CPU')

    def line_of(row, outcome, detail, line, seconds, cpu):
        rtl_ok = base[(tuple(test_args(row)[0]), test_args(row)[1])][0] == "passed"
        moved = f" (now line {line})" if line and line != int(row["line"]) else ""
        by = f" by {detail}" if outcome == "killed" else ""
        return rtl_ok, f'{row["file"]}:{row["line"]}{moved} {outcome}{by}', f"{seconds:.0f} s, {cpu:.0f} s CPU"

    missed = 0
    for row in drawn:
        outcome, detail, line, seconds, cpu = results[row["id"]]
        rtl_ok, text, cost = line_of(row, outcome, detail, line, seconds, cpu)
        note = ""
        if outcome == "killed" and rtl_ok:
            pass
        elif outcome == "survived" and row["id"] in waived:
            note = f" (waived: {waived[row['id']]})"
        elif outcome == "survived" and row["id"] in proved:
            note = " (proved equivalent by prove.py)"
        elif outcome in ("line gone", "build error"):
            note = " (FAILS: the row must leave the table)"
            missed += 1
        else:
            note = " (FAILS)" if rtl_ok else " (FAILS: its test fails on the RTL)"
            missed += 1
        print(f'{row["id"]} {row["unit"]:9} {text}{note} {cost}')
    if drawn:
        print(f"mutants: {len(drawn) - missed} ok, {missed} not killed")

    # a regression row that is not killed, also one that no longer applies, fails the run
    escaped = 0
    for row in regressions:
        outcome, detail, line, seconds, cpu = results[row["id"]]
        rtl_ok, text, cost = line_of(row, outcome, detail, line, seconds, cpu)
        fails = outcome != "killed" or not rtl_ok
        escaped += fails
        print(f'{row["id"]} {row["kind"]:13} {text}{" (FAILS)" if fails else ""} {cost}')
    if regressions:
        print(f"regressions: {len(regressions) - escaped} killed, {escaped} not killed")

    cpu = sum(r[3] for r in base.values()) + sum(r[4] for r in results.values())
    print(f"total: {wall:.0f} s wall, {cpu:.0f} s CPU, {JOBS} rows at a time")
    return 1 if bad or missed or escaped else 0


if __name__ == "__main__":
    sys.exit(main(set(sys.argv[1:])))
