"""Run every property proof of this folder and fail unless all of them pass."""

import argparse
import os
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
WORK = Path(os.environ.get("LGS_BUILD", ROOT / "build")).resolve() / "formal"
KNOWN = ROOT / "dv" / "known_failures.txt"
TIMEOUT = int(os.environ.get("LGS_FORMAL_TIMEOUT", "1800"))
JOBS = max(1, int(os.environ.get("LGS_FORMAL_JOBS", "0")) or os.cpu_count() or 1)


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


def known_failures():
    """Known failures of the proofs, by `proof.task`, each with the verdict waived and the reason.

    The lines of dv/known_failures.txt read `name | message prefix | reason`. A proof's message
    is its verdict followed by the assertion that failed, so the prefix FAIL never waives a task
    that errs, stays open or times out. Lines that name cocotb test cases belong to the
    simulation runs.
    """
    out = {}
    lines = KNOWN.read_text().splitlines() if KNOWN.exists() else []
    for number, line in enumerate(lines, 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|", 2)]
        if len(fields) != 3 or not all(fields):
            raise SystemExit(f"{KNOWN.name}:{number}: not `name | prefix | reason`")
        out[fields[0]] = (fields[1], fields[2])
    return out


def failed_assertion(log):
    """Name of the first assertion that a failed proof reports, empty if none."""
    for line in log.read_text(errors="replace").splitlines():
        if "Assert failed in " in line:
            return line.rsplit(":", 1)[-1].strip()
    return ""


def prove(script, task=None):
    workdir = WORK / (f"{script.stem}_{task}" if task else script.stem)
    command = ["sby", "-f", "-d", str(workdir), script.name] + ([task] if task else [])
    start = time.monotonic()

    # a stale status of an earlier run must not count
    shutil.rmtree(workdir, ignore_errors=True)
    WORK.mkdir(parents=True, exist_ok=True)

    # sby leaves its solvers behind when it is killed alone, so it runs in a
    # session of its own and a time-out ends the whole group. the processor
    # time of the task is that of sby and every solver it has waited for.
    with workdir.with_suffix(".log").open("w") as log:
        proc = subprocess.Popen(command, cwd=HERE,
                                stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        expired = threading.Event()

        def expire():
            expired.set()
            os.killpg(proc.pid, signal.SIGKILL)

        timer = threading.Timer(TIMEOUT, expire)
        timer.start()
        _, wait_status, usage = os.wait4(proc.pid, 0)
        timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(wait_status)
    seconds = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        return "TIMEOUT", seconds, cpu
    status = workdir / "status"
    verdict = status.read_text().split()[0] if status.exists() else "ERROR"
    if proc.returncode != 0 and verdict == "PASS":
        verdict = "ERROR"
    return verdict, seconds, cpu


def main(argv):
    scripts = sorted(HERE.glob("*.sby"))
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", metavar="proof",
                        help="script names to run, all by default: "
                        + " ".join(script.stem for script in scripts))
    names = parser.parse_args(argv).names
    unknown = set(names) - {script.stem for script in scripts}
    if unknown:
        parser.error("no such proof: " + " ".join(sorted(unknown)))
    jobs = [(script, task) for script in scripts
            if not names or script.stem in names
            for task in (tasks(script) or [None])]

    # every task is one solver process, so the jobs count bounds the cores used
    known = known_failures()
    passed, waived, total_cpu = 0, 0, 0.0
    with ThreadPoolExecutor(max_workers=JOBS) as pool:
        results = pool.map(lambda job: prove(*job), jobs)
        for (script, task), (verdict, seconds, cpu) in zip(jobs, results):
            passed += verdict == "PASS"
            total_cpu += cpu
            name = f"{script.stem} {task}" if task else script.stem
            key = f"{script.stem}.{task}" if task else script.stem
            message = verdict
            if verdict == "FAIL":
                log = WORK / f"{script.stem}_{task}.log" if task else WORK / f"{script.stem}.log"
                message = f"{verdict} {failed_assertion(log)}".strip()
            print(f"{name:<20} {verdict:<8} {seconds:7.1f} s {cpu:7.1f} s cpu", flush=True)
            if verdict != "PASS" and key in known and message.startswith(known[key][0]):
                waived += 1
                print(f"known failure: {name}: {message}: {known[key][1]}", flush=True)
            elif verdict == "PASS" and key in known:
                print(f"listed as a known failure but passed: {name}", flush=True)
    known_note = f", {waived} known to fail" if waived else ""
    print(f"formal: {passed} of {len(jobs)} proofs passed{known_note}, {total_cpu:.1f} s cpu")
    return 0 if jobs and passed + waived == len(jobs) else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
