"""Draw mutant lines with shuf and append them to mutants.tsv.

Rows already in the table are kept; a new draw only adds rows for units
that have fewer than their share.
"""

import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
LEFT = Path(__file__).resolve().parent / "left.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# unit: (share, source globs, catching test)
UNITS = {
    "common": (1, ["rtl/common/*.sv"], "dv/unit/common"),
    "port_in": (3, ["rtl/port_in/*.sv"], "dv/unit/port_in"),
    "parse": (6, ["rtl/parse/*.sv"], "dv/unit/parse"),
    "stage": (4, ["rtl/stage/lgs_stage*.sv", "rtl/stage/lgs_xbar*.sv", "rtl/stage/lgs_tcam*.sv",
                  "rtl/stage/lgs_action*.sv"], "dv/unit/stage"),
    "exact": (4, ["rtl/stage/lgs_exact*.sv"], "dv/unit/exact"),
    "stateful": (4, ["rtl/stage/lgs_salu*.sv", "rtl/stage/lgs_cntmtr*.sv"], "dv/unit/salu dv/unit/cntmtr"),
    "deparse": (4, ["rtl/deparse/*.sv"], "dv/unit/deparse"),
    "ctrl": (4, ["rtl/ctrl/*.sv"], "dv/unit/ctrl"),
}

# fixed operator list, tried in this order; the first that applies is used
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"(?<![|&])&(?![&])", "|"),
    (r"(?<![|&])\|(?![|])", "&"),
    (r"'1\b", "'0"),
    (r"'0\b", "'1"),
]

CONTROL = re.compile(r"\b(if|case|else)\b|\?|valid|ready|state|busy|done|full|empty|pop|push|req|gnt|grant|"
                     r"enable|_en\b|we\b|stall|pause|credit|first|last")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|input|output|logic|"
                  r"function|endfunction|for \(genvar|initial)|LGS_ASSERT|LGS_COVER|\$(error|fatal|display)")


def candidates(unit):
    _, globs, _ = UNITS[unit]
    out = {"control": [], "data": []}
    files = sorted({p for g in globs for p in ROOT.glob(g)})
    for path in files:
        lines = path.read_text().splitlines()
        in_function = False
        in_sim_only = False
        open_parens = 0
        for number, text in enumerate(lines, 1):
            code = text.split("//")[0]
            # assertion and cover macros may span several lines
            if open_parens > 0 or re.search(r"`LGS_(ASSERT|COVER)", code):
                open_parens += code.count("(") - code.count(")")
                open_parens = max(open_parens, 0)
                continue
            # the common cells' functions only build constant tables at elaboration
            if re.match(r"\s*function\b", code):
                in_function = "rtl/common/" in str(path)
            if re.match(r"\s*endfunction\b", code):
                in_function = False
                continue
            # simulation-only checking code is not part of the design
            if re.match(r"`ifndef SYNTHESIS", code):
                in_sim_only = True
            if in_sim_only:
                if re.match(r"`endif", code):
                    in_sim_only = False
                continue
            if in_function or SKIP.search(code) or not code.strip():
                continue
            for pattern, _ in OPERATORS:
                if re.search(pattern, code):
                    kind = "control" if CONTROL.search(code) else "data"
                    out[kind].append(f"{path.relative_to(ROOT)}:{number}")
                    break
    return out


def line_text(location):
    file, line = location.rsplit(":", 1)
    return file, (ROOT / file).read_text().splitlines()[int(line) - 1].strip()


def shuf(items, count, seed):
    if not items or count <= 0:
        return []
    listing = "\n".join(items) + "\n"
    proc = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input=listing.encode(), capture_output=True, check=True)
    return proc.stdout.decode().split()


def mutate(text):
    code, sep, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return re.sub(pattern, replacement, code, count=1) + sep + comment
    return None


def main():
    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    gone = []
    if LEFT.exists():
        with LEFT.open() as handle:
            gone = list(csv.DictReader(handle, delimiter="\t"))
    next_id = 1 + max((int(r["id"][1:]) for r in rows + gone), default=0)
    units = sys.argv[1:] or list(UNITS)
    for unit in units:
        share, _, test = UNITS[unit]
        have = [r for r in rows if r["unit"] == unit]
        if len(have) >= share:
            continue
        pool = candidates(unit)
        # a line that has been drawn once is never drawn again, also after its row left the table
        taken = {f'{r["file"]}:{r["line"]}' for r in have + gone}
        taken |= {c for c in pool["control"] + pool["data"] if line_text(c) in {(r["file"], r["old"]) for r in gone}}
        want = {"control": (share + 1) // 2, "data": share // 2}
        for row in have:
            want[row["kind"]] -= 1
        for kind in ("control", "data"):
            free = [c for c in pool[kind] if c not in taken]
            for location in shuf(free, want[kind], seed=f"{unit}-{kind}"):
                file, line = location.rsplit(":", 1)
                old = (ROOT / file).read_text().splitlines()[int(line) - 1]
                rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": file, "line": line,
                             "old": old.strip(), "new": mutate(old).strip(), "test": test})
                next_id += 1
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} mutants in {TABLE.name}")


if __name__ == "__main__":
    main()
