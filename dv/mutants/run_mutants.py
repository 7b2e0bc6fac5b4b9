"""Apply each mutant of the enabled units to a copy of the tree and run its test.

A mutant is killed when its test fails with a built simulator (a cycle
watchdog or an assertion counts). A build error or a wall-clock time-out
is not a kill. Any survivor that is neither waived nor listed in proved.txt fails the run;
prove.py runs the proofs of the listed ones. Every row of regressions.tsv must be killed.
Row ids given on the command line run only those rows.
"""

import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
WORK = Path(os.environ.get("LGS_BUILD", ROOT / "build")).resolve() / "mutants"
TIMEOUT = int(os.environ.get("LGS_MUTANT_TIMEOUT", "1500"))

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


def mutated_text(row, text):
    """The text with the row's line replaced, or None when the line is gone."""
    lines = text.splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved; it must still be there exactly once
        found = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(found) != 1:
            return None
        index = found[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    return "".join(lines)


def run_one(row):
    start = time.monotonic()
    outcome = mutate_and_test(row)
    return row["id"], (outcome, time.monotonic() - start)


def test_args(row):
    """The pytest arguments of the row's test, and the cocotb cases named by case=."""
    words = row["test"].split()
    cases = [w[len("case="):] for w in words if w.startswith("case=")]
    return [w for w in words if not w.startswith("case=")], ",".join(cases)


def mutate_and_test(row):
    tree = WORK / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for item in ("rtl", "dv"):
        shutil.copytree(ROOT / item, tree / item, ignore=shutil.ignore_patterns("__pycache__"))
    source = tree / row["file"]
    text = mutated_text(row, source.read_text())
    if text is None:
        return "line gone"
    source.write_text(text)
    args, cases = test_args(row)
    env = dict(os.environ, LGS_BUILD=str(tree / "build"), LGS_MUTATED=row["file"])
    if cases:
        env["LGS_TESTCASE"] = cases
    try:
        proc = subprocess.run(
            [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", *args],
            cwd=tree, env=env, capture_output=True, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return "timeout"
    log = proc.stdout + proc.stderr
    (tree / "pytest.log").write_text(log)
    if proc.returncode == 0:
        return "survived"
    built = [p for p in (tree / "build").glob("*/*")
             if p.is_file() and not p.suffix and os.access(p, os.X_OK)]
    if not built:
        return "build error"
    return "killed"


def failed_cases(row):
    """The test cases that failed in the row's run, as its pytest log names them."""
    log = WORK / row["id"] / "pytest.log"
    text = log.read_text() if log.exists() else ""
    found = re.findall(r"^E +AssertionError: (\S+): \d+ of \d+ tests failed: (.+)$", text, re.M)
    return ", ".join(f"{module}.{name}" for module, names in found for name in names.split(", "))


def table(name):
    with (HERE / name).open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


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
    jobs = int(os.environ.get("LGS_MUTANT_JOBS", "3"))
    order = sorted(drawn + regressions,
                   key=lambda r: FIRST.index(r["unit"]) if r["unit"] in FIRST else len(FIRST))
    with ThreadPoolExecutor(jobs) as pool:
        results = dict(pool.map(run_one, order))

    bad = 0
    for row in drawn:
        outcome, seconds = results[row["id"]]
        note = ""
        if outcome in ("line gone", "build error"):
            note = " (row to be removed from the table)"
        elif outcome != "killed":
            if outcome == "survived" and row["id"] in waived:
                note = f" (waived: {waived[row['id']]})"
            elif outcome == "survived" and row["id"] in proved:
                note = " (proved equivalent by prove.py)"
            else:
                bad += 1
        print(f'{row["id"]} {row["unit"]:9} {row["file"]}:{row["line"]} {outcome}{note} {seconds:.0f} s')
    if drawn:
        print(f"mutants: {len(drawn) - bad} ok, {bad} not killed")

    # a regression row that is not killed, also one that no longer applies, fails the run
    missed = 0
    for row in regressions:
        outcome, seconds = results[row["id"]]
        missed += outcome != "killed"
        note = f" by {failed_cases(row)}" if outcome == "killed" else ""
        print(f'{row["id"]} {row["kind"]:13} {row["file"]}:{row["line"]} {outcome}{note} {seconds:.0f} s')
    if regressions:
        print(f"regressions: {len(regressions) - missed} killed, {missed} not killed")
    return 1 if bad or missed else 0


if __name__ == "__main__":
    sys.exit(main(set(sys.argv[1:])))
