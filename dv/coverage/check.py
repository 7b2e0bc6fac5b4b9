"""Merge the coverage data of the test run and check it against the coverage targets.

Usage: check.py [--dir DIR]. Exits non-zero when a figure is below its target, a cover point
is missed or cannot be found, or there is no data to read.
"""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


def read_points(path):
    """(fields, count) of every point of one Verilator coverage data file."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for text in path.read_text(errors="replace").splitlines():
        match = pattern.match(text)
        if not match:
            continue
        fields = {}
        for part in match.group(1).split("\x01")[1:]:
            key, _, value = part.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def relative(name):
    try:
        return Path(name).resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return None


def read_table(path, columns):
    """Rows of a tab-separated list, with blank lines and # comments skipped."""
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        cells = [cell.strip() for cell in re.split(r"\t+", text.strip())]
        if len(cells) != columns or not all(cells):
            sys.exit(f"{path.name}:{number}: expected {columns} tab-separated fields")
        rows.append(cells)
    return rows


class Sources:
    """Source lines of the RTL files, read once each."""

    def __init__(self):
        self.files = {}

    def line(self, name, number):
        if name not in self.files:
            path = ROOT / name
            self.files[name] = path.read_text().splitlines() if path.exists() else []
        lines = self.files[name]
        return lines[number - 1] if 0 < number <= len(lines) else ""

    def in_function(self, name, number):
        """Whether line number of name lies inside a function body."""
        self.line(name, number)
        depth = 0
        for text in self.files[name][:number]:
            code = text.split("//")[0]
            if re.search(r"\bendfunction\b", code):
                depth -= 1
            elif re.search(r"\bfunction\b", code):
                depth += 1
        return depth > 0 or re.search(r"\bfunction\b", self.line(name, number)) is not None


def excludes(rule, key, text, sources):
    """Whether an exclusion matches a point.

    The first field is a file or * for every file. The second is * for the whole file,
    <function> for the lines inside function bodies, <return-item> for the case items of a
    function that return, or a pattern of the source line.
    """
    if rule[0] not in ("*", key[0]):
        return False
    if rule[1] == "*":
        return True
    if rule[1] == "<function>":
        return sources.in_function(key[0], key[1])
    if rule[1] == "<return-item>":
        item = text + sources.line(key[0], key[1] + 1)
        return key[4] == "case" and sources.in_function(key[0], key[1]) and \
            re.search(r"\breturn\b", item) is not None
    return re.search(rule[1], text) is not None


def code_points(points, sources, exclusions):
    """RTL line and branch points summed over instances and builds, and those excluded."""
    merged = defaultdict(int)
    for fields, count in points:
        name = relative(fields.get("f", ""))
        kind = fields.get("t")
        if not name or not name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        key = (name, int(fields.get("l", 0)), fields.get("n"), kind, fields.get("o"))
        merged[key] += count
    kept = {}
    excluded = defaultdict(int)
    for key, count in merged.items():
        text = sources.line(key[0], key[1])
        rule = next((rule for rule in exclusions if excludes(rule, key, text, sources)), None)
        if rule:
            excluded[(rule[0], rule[1])] += 1
        else:
            kept[key] = count
    return kept, excluded


def figure(kept, kind):
    counts = [count for key, count in kept.items() if key[3] == kind]
    hit = sum(1 for count in counts if count)
    return hit, len(counts), 100.0 * hit / len(counts) if counts else 0.0


def cover_point_hits(points, target):
    """Total count and number of the cover statement points named module.label."""
    module, _, label = target.partition(".")
    total = found = 0
    for fields, count in points:
        page = fields.get("page", "")
        if fields.get("t") == "user" and fields.get("o") == label and \
                page.split("/")[-1].split("__")[0] == module:
            total += count
            found += 1
    return total, found


def main():
    parser = argparse.ArgumentParser()
    build = Path(os.environ.get("LGS_BUILD", ROOT / "build"))
    parser.add_argument("--dir", type=Path, default=(ROOT / build) / "coverage")
    args = parser.parse_args()
    data = sorted((args.dir / "data").glob("*.dat"))
    if not data:
        sys.exit(f"no coverage data in {args.dir / 'data'}: run make test first")

    # merge with the tool, then read the merged file
    merged = args.dir / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(args.dir / "merged.info"),
                    str(merged)], check=True)
    points = read_points(merged)
    sources = Sources()
    exclusions = read_table(HERE / "exclusions.txt", 3)
    kept, excluded = code_points(points, sources, exclusions)
    print(f"{len(data)} data files merged")

    failed = []
    for kind, target in (("line", LINE_TARGET), ("branch", BRANCH_TARGET)):
        hit, count, percent = figure(kept, kind)
        verdict = "ok" if percent >= target else "BELOW TARGET"
        print(f"{kind}: {hit} of {count} points hit, {percent:.1f}% (target {target:.0f}%) {verdict}")
        if percent < target:
            failed.append(kind)

    # per file, lowest first
    by_file = defaultdict(lambda: [0, 0])
    for key, count in kept.items():
        by_file[key[0]][0] += bool(count)
        by_file[key[0]][1] += 1
    missed = sorted(by_file.items(), key=lambda item: item[1][0] / item[1][1])
    print("files below 90% (line and branch points together):")
    for name, (hit, count) in missed:
        if hit < 0.9 * count:
            print(f"  {name}: {hit} of {count}")

    print("excluded points:")
    for rule in exclusions:
        print(f"  {rule[0]} {rule[1]}: {excluded.get((rule[0], rule[1]), 0)} ({rule[2]})")
    unused = [rule for rule in exclusions if not excluded.get((rule[0], rule[1]))]
    for rule in unused:
        print(f"exclusion matches no point: {rule[0]} {rule[1]}")
        failed.append("exclusions")

    # cover points of the test plan
    rules = read_table(HERE / "cover_points.txt", 3)
    missed_points = 0
    print("cover points:")
    for rule in rules:
        total, found = cover_point_hits(points, rule[0])
        if not found:
            verdict = "NOT FOUND"
        elif not total:
            verdict = "MISSED"
        else:
            verdict = "hit"
        print(f"  {rule[1]:10} {rule[0]}: {total} ({verdict})")
        missed_points += verdict != "hit"
    print(f"cover points: {len(rules) - missed_points} of {len(rules)} hit")

    # the test plan names every cover point
    plan = (ROOT / "doc" / "testplan.rst").read_text()
    unnamed = [rule[0] for rule in rules if rule[0].split(".")[1] not in plan]
    for target in unnamed:
        print(f"cover point not in the test plan: {target}")
    if unnamed:
        failed.append("test plan")
    if missed_points:
        failed.append("cover points")

    if failed:
        print(f"coverage FAILED: {', '.join(dict.fromkeys(failed))}")
        return 1
    print("coverage passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
