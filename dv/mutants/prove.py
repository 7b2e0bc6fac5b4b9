"""Prove the mutants of proved.txt equivalent to the RTL with eqy, and run the
miters that back the waivers of waived.txt.

An eqy proof in proofs/ reads the unchanged RTL as gold and a copy with the
row's line replaced by its new text, as on a copy of its own in
run_mutants.py, as gate. A miter in proofs/ is a SymbiYosys task that loads
the original module beside a mutated copy renamed with a _mutant suffix. A proof that fails, cannot run
or leaves its result open fails the run.
"""

import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

from run_mutants import listed, mutated_text

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
PROOFS = HERE / "proofs"
WORK = Path(os.environ.get("LGS_BUILD", ROOT / "build")).resolve() / "proofs"
TIMEOUT = int(os.environ.get("LGS_PROOF_TIMEOUT", "3600"))


def mutated(row, source):
    text, _, reason = mutated_text(row, source.read_text())
    if text is None:
        raise RuntimeError(reason)
    return text


def file_list(rtl, name):
    """Sources of rtl/<name>, nested lists expanded, as absolute paths into the tree rtl."""
    out = []
    for line in (rtl / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("+"):
            continue
        if line.startswith("-f "):
            out += file_list(rtl, Path(line[3:].strip()).name)
        else:
            out.append(str(rtl.parent / line))
    return list(dict.fromkeys(out))


def tree_with_lists(tree):
    """A copy of rtl/ with each file list also written out as absolute paths (<name>.list)."""
    rtl = tree / "rtl"
    shutil.copytree(ROOT / "rtl", rtl)
    for lst in rtl.glob("*.f"):
        (rtl / f"{lst.stem}.list").write_text("\n".join(file_list(rtl, lst.name)) + "\n")
    return rtl


def run_group(command, cwd, log_name):
    """Run a prover in a session of its own, so that a time-out ends its solvers too."""
    start = time.monotonic()
    with (cwd / log_name).open("w") as log:
        proc = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            proc.wait(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None, time.monotonic() - start
    return proc.returncode, time.monotonic() - start


def prove_eqy(row, script):
    tree = WORK / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    gold = tree_with_lists(tree / "gold")
    gate = tree_with_lists(tree / "gate")
    (gate.parent / row["file"]).write_text(mutated(row, ROOT / row["file"]))
    text = script.read_text().replace("{gold}", str(gold)).replace("{gate}", str(gate))
    text = text.replace("{proofs}", str(PROOFS))
    (tree / script.name).write_text(text)
    jobs = os.environ.get("LGS_MUTANT_JOBS", "1")
    code, seconds = run_group(["eqy", "-j", jobs, "-f", script.name], tree, "eqy.log")
    if code is None:
        return "timeout", seconds
    log = (tree / "eqy.log").read_text()
    passed = code == 0 and re.search(r"DONE \(PASS, rc=0\)", log) and "UNKNOWN" not in log
    return ("PASS" if passed else "FAIL"), seconds


def prove_sby(row, script):
    tree = WORK / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    (tree / "mutant").mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", tree / "rtl")

    # the copy becomes a module of its own next to the original
    name = Path(row["file"]).stem
    text, count = re.subn(rf"^module\s+{name}\b", f"module {name}_mutant",
                          mutated(row, ROOT / row["file"]), flags=re.M)
    if count != 1:
        raise RuntimeError(f"module {name} not found in {row['file']}")
    (tree / "mutant" / Path(row["file"]).name).write_text(text)
    for item in PROOFS.iterdir():
        if item.suffix in (".sby", ".sv"):
            shutil.copy(item, tree / item.name)
    code, seconds = run_group(["sby", "-f", script.name], tree, "sby.log")
    if code is None:
        return "timeout", seconds
    status = tree / script.stem / "status"
    verdict = status.read_text().split()[0] if status.exists() else "ERROR"
    if code != 0 and verdict == "PASS":
        verdict = "ERROR"
    return verdict, seconds


def run(key, rows, suffix):
    scripts = sorted(PROOFS.glob(f"{key.lower()}_*{suffix}"))
    if key not in rows or len(scripts) != 1:
        return key, "-", "ERROR (no proof)", 0.0
    try:
        prover = prove_eqy if suffix == ".eqy" else prove_sby
        verdict, seconds = prover(rows[key], scripts[0])
    except (OSError, RuntimeError) as error:
        verdict, seconds = f"ERROR ({error})", 0.0
    return key, scripts[0].name, verdict, seconds


def main(selected):
    proved = listed("proved.txt")
    waived = listed("waived.txt")
    with (HERE / "mutants.tsv").open() as handle:
        rows = {r["id"]: r for r in csv.DictReader(handle, delimiter="\t")}
    if len(waived) > 2:
        print(f"{len(waived)} waivers, at most two are allowed")
        return 1
    jobs = [(key, ".eqy") for key in proved]
    # a waiver that names a miter in its reason keeps it passing
    jobs += [(key, ".sby") for key, reason in waived.items() if ".sby" in reason]
    if selected:
        jobs = [job for job in jobs if job[0] in selected]
    bad = 0
    for key, suffix in jobs:
        key, script, verdict, seconds = run(key, rows, suffix)
        bad += verdict != "PASS"
        print(f"{key} {script} {verdict} {seconds:.0f} s", flush=True)
    print(f"proofs: {len(jobs) - bad} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main(set(sys.argv[1:])))
