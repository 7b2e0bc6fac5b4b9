"""Prove the mutants of proved.txt equivalent to the RTL at the ports.

Each proof in proofs/ compares the original module with a mutated copy,
renamed with a _mutant suffix so both load into one miter. The mutant is
applied to the copy exactly as run_mutants.py applies it. A proof that fails,
cannot run or leaves its result open fails the run.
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

from run_mutants import listed, mutated_text

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
PROOFS = HERE / "proofs"
WORK = Path(os.environ.get("LGS_BUILD", ROOT / "build")).resolve() / "proofs"
TIMEOUT = int(os.environ.get("LGS_PROOF_TIMEOUT", "3600"))


def mutate(row, source, target):
    text = mutated_text(row, source.read_text())
    if text is None:
        raise RuntimeError("mutated line not found exactly once")

    # the copy becomes a module of its own next to the original
    name = Path(row["file"]).stem
    text, count = re.subn(rf"^module\s+{name}\b", f"module {name}_mutant", text, flags=re.M)
    if count != 1:
        raise RuntimeError(f"module {name} not found in {row['file']}")
    target.write_text(text)


def prove(row, script):
    tree = WORK / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    (tree / "mutant").mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    mutate(row, ROOT / row["file"], tree / "mutant" / Path(row["file"]).name)
    for item in PROOFS.iterdir():
        if item.suffix in (".sby", ".sv"):
            shutil.copy(item, tree / item.name)

    # sby leaves its solvers behind when it is killed alone, so it runs in a
    # session of its own and a time-out ends the whole group
    start = time.monotonic()
    with (tree / "sby.log").open("w") as log:
        proc = subprocess.Popen(["sby", "-f", script], cwd=tree, stdout=log,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            proc.wait(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return "timeout", time.monotonic() - start
    status = tree / Path(script).stem / "status"
    verdict = status.read_text().split()[0] if status.exists() else "ERROR"
    if proc.returncode != 0 and verdict == "PASS":
        verdict = "ERROR"
    return verdict, time.monotonic() - start


def run(key, rows):
    scripts = sorted(PROOFS.glob(f"{key.lower()}_*.sby"))
    if key not in rows or len(scripts) != 1:
        return key, "-", "ERROR (no proof)", 0.0
    try:
        verdict, seconds = prove(rows[key], scripts[0].name)
    except (OSError, RuntimeError) as error:
        verdict, seconds = f"ERROR ({error})", 0.0
    return key, scripts[0].name, verdict, seconds


def main():
    proved = listed("proved.txt")
    with (HERE / "mutants.tsv").open() as handle:
        rows = {r["id"]: r for r in csv.DictReader(handle, delimiter="\t")}
    jobs = int(os.environ.get("LGS_PROOF_JOBS", "1"))
    with ThreadPoolExecutor(jobs) as pool:
        results = list(pool.map(lambda key: run(key, rows), proved))
    bad = 0
    for key, script, verdict, seconds in results:
        if verdict != "PASS":
            bad += 1
        print(f"{key} {script} {verdict} {seconds:.0f} s")
    print(f"proofs: {len(proved) - bad} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
