#!/usr/bin/env python3
"""Planted RTL faults: draw the table once, then run each fault on a copy.

The faults in the table are deliberate test bugs. They are applied to a copy
of the repository under the build folder, never to the RTL itself.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
SHARED_DIRS = {"pkg", "intf", "common"}
COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<=\s)<(?=\s)", "<="),
    ("gt_to_ge", r"(?<=\s)>(?=\s)", ">="),
    ("plus_to_minus", r"\+ 1\b", "- 1"),
    ("minus_to_plus", r"- 1\b", "+ 1"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("bitand_to_bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor_to_bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("drop_not", r"!(?=[\w(])", ""),
    ("drop_invert", r"~(?=[\w(])", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|busy|pending|full|empty|count|grant|enable|abort|done|"
    r"stall|head|tail|credit|lock|req|ack|sel|hold|wait|pause|drain|last|first",
    re.IGNORECASE,
)
SKIP_LINE = re.compile(
    r"^\s*(//|import|module|endmodule|localparam|parameter|typedef|input|output|"
    r"logic|assert|assume|cover|`)"
)


def unit_files():
    """RTL files of every unit, without checkers, binds and packages."""
    units = {}
    for directory in sorted((ROOT / "rtl").iterdir()):
        if not directory.is_dir() or directory.name in SHARED_DIRS:
            continue
        files = [
            path
            for path in sorted(directory.glob("*.sv"))
            if not re.search(r"_(checker|binds?|pkg)\.sv$", path.name)
        ]
        if files:
            units[directory.name] = files
    return units


def candidates(files):
    """Lines where at least one operator applies, split into control and data."""
    found = {"control": [], "data": []}
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0]
            if not code.strip() or SKIP_LINE.match(code):
                continue
            if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            found[kind].append((path, number, text))
    return found


def shuffle(items, seed):
    """Order the items with shuf from a fixed random source."""
    source = ROOT / "build" / "mutants" / f"random_{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((f"zofingen-{seed}-" * 4096).encode())
    text = "\n".join(str(index) for index in range(len(items)))
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input=text,
        capture_output=True,
        text=True,
        check=True,
    )
    return [items[int(index)] for index in result.stdout.split()]


def draw(args):
    if TABLE.exists() and not args.add:
        sys.exit("mutants: the table exists; later draws only add rows (use --add)")
    rows = read_table() if TABLE.exists() else []
    taken = {(row["file"], row["line"]) for row in rows}
    units = unit_files()
    per_kind = args.count // 2
    new_rows = []

    # Take lines round-robin over the units, half of them in control logic
    for kind in ("control", "data"):
        pools = {}
        for unit, files in units.items():
            lines = [
                item
                for item in candidates(files)[kind]
                if (str(item[0].relative_to(ROOT)), str(item[1])) not in taken
            ]
            pools[unit] = shuffle(lines, f"{args.seed}-{unit}-{kind}")
        picked = 0
        while picked < per_kind and any(pools.values()):
            for unit in shuffle(sorted(pools), f"{args.seed}-{kind}-{picked}"):
                if picked == per_kind or not pools[unit]:
                    continue
                path, number, text = pools[unit].pop(0)
                usable = [op for op in OPERATORS if re.search(op[1], text.split("//")[0])]
                name, pattern, replacement = shuffle(usable, f"{args.seed}-{path.name}-{number}")[0]
                new_text = re.sub(pattern, replacement, text, count=1)
                new_rows.append(
                    {
                        "unit": unit,
                        "kind": kind,
                        "file": str(path.relative_to(ROOT)),
                        "line": str(number),
                        "operator": name,
                        "old": text.strip(),
                        "new": new_text.strip(),
                        "test": f"test-{unit}",
                    }
                )
                picked += 1

    for index, row in enumerate(new_rows, start=len(rows) + 1):
        row["id"] = f"M{index:02d}"
    write_table(rows + new_rows)
    print(f"mutants: drew {len(new_rows)} faults into {TABLE.relative_to(ROOT)}")


def read_table():
    with TABLE.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy only.\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)


def apply_fault(copy, row):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run(args):
    rows = read_table()
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    work = ROOT / "build" / "mutants"
    tracked = subprocess.run(
        ["git", "ls-files"], cwd=ROOT, capture_output=True, text=True, check=True
    ).stdout.split()
    killed = survived = unusable = 0

    for row in rows:
        copy = work / row["id"]
        shutil.rmtree(copy, ignore_errors=True)
        for name in tracked:
            target = copy / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(ROOT / name, target)
        if not apply_fault(copy, row):
            print(f"mutants: {row['id']} line is gone, not run")
            unusable += 1
            continue

        # A failed case or a stopped simulation kills; a build error does not
        print(f"mutants: {row['id']} {row['file']}:{row['line']} {row['operator']} -> {row['test']}")
        log = copy / "mutant.log"
        try:
            with log.open("w") as handle:
                subprocess.run(
                    ["make", "--no-print-directory", row["test"]],
                    cwd=copy,
                    stdout=handle,
                    stderr=subprocess.STDOUT,
                    timeout=args.timeout,
                    env=dict(os.environ, MAKEFLAGS=""),
                )
        except subprocess.TimeoutExpired:
            print(f"mutants: {row['id']} wall-clock time-out, not a kill")
            survived += 1
            continue
        text = log.read_text(errors="replace")
        result = re.findall(r"(\d+) passed, (\d+) failed", text)
        if not result:
            print(f"mutants: {row['id']} gave no result (build error?), not a kill")
            unusable += 1
        elif int(result[-1][1]) > 0:
            print(f"mutants: {row['id']} killed")
            killed += 1
        else:
            print(f"FAIL: mutant_{row['id']} survived")
            survived += 1

    print(f"mutants: {killed} passed, {survived + unusable} failed")
    return 0 if survived + unusable == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="draw faults into the table")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="1")
    draw_parser.add_argument("--add", action="store_true", help="add rows to an existing table")
    run_parser = commands.add_parser("run", help="run faults against their tests")
    run_parser.add_argument("--unit", nargs="*")
    run_parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
