"""Draw the mutant table: one-line faults on RTL lines picked with shuf from a fixed random source.

Usage: python3 dv/mutants/draw.py --count 30 [--add] [--since REV]
       python3 dv/mutants/draw.py --repoint
Writes dv/mutants/mutants.tsv. With --add, keeps the existing rows and draws only new ones; --since
limits the draw to RTL lines added or changed since a git revision. --repoint moves each row's line
number to where its text now stands and removes the rows whose text is gone."""

import argparse
import csv
import re
import subprocess
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Unit folders, their RTL files and the test that must catch a fault in them
UNITS = {
    "link_rx": "dv/unit/link_rx",
    "xbar": "dv/unit/xbar",
    "link_tx": "dv/unit/link_tx",
    "slot_ctl": "dv/unit/slot_ctl",
    "fence": "dv/unit/fence",
    "csr": "dv/unit/csr",
    "req_track": "dv/unit/req_track",
    "weight": "dv/unit/weight",
    "auction": "dv/unit/auction",
    "commit": "dv/unit/commit",
    "credit": "dv/unit/credit",
    "mc_track": "dv/unit/mc_track",
}

# Fixed operator list, tried in this order on a drawn line; the first that applies is used
OPERATORS = [
    ("negate condition", re.compile(r"\bif \((.+)\) begin"), lambda m: f"if (!({m.group(1)})) begin"),
    ("equal to not equal", re.compile(r"(?<![=!<>])==(?!=)"), lambda m: "!="),
    ("not equal to equal", re.compile(r"!=(?!=)"), lambda m: "=="),
    ("logical and to or", re.compile(r"&&"), lambda m: "||"),
    ("logical or to and", re.compile(r"\|\|"), lambda m: "&&"),
    ("less than to less or equal", re.compile(r"(?<![<=])<(?![<=])"), lambda m: "<="),
    ("greater or equal to greater", re.compile(r">="), lambda m: ">"),
    ("plus to minus", re.compile(r"(?<![+])\+(?![+:])"), lambda m: "-"),
    ("minus to plus", re.compile(r"(?<![-])-(?![-:>])"), lambda m: "+"),
    ("bitwise and to or", re.compile(r"(?<![&])&(?![&])"), lambda m: "|"),
    ("bitwise or to and", re.compile(r"(?<![|])\|(?![|])"), lambda m: "&"),
    ("true to false", re.compile(r"1'b1"), lambda m: "1'b0"),
    ("false to true", re.compile(r"1'b0"), lambda m: "1'b1"),
    ("register stuck at zero", re.compile(r"<= ([^;]+);"), lambda m: "<= '0;"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|strobe|enable|phase|ready|start|done|granted|scheduled|fate)\b|&&|\|\|")
STATEMENT = re.compile(r"(?<![<>=!])=(?!=)|<=|\bif\b|\bcase\b|\?")
SKIP = re.compile(r"^\s*(//|module|endmodule|import|input|output|parameter|localparam|typedef|logic|genvar|for|end|begin|assign\s+\w+\s*=\s*\w+;|\)|\(|`)")


def changed_lines(revision):
    """Return {file: set of line numbers} added or changed in rtl/ since a git revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl"], cwd=REPO, capture_output=True,
                          text=True, check=True).stdout
    changed = {}
    path = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and path:
            added = re.search(r"\+(\d+)(?:,(\d+))?", text)
            first, count = int(added.group(1)), int(added.group(2) or 1)
            changed.setdefault(path, set()).update(range(first, first + count))
    return changed


def nearest_line(row):
    """Return the line number of the row's text nearest its recorded line, or None when it is gone."""
    lines = (REPO / row["file"]).read_text().splitlines() if (REPO / row["file"]).exists() else []
    places = [number for number, text in enumerate(lines, start=1) if text.split("//")[0].strip() == row["old"]]
    if not places:
        return None
    return min(places, key=lambda place: abs(place - int(row["line"])))


def repoint(rows):
    """Move every row to its text's current line and drop the rows whose text is gone."""
    kept = []
    for row in rows:
        number = nearest_line(row)
        if number is None:
            print(f"repoint: row {row['id']} removed, its line is gone: {row['file']}:{row['line']}  {row['old']}")
            continue
        if number != int(row["line"]):
            print(f"repoint: row {row['id']} {row['file']} line {row['line']} -> {number}")
            row["line"] = number
        kept.append(row)
    return kept


def candidates():
    rows = []
    for unit in UNITS:
        for path in sorted((REPO / "rtl" / unit).glob("*.sv")):
            if path.name.endswith("_checker.sv") or path.name.endswith("_pkg.sv"):
                continue
            in_reset = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                # Reset branches set reset values, which the tests from random initial state do not pin down
                if "if (!rst_n)" in text:
                    in_reset = True
                elif in_reset and "else" in text:
                    in_reset = False
                if in_reset or not text.strip() or SKIP.match(text):
                    continue
                code = text.split("//")[0]
                # Only statements that compute or decide: declarations and reset branches are left alone
                if not STATEMENT.search(code) or "rst_n" in code:
                    continue
                for name, pattern, replace in OPERATORS:
                    match = pattern.search(code)
                    if match:
                        new = code[: match.start()] + replace(match) + code[match.end():]
                        if new.strip() == code.strip():
                            continue
                        kind = "control" if CONTROL_WORDS.search(code) else "data"
                        rows.append((unit, kind, str(path.relative_to(REPO)), number, code.rstrip(), new.rstrip(), name))
                        break
    return rows


SEED = 20261220


def shuffled(items):
    # shuf reads its randomness from a byte stream made from a fixed seed, so the draw repeats exactly
    import random

    source = REPO / "build" / "mutants" / "random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    generator = random.Random(SEED)
    source.write_bytes(bytes(generator.getrandbits(8) for _ in range(1 << 16)))
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    order = subprocess.run(["shuf", f"--random-source={source}"], input=text, capture_output=True, text=True, check=True)
    return [items[int(line)] for line in order.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--add", action="store_true")
    parser.add_argument("--since", help="draw only from RTL lines added or changed since this git revision")
    parser.add_argument("--repoint", action="store_true")
    args = parser.parse_args()
    existing = []
    if (args.add or args.repoint) and TABLE.exists():
        existing = list(csv.DictReader(TABLE.open(), delimiter="\t"))
    if args.repoint:
        rows = repoint(existing)
        write_table(rows)
        print(f"repoint: {len(rows)} rows in the table")
        return
    # Match drawn rows by text, because their lines move between draws
    taken = {(row["file"], row["old"]) for row in existing}
    pool = [row for row in shuffled(candidates()) if (row[2], row[4].strip()) not in taken]
    if args.since:
        changed = changed_lines(args.since)
        pool = [row for row in pool if row[3] in changed.get(row[2], set())]
    want = {"control": args.count // 2, "data": args.count - args.count // 2}
    drawn = []
    for unit, kind, path, number, old, new, operator in pool:
        if want[kind] == 0:
            continue
        want[kind] -= 1
        drawn.append((unit, kind, path, number, old, new))
    next_id = max([int(row["id"]) for row in existing], default=0) + 1
    rows = existing
    for offset, (unit, kind, path, number, old, new) in enumerate(drawn):
        rows.append(dict(id=next_id + offset, unit=unit, kind=kind, file=path, line=number,
                         old=old.strip(), new=new.strip(), test=UNITS[unit]))
    write_table(rows)
    print(f"draw: {len(drawn)} new rows, {len(rows)} in the table")
    if sum(want.values()):
        print(f"draw: short of {want['control']} control and {want['data']} data rows, the pool ran out")


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
