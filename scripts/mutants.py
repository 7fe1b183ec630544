#!/usr/bin/env python3
"""Planted RTL faults, each run on a copy of the tree"""

import argparse
import csv
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
MUTANTS = ROOT / "dv" / "mutants"
TABLE = MUTANTS / "table.tsv"
RETIRED = MUTANTS / "retired.tsv"
WAIVERS = MUTANTS / "waivers.tsv"
EQUIVALENT = MUTANTS / "equivalent"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]
RETIRED_COLUMNS = COLUMNS + ["reason"]
MAX_WAIVERS = 2

# Interfaces, packages and the top level hold no unit logic of their own
SKIP_DIRS = {"pkg", "intf", "top"}
SKIP_FILES = re.compile(r"_(checker|binds?|pkg|macro)\.sv$")

# Test target and the build target that makes its binary, per unit
TESTS = {
    "alloc": ("test-alloc", "alloc-tb-bin"),
    "codec": ("test-codec", "codec-tb-bin"),
    "common": ("test-primitives", "primitives-bins"),
    "ctrl": ("test-ctrl", None),
    "data_array": ("test-data_array", "data-array-tb-bin"),
    "mem_store": ("test-mem_store", "mem-store-tb-bin"),
    "miss": ("test-miss", "miss-tb-bin"),
    "recomp": ("test-recomp", "recomp-tb-bin"),
    "repl": ("test-repl", "repl-tb-bin"),
    "tag_pipe": ("test-tag_pipe", "tag-pipe-tb-bin"),
    "up_port": ("test-up_port", "up-port-tb-bin"),
}

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<=\s)<(?=\s)", "<="),
    ("gt_to_ge", r"(?<=\s)>(?=\s)", ">="),
    ("plus_to_minus", r"\+ 1\b(?!\s*:)", "- 1"),
    ("minus_to_plus", r"- 1\b(?!\s*:)", "+ 1"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("bitand_to_bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor_to_bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("drop_not", r"!(?=[\w(])", ""),
    ("drop_invert", r"~(?=[\w(])", ""),
]

# Control words are matched as whole parts of a name (in_valid, state_q, wr_en)
CONTROL_WORDS = re.compile(
    r"(?<![a-z])(valid|ready|state|next|busy|pending|full|empty|count|grant|enable|en|"
    r"we|abort|done|stall|head|tail|credit|lock|req|ack|sel|hold|wait|pause|drain|"
    r"last|first|fire|rst|start|flush|push|pop|accept|advance|issue|ptr|phase|step)"
    r"s?(?![a-z])",
    re.IGNORECASE,
)
SKIP_LINE = re.compile(
    r"^\s*(//|import|module|endmodule|localparam|parameter|typedef|input|output|"
    r"logic|assert|assume|cover|for\b|`)|.*\bbegin\s*:\s*g_"
)


def say(text):
    print(f"mutants: {text}", flush=True)


def unit_files():
    units = {}
    for directory in sorted((ROOT / "rtl").iterdir()):
        if not directory.is_dir() or directory.name in SKIP_DIRS:
            continue
        if directory.name not in TESTS:
            sys.exit(f"mutants: rtl/{directory.name} has no unit test in the TESTS map")
        files = [path for path in sorted(directory.glob("*.sv")) if not SKIP_FILES.search(path.name)]
        if files:
            units[directory.name] = files
    return units


def code_of(text):
    return text.split("//")[0]


def candidates(files):
    found = {"control": [], "data": []}
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = code_of(text)
            if not code.strip() or SKIP_LINE.match(code):
                continue
            if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            found[kind].append((path, number, text))
    return found


def shuffle(items, seed):
    """Order the items with shuf from a fixed random source."""
    source = ROOT / "build" / "mutants" / "random" / seed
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


def read_rows(path):
    if not path.exists():
        return []
    with path.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_rows(path, rows, columns, title):
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("w", newline="") as handle:
        handle.write(title)
        writer = csv.DictWriter(handle, fieldnames=columns, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


TABLE_TITLE = (
    "# Planted faults. Every row is a deliberate test bug: a one-line change that\n"
    "# scripts/mutants.py applies to a copy of the tree under the build folder,\n"
    "# never to the RTL itself. Rows are only added by later draws.\n"
)
RETIRED_TITLE = "# Planted faults taken out of the table, with the reason\n"


def draw(args):
    if TABLE.exists() and not args.add:
        sys.exit("mutants: the table exists; later draws only add rows (use --add)")
    rows = read_rows(TABLE)
    retired = read_rows(RETIRED)
    taken = {(row["file"], row["line"]) for row in rows}
    units = unit_files()
    if args.unit:
        units = {unit: files for unit, files in units.items() if unit in args.unit}
    control = args.count - args.count // 2 if args.control is None else args.control
    per_kind = {"control": control, "data": args.count - control}
    seed = f"{args.seed}-{len(rows) + len(retired)}"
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
            pools[unit] = shuffle(lines, f"{seed}-{unit}-{kind}")
        picked = 0
        while picked < per_kind[kind] and any(pools.values()):
            for unit in shuffle(sorted(pools), f"{seed}-{kind}-{picked}"):
                if picked == per_kind[kind] or not pools[unit]:
                    continue
                path, number, text = pools[unit].pop(0)
                usable = [op for op in OPERATORS if re.search(op[1], code_of(text))]
                name, pattern, replacement = shuffle(usable, f"{seed}-{path.name}-{number}")[0]
                code = code_of(text)
                new_code = re.sub(pattern, replacement, code, count=1)
                new_rows.append(
                    {
                        "unit": unit,
                        "kind": kind,
                        "file": str(path.relative_to(ROOT)),
                        "line": str(number),
                        "operator": name,
                        "old": text.strip(),
                        "new": (new_code + text[len(code):]).strip(),
                        "test": TESTS[unit][0],
                    }
                )
                picked += 1

    # Number on from the highest id ever given, retired rows included
    used = [int(row["id"][1:]) for row in rows + retired]
    for index, row in enumerate(new_rows, start=max(used, default=0) + 1):
        row["id"] = f"M{index:02d}"
    write_rows(TABLE, rows + new_rows, COLUMNS, TABLE_TITLE)
    for row in new_rows:
        say(f"{row['id']} {row['kind']} {row['file']}:{row['line']} {row['operator']}")
    say(f"drew {len(new_rows)} faults into {TABLE.relative_to(ROOT)}")


def retire(args):
    rows = read_rows(TABLE)
    keep = [row for row in rows if row["id"] not in args.ids]
    gone = [dict(row, reason=args.reason) for row in rows if row["id"] in args.ids]
    if len(gone) != len(set(args.ids)):
        sys.exit("mutants: some ids are not in the table")
    write_rows(TABLE, keep, COLUMNS, TABLE_TITLE)
    write_rows(RETIRED, read_rows(RETIRED) + gone, RETIRED_COLUMNS, RETIRED_TITLE)
    for row in gone:
        say(f"{row['id']} retired: {args.reason}")


def find_line(lines, row):
    """Index of the row's line: at its number, else the nearest exact copy."""
    number = int(row["line"]) - 1
    if number < len(lines) and lines[number].strip() == row["old"]:
        return number
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index - number))


def apply_fault(copy, row):
    path = copy / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = find_line(lines, row)
    if index is None:
        return False
    text = lines[index]
    indent = text[: len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def known_failures():
    if not KNOWN_FAILURES.exists():
        return set()
    names = KNOWN_FAILURES.read_text().split("\n")
    return {name.strip() for name in names if name.strip() and not name.startswith("#")}


TIMEOUT_SHIM = """#!/bin/sh
# Note an expired wall-clock limit, so that it is never taken for a kill
/usr/bin/env timeout "$@"
status=$?
[ $status -eq 124 ] && echo "$*" >> "$ZF_MUTANT_TIMEOUTS"
exit $status
"""


def make_shim(work):
    shim = work / "shim"
    shim.mkdir(parents=True, exist_ok=True)
    path = shim / "timeout"
    path.write_text(TIMEOUT_SHIM.replace("/usr/bin/env timeout", shutil.which("timeout")))
    path.chmod(0o755)
    return shim


def make(copy, target, log, env, limit):
    """Run one make target in the copy; return its exit code, or None on a time-out."""
    with log.open("w") as handle:
        process = subprocess.Popen(
            ["make", "--no-print-directory", target],
            cwd=copy,
            stdout=handle,
            stderr=subprocess.STDOUT,
            env=env,
            start_new_session=True,
        )
        try:
            return process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            pass

        # Stop the whole build or test, not only its make
        for signal_number, grace in ((signal.SIGTERM, 10), (signal.SIGKILL, None)):
            try:
                os.killpg(process.pid, signal_number)
            except ProcessLookupError:
                break
            try:
                process.wait(timeout=grace)
                break
            except subprocess.TimeoutExpired:
                continue
        process.wait()
        return None


def run_one(row, work, tracked, shim, known, limit):
    """Apply one fault to a fresh copy, build and run its test; return the outcome."""
    copy = work / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    for name in tracked:
        target = copy / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)
    if not apply_fault(copy, row):
        return "line gone", "the line is no longer in " + row["file"]

    timeouts = copy / "timeouts.txt"
    env = dict(os.environ, MAKEFLAGS="", BUILD="build", ZF_MUTANT_TIMEOUTS=str(timeouts))
    env["PATH"] = f"{shim}{os.pathsep}{env['PATH']}"
    test, build = TESTS[row["unit"]]

    # Build first, so that a build error is never taken for a kill
    if build:
        status = make(copy, build, copy / "build.log", env, limit)
        if status is None:
            return "time-out", "build took longer than the limit"
        if status != 0:
            return "no build", f"see {(copy / 'build.log').relative_to(ROOT)}"

    log = copy / "test.log"
    status = make(copy, test, log, env, limit)
    text = log.read_text(errors="replace")
    if status is None or timeouts.exists():
        return "time-out", "wall-clock limit reached, not a kill"
    if not build and re.search(r"^FAIL: \w*build", text, re.MULTILINE):
        return "no build", f"see {log.relative_to(ROOT)}"

    # Kill on a failed case that is not a known failure, named or only counted
    named = set(re.findall(r"^FAIL: *(\S+)", text, re.MULTILINE))
    counts = re.findall(r"(\d+) passed, (\d+) failed", text)
    counted = int(counts[-1][1]) if counts else 0
    if named - known:
        return "killed", ", ".join(sorted(named - known))
    if counted > len(named & known):
        return "killed", f"{counted} failed cases, {len(named & known)} of them known failures"
    # A test target with a known failure exits non-zero on the product too
    if status != 0 and not named & known:
        return "error", f"exit code {status} with no failed case, see {log.relative_to(ROOT)}"
    if named & known:
        return "survived", "only known failures failed"
    return "survived", "every case passed"


def prove_equivalent(row, work):
    """Run the committed eqy proof of a fault; only a PASS counts."""
    script = EQUIVALENT / f"{row['id']}.eqy"
    if not script.exists():
        return None
    folder = work / f"{row['id']}_eqy"
    shutil.rmtree(folder, ignore_errors=True)
    done = subprocess.run(
        ["eqy", "-f", "-d", str(folder), str(script)],
        cwd=ROOT,
        capture_output=True,
        text=True,
    )
    return done.returncode == 0 and "PASS" in (done.stdout + done.stderr)


def selected_rows(args):
    rows = read_rows(TABLE)
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    return rows


def tracked_files():
    tracked = subprocess.run(
        ["git", "ls-files"], cwd=ROOT, capture_output=True, text=True, check=True
    ).stdout.split("\n")
    return [name for name in tracked if name and (ROOT / name).is_file()]


def run_fault(args):
    """Run one fault on its copy and write its outcome for the run's report."""
    work = ROOT / "build" / "mutants"
    rows = [row for row in read_rows(TABLE) if row["id"] == args.id]
    start = time.monotonic()
    if rows:
        outcome = run_one(rows[0], work, tracked_files(), work / "shim", known_failures(), args.timeout)
    else:
        outcome = ("no row", f"{args.id} is not in the table")
    (work / f"{args.id}.outcome").write_text(json.dumps(list(outcome)))

    # Drop the build folder of a killed fault's copy, which is several hundred
    # megabytes; its logs stay beside it
    if outcome[0] == "killed":
        shutil.rmtree(work / args.id / "build", ignore_errors=True)
    minutes = (time.monotonic() - start) / 60
    say(f"{args.id} {outcome[0]} ({minutes:.1f} min)")
    return 0


def jobserver_size():
    """Slots of the calling make's jobserver: None without one, 0 when unknown."""
    flags = os.environ.get("MAKEFLAGS", "")
    if "--jobserver-auth=" not in flags:
        return None
    sizes = re.findall(r"(?:^|\s)-j(\d+)\b", flags)
    return int(sizes[-1]) if sizes else 0


def run(args):
    rows = selected_rows(args)
    if not read_rows(TABLE):
        say("the table is empty or missing")
        print("FAIL: mutant_table")
        print("mutants: 0 passed, 1 failed")
        return 1
    waivers = {row["id"]: row["reason"] for row in read_rows(WAIVERS)}
    work = ROOT / "build" / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    make_shim(work)

    # Write one make rule per fault. Under a calling make the faults take
    # their slots from its jobserver, at most --jobs at once by chaining them
    # into lanes, because each fault's build runs a parallel compile of its own.
    outcomes = [work / f"{row['id']}.outcome" for row in rows]
    for path in outcomes:
        path.unlink(missing_ok=True)
    pool = jobserver_size()
    lanes = args.jobs if pool is not None and (pool == 0 or args.jobs < pool) else 0
    lines = ["# Planted faults of this run, one rule each", ".PHONY: all"]
    lines.append("all: " + " ".join(str(path) for path in outcomes))
    for index, (row, path) in enumerate(zip(rows, outcomes)):
        before = f" | {outcomes[index - lanes]}" if lanes and index >= lanes else ""
        lines.append(f"{path}:{before}")
        lines.append(
            f"\t@{sys.executable} {Path(__file__).resolve()} run-one {row['id']} --timeout {args.timeout}"
        )
    makefile = work / "faults.mk"
    makefile.write_text("\n".join(lines) + "\n")
    command = ["make", "--no-print-directory", "-f", str(makefile), "all"]
    if pool is None:
        command.insert(1, f"-j{args.jobs}")
    say(f"running {len(rows)} faults, {args.jobs} at a time")
    subprocess.run(command, cwd=ROOT, check=False)

    # Read the outcomes; a fault whose run ended without one fails
    outcome_of = {}
    for row, path in zip(rows, outcomes):
        if path.exists():
            outcome_of[row["id"]] = tuple(json.loads(path.read_text()))
        else:
            outcome_of[row["id"]] = ("no result", "the fault's run ended without an outcome")

    # Settle survivors by proof or waiver
    passed = failed = 0
    for row in rows:
        result, detail = outcome_of[row["id"]]
        if result == "survived":
            proof = prove_equivalent(row, work)
            if proof:
                result, detail = "equivalent", f"eqy proof {row['id']}.eqy passed"
            elif proof is False:
                detail = f"eqy proof {row['id']}.eqy did not pass"
            elif row["id"] in waivers:
                result, detail = "waived", waivers[row["id"]]
        say(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: {result} ({detail})")
        if result in ("killed", "equivalent", "waived"):
            passed += 1
        else:
            print(f"FAIL: mutant_{row['id']} {result}", flush=True)
            failed += 1
    if len(waivers) > MAX_WAIVERS:
        print(f"FAIL: mutant_waivers ({len(waivers)} waived, at most {MAX_WAIVERS})")
        failed += 1
    if any(outcome_of[row["id"]][0] == "line gone" for row in rows):
        say("retire a gone line with 'scripts/mutants.py retire ID --reason \"line gone\"'")

    say(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="draw faults into the table")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="1")
    draw_parser.add_argument("--unit", nargs="*", help="draw only in these units")
    draw_parser.add_argument("--control", type=int, help="control lines among them (half by default)")
    draw_parser.add_argument("--add", action="store_true", help="add rows to an existing table")
    retire_parser = commands.add_parser("retire", help="move rows out of the table")
    retire_parser.add_argument("ids", nargs="+")
    retire_parser.add_argument("--reason", required=True, choices=["line gone", "does not build"])
    run_parser = commands.add_parser("run", help="run faults against their tests")
    run_parser.add_argument("--unit", nargs="*")
    run_parser.add_argument("--ids", nargs="*", help="run only these rows")
    run_parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    run_parser.add_argument("--timeout", type=int, default=1200)
    one_parser = commands.add_parser("run-one", help="run one fault for the run's report")
    one_parser.add_argument("id")
    one_parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "retire":
        retire(args)
        return 0
    if args.command == "run-one":
        return run_fault(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
