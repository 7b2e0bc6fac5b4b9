"""Run each mutant of the enabled units against its test, on one combined copy of the RTL.

The combined copy holds every row's line rewritten so that the old or the new
text runs, chosen at run time by the plusarg +lgs_mutant=<row>. With no
selection it must behave as the RTL, so every test named by a row first runs
on it unselected and must pass. A row whose line cannot be rewritten that way
runs on a copy of its own with the one line replaced, as does every selected
row with --copies.

A mutant is killed when its test fails with a built simulator: a failed cocotb
test (the cycle watchdog counts) or an assertion of the RTL. A build error, a
simulator crash or a wall-clock time-out is never a kill and fails the run, as
does a row whose line is gone. Any survivor that is neither waived nor listed
in proved.txt fails the run; prove.py runs the proofs of the listed ones. Every
row of regressions.tsv must be killed. Row ids given on the command line run
only those rows.
"""

import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
from sim import known_failures  # noqa: E402
WORK = Path(os.environ.get("LGS_BUILD", ROOT / "build")).resolve() / "mutants"
COMBINED = WORK / "combined"
TIMEOUT = int(os.environ.get("LGS_MUTANT_TIMEOUT", "1500"))
# an unselected run builds from nothing and may wait for another test's build
BASE_TIMEOUT = int(os.environ.get("LGS_MUTANT_RTL_TIMEOUT", "3600"))
JOBS = int(os.environ.get("LGS_MUTANT_JOBS", "2"))

# units whose test builds take longest start first, so that no long build is
# left running alone at the end
FIRST = ["stage", "parse", "deparse", "ctrl", "exact", "stateful"]

PACKAGE = "rtl/pkg/lgs_mutant_pkg.sv"
SELECTED = re.compile(r"^lgs_mutant (\S+) selected$", re.M)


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


# run-time choice between the two texts of a line

def balanced(text):
    depth = 0
    for char in text:
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            return False
    return depth == 0


def groups(text):
    """(open, close) index pairs of the parentheses of text."""
    stack, out = [], []
    for i, char in enumerate(text):
        if char == "(":
            stack.append(i)
        elif char == ")" and stack:
            out.append((stack.pop(), i))
    return out


def top_level_comma(text):
    depth = 0
    for char in text:
        depth += {"(": 1, ")": -1, "{": 1, "}": -1, "[": 1, "]": -1}.get(char, 0)
        if char == "," and depth == 0:
            return True
    return False


def choose(selection, new, old):
    return f"({selection} ? {new} : {old})"


def wrapped(old, new, previous, selection):
    """The line that runs new when selection holds and old otherwise, and the form used.

    Only a whole assign, port connection, if condition or procedural statement,
    or a parenthesized operand that holds every difference, is rewritten.
    Anything else returns None and keeps a copy of its own.
    """
    if not (balanced(old) and balanced(new)):
        return None, ""

    # continuous assignment
    pattern = re.compile(r"^(assign\s+[^=]+?=\s*)(.+);$")
    a, b = pattern.match(old), pattern.match(new)
    if a and b and a.group(1) == b.group(1):
        return f"{a.group(1)}{choose(selection, '(' + b.group(2) + ')', '(' + a.group(2) + ')')};", "assign"

    # port connection
    pattern = re.compile(r"^(\.\w+\s*)\((.+)\)(,?)$")
    a, b = pattern.match(old), pattern.match(new)
    if a and b and a.group(1) == b.group(1) and a.group(3) == b.group(3) \
            and balanced(a.group(2)) and balanced(b.group(2)):
        return f"{a.group(1)}({choose(selection, '(' + b.group(2) + ')', '(' + a.group(2) + ')')}){a.group(3)}", "port"

    # if condition of a block
    pattern = re.compile(r"^((?:end\s+else\s+)?if\s*)\((.+)\)(\s*begin)$")
    a, b = pattern.match(old), pattern.match(new)
    if a and b and a.group(1) == b.group(1) and a.group(3) == b.group(3) \
            and balanced(a.group(2)) and balanced(b.group(2)):
        return f"{a.group(1)}({choose(selection, '(' + b.group(2) + ')', '(' + a.group(2) + ')')}){a.group(3)}", "if"

    # whole procedural statement, after a line that ends one
    pattern = re.compile(r"^(\w+:\s+)?([A-Za-z_].*;)$")
    a, b = pattern.match(old), pattern.match(new)
    keywords = re.compile(r"\b(begin|end|assign|case|endcase|for|while|fork)\b")
    starts = previous.rstrip().endswith((";", "begin", "end", ")", "else")) \
        or re.search(r"\bbegin\s*:\s*\w+$", previous.rstrip())
    if a and b and a.group(1) == b.group(1) and starts \
            and not keywords.search(old) and not keywords.search(new):
        label = a.group(1) or ""
        return (f"{label}if ({selection}) begin {b.group(2)} end else begin {a.group(2)} end"), "statement"

    # parenthesized operand that holds the difference
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while suffix < min(len(old), len(new)) - prefix and old[-1 - suffix] == new[-1 - suffix]:
        suffix += 1
    for start, end in sorted(groups(old), key=lambda g: g[1] - g[0]):
        tail = len(old) - end
        if not (start < prefix and tail <= suffix):
            continue
        # a call or cast takes its parentheses, so only a bare operand is wrapped
        before = old[:start].rstrip()
        if before and (before[-1].isalnum() or before[-1] in "_'$#)]"):
            continue
        inner_old = old[start:end + 1]
        inner_new = new[start:len(new) - tail + 1]
        if not (inner_new.startswith("(") and inner_new.endswith(")") and balanced(inner_new)
                and balanced(inner_new[1:-1]) and balanced(inner_old[1:-1])):
            continue
        if top_level_comma(inner_old[1:-1]) or top_level_comma(inner_new[1:-1]):
            continue
        return old[:start] + choose(selection, inner_new, inner_old) + old[end + 1:], "operand"
    return None, ""


def combined_tree(rows):
    """Write the combined copy. Returns row id to (line, form) for every wrapped row, and
    row id to the reason for every row that needs its own copy or cannot run."""
    copy_tree(COMBINED, keep_builds=True)
    numbers = {row["id"]: n for n, row in enumerate(rows, 1)}
    placed, left = {}, {}
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)
    for name, file_rows in by_file.items():
        source = COMBINED / name
        lines = source.read_text().splitlines(keepends=True)
        used = set()
        for row in file_rows:
            index, reason = locate(row, lines)
            if index is None:
                left[row["id"]] = reason
                continue
            if index in used:
                left[row["id"]] = "own copy (another row rewrites its line)"
                continue
            previous = next((line for line in reversed(lines[:index]) if line.strip()), "")
            text, form = wrapped(row["old"], row["new"], previous,
                                 f"lgs_mutant_pkg::sel == {numbers[row['id']]}")
            if text is None:
                left[row["id"]] = "own copy (line not a whole statement, port or operand)"
                continue
            used.add(index)
            indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
            lines[index] = indent + text + "\n"
            placed[row["id"]] = (index + 1, form)
        source.write_text("".join(lines))

    cases = "".join(f'        "{key}": pick = {numbers[key]};\n' for key in placed)
    (COMBINED / PACKAGE).write_text(
        "package lgs_mutant_pkg;\n\n"
        "  function automatic int unsigned pick();\n"
        "    string name;\n"
        "    pick = 0;\n"
        '    if ($value$plusargs("lgs_mutant=%s", name)) begin\n'
        "      case (name)\n"
        f"{cases}"
        '        default: $fatal(1, "lgs_mutant %s is not in this copy", name);\n'
        "      endcase\n"
        '      $display("lgs_mutant %s selected", name);\n'
        "    end\n"
        "  endfunction\n\n"
        "  int unsigned sel = pick();\n\n"
        "endpackage\n")
    common = COMBINED / "rtl" / "lgs_common.f"
    common.write_text(PACKAGE + "\n" + common.read_text())
    return placed, left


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


def failure_limit(args):
    """Failures after which cocotb stops a mutant's run: one more than the known
    failures of any cocotb module in the directories of the row's test."""
    known = known_per_module()
    folders = {(ROOT / arg.split("::")[0]) for arg in args}
    folders = {folder if folder.is_dir() else folder.parent for folder in folders}
    modules = {path.stem for folder in folders for path in folder.glob("tb_*.py")}
    return 1 + max((known.get(module, 0) for module in modules), default=0)


def environment(tree, cases, mutated=None, selected=None, limit=None):
    env = dict(os.environ, LGS_BUILD=str(tree / "build"))
    for name in ("LGS_TESTCASE", "LGS_MUTATED", "LGS_MUTANT", "LGS_COVERAGE"):
        env.pop(name, None)
    if cases:
        env["LGS_TESTCASE"] = cases
    if mutated:
        env["LGS_MUTATED"] = mutated
    if selected:
        env["LGS_MUTANT"] = selected
    if limit:
        # one failure more than the known ones is enough to decide a kill
        env["COCOTB_MAX_FAILURES"] = str(limit)
    # a copy of its own differs from the combined copy in a few lines, so most
    # of its C++ compiles to objects already built
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_DIR=str(WORK / "ccache"), CCACHE_BASEDIR=str(WORK),
                   CCACHE_NOHASHDIR="1", CCACHE_MAXSIZE="8G")
    return env


def known_per_module():
    """Number of test cases of each cocotb module listed in dv/known_failures.txt."""
    counts = {}
    for name in known_failures():
        module = name.split(".")[0]
        counts[module] = counts.get(module, 0) + 1
    return counts


def run_pytest(tree, args, env, log_name, timeout=TIMEOUT):
    """Return code (None on time-out), wall seconds and CPU seconds of one pytest run."""
    start = time.monotonic()
    with (tree / log_name).open("w") as log:
        # -rA keeps the simulator's output of passed cases, which names the selected row
        proc = subprocess.Popen(
            [sys.executable, "-m", "pytest", "-q", "-x", "-rA", "-p", "no:cacheprovider", *args],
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


def verdict(tree, code, log_name, selected=None):
    """Outcome of one run and its detail: the failed cases or assertions of a kill."""
    text = (tree / log_name).read_text()
    if code is None:
        return "timeout", ""
    if selected and selected not in SELECTED.findall(text):
        return "not selected", ""
    if code == 0:
        if not re.search(r"\b\d+ passed\b", text):
            return "no test ran", ""
        return "passed", ""
    # a build is stamped only when it has finished; other runs may be building
    # in the same tree, so only the builds this run names are looked at
    builds = [p for p in (tree / "build").glob("*") if p.is_dir() and p.name != "coverage"
              and f"{p}{os.sep}" in text]
    if any(not (p / "build.stamp").exists() for p in builds):
        return "build error", ""
    cases = re.findall(r"^E +AssertionError: (\S+): \d+ of \d+ tests failed: (.+)$", text, re.M)
    names = [f"{module}.{name}" for module, found in cases for name in found.split(", ")]
    # the cases left when cocotb stopped are marked failed but never ran
    stopped = re.findall(r"(\S+) failed\n\s+cocotb\.regression\.RegressionTerminated", text)
    names = [name for name in names if name not in stopped]
    # an assertion stops the simulator before cocotb can record its case
    asserted = re.findall(r"%Error: [^\n]*?: ([A-Za-z]\w*_A)\b", text)
    names += [f"assertion {name}" for name in dict.fromkeys(asserted)]
    if names:
        return "failed", ", ".join(names)
    return "crash", ""


def spec_name(spec):
    args, cases = spec
    return " ".join(args) + (" case=" + cases if cases else "")


def unselected(spec):
    """Run one test on the combined copy with no row selected."""
    args, cases = spec
    log_name = re.sub(r"[^\w.-]+", "_", spec_name(spec))[-120:] + ".log"
    code, wall, cpu = run_pytest(COMBINED, list(args), environment(COMBINED, cases), log_name,
                                 BASE_TIMEOUT)
    outcome, detail = verdict(COMBINED, code, log_name)
    print(f"unselected {spec_name(spec)} {outcome} {detail} {wall:.0f} s", flush=True)
    return outcome, detail, wall, cpu


def mutant(row, own_copy, line=None):
    """Run one row, selected in the combined copy or on a copy of its own."""
    args, cases = test_args(row)
    if own_copy:
        tree = WORK / row["id"]
        copy_tree(tree)
        source = tree / row["file"]
        text, line, reason = mutated_text(row, source.read_text())
        if text is None:
            return reason, "", None, 0.0, 0.0
        source.write_text(text)
        env = environment(tree, cases, mutated=row["file"], limit=failure_limit(args))
        log_name, selected = "pytest.log", None
    else:
        tree, line = COMBINED, line
        env = environment(tree, cases, mutated=row["file"], selected=row["id"],
                          limit=failure_limit(args))
        log_name, selected = f"{row['id']}.log", row["id"]
    code, wall, cpu = run_pytest(tree, args, env, log_name)
    outcome, detail = verdict(tree, code, log_name, selected)
    outcome = {"passed": "survived", "failed": "killed"}.get(outcome, outcome)
    print(f'{row["id"]} {outcome} {detail} {wall:.0f} s', flush=True)
    return outcome, detail, line, wall, cpu


class Queue:
    """JOBS workers. A row waits for the unselected run of its test; when that
    fails, its rows are not run."""

    def __init__(self):
        self.lock = threading.Condition()
        self.ready = []
        self.running = 0

    def put(self, task):
        with self.lock:
            self.ready.append(task)
            self.lock.notify_all()

    def worker(self):
        while True:
            with self.lock:
                while not self.ready and self.running:
                    self.lock.wait()
                if not self.ready:
                    self.lock.notify_all()
                    return
                task = self.ready.pop(0)
                self.running += 1
            try:
                task()
            finally:
                with self.lock:
                    self.running -= 1
                    self.lock.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.worker) for _ in range(JOBS)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


def main(argv):
    own_copies = "--copies" in argv
    selected = {a for a in argv if not a.startswith("--")}
    enabled = listed("enabled.txt")
    waived = listed("waived.txt")
    proved = listed("proved.txt")
    drawn = [r for r in table("mutants.tsv") if r["unit"] in enabled]
    regressions = table("regressions.tsv")
    every = drawn + regressions
    if selected:
        drawn = [r for r in drawn if r["id"] in selected]
        regressions = [r for r in regressions if r["id"] in selected]
        if not drawn and not regressions:
            print("no row selected")
            return 1
    elif not drawn:
        print("no unit enabled for mutants")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    rows = sorted(drawn + regressions,
                  key=lambda r: FIRST.index(r["unit"]) if r["unit"] in FIRST else len(FIRST))

    # the combined copy always holds every row, so that its builds do not
    # depend on the rows selected
    placed, left = combined_tree(every)
    results = {}
    for row in rows:
        if row["id"] in left and not left[row["id"]].startswith("own copy"):
            results[row["id"]] = (left[row["id"]], "", None, 0.0, 0.0)

    # whole tests first, so that the case runs of a test mostly find its build
    # finished instead of waiting on it
    specs = list(dict.fromkeys((tuple(a), c) for a, c in map(test_args, rows)))
    specs.sort(key=lambda spec: bool(spec[1]))
    base = {}
    queue = Queue()

    def run_spec(spec):
        base[spec] = unselected(spec)
        if base[spec][0] != "passed":
            return
        for row in rows:
            if (tuple(test_args(row)[0]), test_args(row)[1]) == spec and row["id"] not in results:
                own = own_copies or row["id"] in left
                line = placed.get(row["id"], (None,))[0]
                queue.put(lambda row=row, own=own, line=line:
                          results.__setitem__(row["id"], mutant(row, own, line)))

    for spec in specs:
        queue.put(lambda spec=spec: run_spec(spec))
    queue.run()
    wall = time.monotonic() - start

    print()
    for row in every:
        if row["id"] in placed:
            line, form = placed[row["id"]]
            print(f'{row["id"]} {row["file"]}:{line} combined ({form})')
        else:
            print(f'{row["id"]} {row["file"]} {left[row["id"]]}')
    print()
    bad = 0
    for spec, (outcome, detail, seconds, cpu) in base.items():
        ok = outcome == "passed"
        bad += not ok
        print(f'unselected {spec_name(spec)} '
              f'{"passed" if ok else outcome + " " + detail + " (its rows are not run)"} '
              f'{seconds:.0f} s, {cpu:.0f} s CPU')

    def line_of(row):
        outcome, detail, line, seconds, cpu = results.get(row["id"], ("not run", "", None, 0.0, 0.0))
        spec = (tuple(test_args(row)[0]), test_args(row)[1])
        rtl_ok = base.get(spec, ("not run",))[0] == "passed"
        moved = f" (now line {line})" if line and line != int(row["line"]) else ""
        by = f" by {detail}" if outcome == "killed" else ""
        copy = " on its own copy" if own_copies or row["id"] in left else ""
        text = f'{row["file"]}:{row["line"]}{moved} {outcome}{by}{copy}'
        return outcome, rtl_ok, text, f"{seconds:.0f} s, {cpu:.0f} s CPU"

    missed = 0
    for row in drawn:
        outcome, rtl_ok, text, cost = line_of(row)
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
            note = " (FAILS)" if rtl_ok else " (FAILS: its test fails unselected)"
            missed += 1
        print(f'{row["id"]} {row["unit"]:9} {text}{note} {cost}')
    if drawn:
        print(f"mutants: {len(drawn) - missed} ok, {missed} not killed")

    # a regression row that is not killed, also one that no longer applies, fails the run
    escaped = 0
    for row in regressions:
        outcome, rtl_ok, text, cost = line_of(row)
        fails = outcome != "killed" or not rtl_ok
        escaped += fails
        print(f'{row["id"]} {row["kind"]:13} {text}{" (FAILS)" if fails else ""} {cost}')
    if regressions:
        print(f"regressions: {len(regressions) - escaped} killed, {escaped} not killed")

    cpu = sum(r[3] for r in base.values()) + sum(r[4] for r in results.values())
    print(f"total: {wall:.0f} s wall, {cpu:.0f} s CPU, {JOBS} runs at a time")
    return 1 if bad or missed or escaped else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
