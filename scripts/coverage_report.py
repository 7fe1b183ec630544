#!/usr/bin/env python3
"""Line and branch coverage of the RTL per unit, from merged Verilator data"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

# Checkers and bind files are verification code, not design
SKIP_FILES = re.compile(r"_(checker|binds?)\.sv$")
POINT = re.compile(r"^C '(.*)' (\d+)$")


def say(text):
    print(f"coverage: {text}", flush=True)


def design_file(path):
    parts = Path(path).parts
    if "rtl" not in parts:
        return None
    relative = Path(*parts[parts.index("rtl"):])
    if SKIP_FILES.search(relative.name):
        return None
    return relative


def unit_of(relative):
    return relative.parts[1] if len(relative.parts) > 2 else "top"


def read_info(path):
    """Lines and branches per design file, from the lcov export"""
    files = {}
    current = None
    for text in Path(path).read_text().splitlines():
        if text.startswith("SF:"):
            relative = design_file(text[3:])
            current = None
            if relative is not None:
                current = files.setdefault(relative, {"lines": {}, "branches": {}})
        elif current is None:
            continue
        elif text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            current["lines"][int(line)] = current["lines"].get(int(line), 0) + int(count)
        elif text.startswith("BRDA:"):
            line, block, branch, count = text[5:].split(",")
            key = (int(line), block, branch)
            hits = 0 if count == "-" else int(count)
            current["branches"][key] = current["branches"].get(key, 0) + hits
    return files


def point_fields(text):
    """Fields and count of one point line of a coverage data file"""
    match = POINT.match(text)
    if not match:
        return None, 0
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
    return fields, int(match.group(2))


def filter_data(source, target):
    """Keep the line and branch points of design files"""
    kept = 0
    with open(target, "w", encoding="latin-1") as out:
        for text in Path(source).read_text(encoding="latin-1").splitlines():
            fields, _ = point_fields(text)
            if fields is None:
                out.write(text + "\n")
            elif fields.get("t") in ("line", "branch") and design_file(fields.get("f", "")):
                out.write(text + "\n")
                kept += 1
    return kept


def read_cover_points(path):
    """SVA cover points (user coverage), hit or not, per point name"""
    points = {}
    for text in Path(path).read_text(encoding="latin-1").splitlines():
        fields, count = point_fields(text)
        if fields is None or fields.get("t") != "user":
            continue
        key = (fields.get("f", "?"), fields.get("l", "?"), fields.get("o", ""))
        points[key] = points.get(key, 0) + count
    return points


def ratio(hit, total):
    return 100.0 * hit / total if total else 0.0


def ranges(numbers):
    """Compact line ranges: 10-14, 20"""
    out = []
    for number in sorted(numbers):
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in out)


WRITTEN = re.compile(r"coverage written to (\S+)")


def case_data(folder):
    """Count files named in the log of every case of the run, by case. The
    cases come from the run's own makefile, so a case without a log is
    missing, not skipped. None when the run left no makefile."""
    makefile = Path(folder) / "cases.mk"
    if not makefile.is_file():
        return None
    names = []
    for text in makefile.read_text().splitlines():
        if text.startswith("all:"):
            names = [Path(target).stem for target in text[4:].split()]
    files = {}
    for name in names:
        log = Path(folder) / f"{name}.log"
        text = log.read_text(errors="replace") if log.is_file() else None
        files[name] = None if text is None else [Path(path) for path in WRITTEN.findall(text)]
    return files


def check_data(folder, no_model, plain, listing):
    """Fail every case without a readable count file, then list the files"""
    files = case_data(folder)
    failed = 0
    bad = set()
    if not files:
        say(f"no case list in {folder}")
        print("FAIL: coverage_data (no case of the suite ran)")
        files = {}
        failed += 1
    for name, paths in files.items():
        if paths is None:
            print(f"FAIL: coverage_data_{name} (no log)")
            failed += 1
            bad.add(name)
            continue
        if not paths:
            if name in no_model:
                say(f"{name} builds no model and writes no counts")
                continue
            if name in plain:
                say(f"{name} runs on a build without coverage and writes no counts")
                continue
            print(f"FAIL: coverage_data_{name} (its log names no count file)")
            failed += 1
            bad.add(name)
            continue
        for path in paths:
            points = 0
            if path.is_file():
                for text in path.read_text(encoding="latin-1").splitlines():
                    fields, _ = point_fields(text)
                    if fields is not None:
                        points += 1
            if not points:
                print(f"FAIL: coverage_data_{name} ({path} is missing or holds no point)")
                failed += 1
                bad.add(name)
    named = sum(len(paths or []) for paths in files.values())
    say(f"{named} count files from {len(files)} cases, {len(bad)} cases without usable data")
    with open(listing, "w") as out:
        for paths in files.values():
            out.writelines(f"{path}\n" for path in paths or [])
    if failed:
        print(f"coverage: 0 passed, {failed} failed")
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filter", nargs=2, metavar=("MERGED", "DESIGN"),
                        help="only write the design's line and branch points to DESIGN")
    parser.add_argument("--check", nargs=2, metavar=("CASES", "LISTING"),
                        help="check the count files named in the case logs and list them")
    parser.add_argument("--no-model", nargs="*", default=[],
                        help="cases that build no model and so write no counts")
    parser.add_argument("--plain", nargs="*", default=[],
                        help="cases that run on builds without coverage")
    parser.add_argument("--info")
    parser.add_argument("--data")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--worst", type=int, default=12)
    args = parser.parse_args()
    if args.filter:
        kept = filter_data(*args.filter)
        say(f"{kept} line and branch points of the design kept")
        return 0 if kept else 1
    if args.check:
        return check_data(args.check[0], set(args.no_model), set(args.plain), args.check[1])
    if not (args.info and args.data):
        parser.error("--info and --data are needed for the report")

    for path in (args.info, args.data):
        if not Path(path).is_file():
            say(f"{path} does not exist")
            print("FAIL: coverage_data")
            print("coverage: 0 passed, 1 failed")
            return 1
    files = read_info(args.info)
    if not files:
        say("no design file in the coverage data")
        print("FAIL: coverage_data")
        print("coverage: 0 passed, 1 failed")
        return 1

    # Sum per unit and for the slice
    units = defaultdict(lambda: [0, 0, 0, 0])
    for relative, data in files.items():
        entry = units[unit_of(relative)]
        entry[0] += sum(1 for count in data["lines"].values() if count)
        entry[1] += len(data["lines"])
        entry[2] += sum(1 for count in data["branches"].values() if count)
        entry[3] += len(data["branches"])
    total = [sum(entry[index] for entry in units.values()) for index in range(4)]

    print()
    print(f"{'unit':<12} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>9}")
    for unit in sorted(units, key=lambda name: ratio(units[name][0], units[name][1])):
        hit, lines, taken, branches = units[unit]
        print(f"{unit:<12} {hit:>7} / {lines:<5} {ratio(hit, lines):>7.1f} "
              f"{taken:>7} / {branches:<5} {ratio(taken, branches):>9.1f}")
    print(f"{'slice':<12} {total[0]:>7} / {total[1]:<5} {ratio(total[0], total[1]):>7.1f} "
          f"{total[2]:>7} / {total[3]:<5} {ratio(total[2], total[3]):>9.1f}")

    # Least covered files with their lines never reached
    print()
    print(f"least covered files (lines never reached, by line number):")
    worst = sorted(files, key=lambda name: ratio(
        sum(1 for count in files[name]["lines"].values() if count), len(files[name]["lines"])))
    for relative in worst[: args.worst]:
        data = files[relative]
        hit = sum(1 for count in data["lines"].values() if count)
        cold = [line for line, count in data["lines"].items() if not count]
        untaken = sorted({line for (line, _, _), count in data["branches"].items() if not count})
        print(f"  {relative}: {ratio(hit, len(data['lines'])):.1f} % of {len(data['lines'])} lines")
        if cold:
            print(f"    lines: {ranges(cold)}")
        if untaken:
            print(f"    branches never taken at lines: {ranges(untaken)}")

    # Cover points of the checkers
    points = read_cover_points(args.data)
    hit_points = sum(1 for count in points.values() if count)
    print()
    say(f"cover points: {hit_points} of {len(points)} hit")
    for (name, line, comment), count in sorted(points.items()):
        if not count:
            print(f"  never hit: {name}:{line} {comment}")

    # Slice figures against the target
    passed = failed = 0
    for kind, hit, count in (("line", total[0], total[1]), ("branch", total[2], total[3])):
        value = ratio(hit, count)
        if value >= args.target:
            passed += 1
        else:
            print(f"FAIL: coverage_{kind} ({value:.1f} % of the slice, target {args.target:g} %)")
            failed += 1
    say(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
