"""Run every property proof of this folder and fail unless all of them pass."""

import os
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
WORK = Path(os.environ.get("LGS_BUILD", ROOT / "build")).resolve() / "formal"
TIMEOUT = int(os.environ.get("LGS_FORMAL_TIMEOUT", "1800"))


def tasks(script):
    """Task names of a script, empty without a tasks section."""
    section, names = None, []
    for line in script.read_text().splitlines():
        line = line.split("#")[0].strip()
        if line.startswith("["):
            section = line
        elif section == "[tasks]" and line:
            names.append(line.split()[0])
    return names


def prove(script, task=None):
    workdir = WORK / (f"{script.stem}_{task}" if task else script.stem)
    command = ["sby", "-f", "-d", str(workdir), script.name] + ([task] if task else [])
    start = time.monotonic()

    # a stale status of an earlier run must not count
    shutil.rmtree(workdir, ignore_errors=True)
    WORK.mkdir(parents=True, exist_ok=True)

    # sby leaves its solvers behind when it is killed alone, so it runs in a
    # session of its own and a time-out ends the whole group
    with workdir.with_suffix(".log").open("w") as log:
        proc = subprocess.Popen(command, cwd=HERE,
                                stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            proc.wait(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return "TIMEOUT", time.monotonic() - start
    status = workdir / "status"
    verdict = status.read_text().split()[0] if status.exists() else "ERROR"
    if proc.returncode != 0 and verdict == "PASS":
        verdict = "ERROR"
    return verdict, time.monotonic() - start


def main(names):
    jobs = [(script, task) for script in sorted(HERE.glob("*.sby"))
            if not names or script.stem in names
            for task in (tasks(script) or [None])]
    passed = 0
    for script, task in jobs:
        verdict, seconds = prove(script, task)
        passed += verdict == "PASS"
        name = f"{script.stem} {task}" if task else script.stem
        print(f"{name:<16} {verdict:<8} {seconds:7.1f} s", flush=True)
    print(f"formal: {passed} of {len(jobs)} proofs passed")
    return 0 if jobs and passed == len(jobs) else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
