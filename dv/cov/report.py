#!/usr/bin/env python3
# =============================================================================
# report.py : merge coverage data and print the per-unit table
# =============================================================================

import argparse
import collections
import fnmatch
import os
import re
import subprocess
import sys

TARGET = 90.0

# Units in table order, each with the RTL files it owns
UNITS = [
    ("kz_wsp", ["rtl/wsp/*"]),
    ("kz_apb", ["rtl/apb/*"]),
    ("kz_sched", ["rtl/sched/*"]),
    ("kz_seq", ["rtl/seq/*"]),
    ("kz_bus", ["rtl/bus/*"]),
    ("kz_agen", ["rtl/slot/kz_agen.sv", "rtl/slot/kz_pattern.sv"]),
    ("kz_wbr", ["rtl/slot/kz_wbr*.sv", "rtl/common/kz_clk_mux.sv"]),
    ("kz_collar", ["rtl/slot/kz_collar.sv", "rtl/slot/kz_slot.sv"]),
    ("kz_diag", ["rtl/diag/*"]),
    ("kz_bira", ["rtl/bira/*"]),
    ("kz_fuse", ["rtl/fuse/*"]),
    ("kz_top", ["rtl/top/*", "rtl/common/*", "rtl/pkg/*"]),
]

HEADER = "# SystemC::Coverage-3"

# Comments of the code points. A block point stands for straight-line code,
# every other comment for one arm of a decision.
BLOCK = "block"
ARMS = ("if", "else", "elsif", "case", "cond_then", "cond_else")


class DataError(Exception):
    pass


# -----------------------------------------------------------------------------
# Data files
# -----------------------------------------------------------------------------
def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            raise DataError(f"field without a value: {item!r}")
        name, value = item.split("\x02", 1)
        fields[name] = value
    return fields


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if number == 1 and text != HEADER:
                raise DataError(f"{path}: first line is not '{HEADER}'")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise DataError(f"{path}:{number}: unparsed line")
            points.append((parse_key(match.group(1)), int(match.group(2))))
    return points


def source_lines(text):
    """Lines of an S field such as '117,119,126-131'."""
    lines = set()
    for item in text.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", item)
        if not match:
            raise DataError(f"unparsed source lines {text!r}")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


def rtl_path(name, root):
    name = os.path.normpath(name)
    if os.path.isabs(name):
        if not name.startswith(root + os.sep):
            return None
        name = os.path.relpath(name, root)
    return name if name.startswith("rtl" + os.sep) else None


def unit_of(path):
    for unit, patterns in UNITS:
        if any(fnmatch.fnmatch(path, pattern) for pattern in patterns):
            return unit
    return None


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path, root):
    """Line ranges of the RTL that kz_cov.vlt leaves out, each with its reason."""
    exclusions = []
    reason = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if text.startswith("//"):
                reason.append(text[2:].strip())
                continue
            if not text.startswith("coverage_off") or "-lines" not in text:
                reason = []
                continue
            match = re.fullmatch(r'coverage_off\s+-file\s+"([^"]+)"\s+-lines\s+(\d+)(?:\s*-\s*(\d+))?',
                                 text)
            if not match:
                raise DataError(f"{path}:{number}: unparsed exclusion")
            if not reason:
                raise DataError(f"{path}:{number}: exclusion without a reason above it")
            pattern = match.group(1)
            first = int(match.group(2))
            last = int(match.group(3) or first)
            files = [os.path.relpath(os.path.join(folder, name), root)
                     for folder, _, names in os.walk(os.path.join(root, "rtl")) for name in names]
            matched = [file for file in files if fnmatch.fnmatch(file, pattern)]
            if len(matched) != 1:
                raise DataError(f"{path}:{number}: '{pattern}' matches {len(matched)} RTL files")
            with open(os.path.join(root, matched[0]), encoding="utf-8") as source:
                source_text = source.read().splitlines()
            if not 1 <= first <= last <= len(source_text):
                raise DataError(f"{path}:{number}: lines {first}-{last} lie outside {matched[0]}")
            exclusions.append((matched[0], first, last, source_text[first - 1].strip(),
                               " ".join(reason)))
            reason = []
    return exclusions


# -----------------------------------------------------------------------------
# Known misses
# -----------------------------------------------------------------------------
def read_known(path):
    known = {"unit": {}, "cover": {}, "bin": {}}
    if not os.path.exists(path):
        raise DataError(f"{path} is missing")
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or parts[0] not in known:
                raise DataError(f"{path}:{number}: expected '<unit|cover|bin> <name> <reason>'")
            known[parts[0]][parts[1]] = parts[2]
    return known


# -----------------------------------------------------------------------------
# Data of the run
# -----------------------------------------------------------------------------
def collect(build, problems):
    """Data files of every entry that make test ran."""
    data_dir = os.path.join(build, "coverage")
    results_dir = os.path.join(build, "results")
    entries = sorted(name for name in os.listdir(results_dir)
                     if name.startswith(("unit_", "top_"))) if os.path.isdir(results_dir) else []
    if not entries:
        problems.append(f"no test results in {results_dir}, run make test first")
    if os.path.isdir(results_dir):
        for name in sorted(os.listdir(results_dir)):
            if name.startswith("unbuilt_"):
                problems.append(f"{name[len('unbuilt_'):]} was not built, so its tests left no data")
    files = []
    for entry in entries:
        path = os.path.join(data_dir, entry + ".dat")
        with open(os.path.join(results_dir, entry), encoding="utf-8") as handle:
            verdict = handle.read().split(" ", 1)[0]
        if os.path.isfile(path) and os.path.getsize(path) > 0:
            files.append(path)
        elif verdict == "PASS":
            problems.append(f"no coverage data from {entry}")
        else:
            problems.append(f"no coverage data from {entry}, which did not pass ({verdict})")
    return files


def merge(files, merged):
    status = subprocess.run(["verilator_coverage", "--write", merged] + files,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if status.returncode != 0 or not os.path.isfile(merged):
        print(status.stdout)
        raise DataError("verilator_coverage could not merge the data")


# -----------------------------------------------------------------------------
# Tally
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    text = []
    numbers = sorted(numbers)
    start = previous = None
    for number in numbers + [None]:
        if start is not None and number == previous + 1:
            previous = number
            continue
        if start is not None:
            text.append(str(start) if start == previous else f"{start}-{previous}")
        start = previous = number
    return ", ".join(text)


def excluded(exclusions, path, line):
    return any(file == path and first <= line <= last for file, first, last, _, _ in exclusions)


def tally(points, root, with_toggle, exclusions):
    """Folds the points of every instance and bench onto source locations."""
    lines = collections.defaultdict(int)
    arms = collections.defaultdict(int)
    toggles = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    bins = collections.defaultdict(int)

    for fields, count in points:
        kind = fields.get("t")
        if kind == "covergroup":
            if "h" not in fields:
                raise DataError(f"covergroup point without a name: {fields}")
            bins[fields["h"]] += count
            continue
        path = rtl_path(fields.get("f", ""), root)
        if path is None:
            if "rtl" in fields.get("f", "").split(os.sep):
                raise DataError(f"{fields['f']} lies outside {root}")
            continue
        # A point inside an excluded range means that the bench was built
        # without kz_cov.vlt or that the range no longer fits the file
        if kind in ("line", "branch", "user") and excluded(exclusions, path, int(fields["l"])):
            raise DataError(f"{path}:{fields['l']}: code point inside an exclusion")
        if kind in ("line", "branch"):
            comment = fields.get("o")
            if comment != BLOCK and comment not in ARMS:
                raise DataError(f"{path}:{fields.get('l')}: unknown code point '{comment}'")
            for line in source_lines(fields["S"]) if "S" in fields else ():
                if not excluded(exclusions, path, line):
                    lines[(path, line)] += count
            if comment in ARMS:
                arms[(path, int(fields["l"]), int(fields["n"]), comment)] += count
        elif kind == "user":
            covers[(path, fields.get("o", ""))] += count
        elif kind == "toggle" and with_toggle:
            toggles[(path, fields.get("l"), fields.get("n"), fields.get("o"))] += count
        elif kind != "toggle":
            raise DataError(f"{path}: unknown point type '{kind}'")
    return lines, arms, toggles, covers, bins


def write_misses(path, lines, arms, covers):
    by_file = collections.defaultdict(lambda: ([], [], []))
    for (file, line), count in lines.items():
        if count == 0:
            by_file[file][0].append(line)
    for (file, line, column, comment), count in arms.items():
        if count == 0:
            by_file[file][1].append((line, column, comment))
    for (file, name), count in covers.items():
        if count == 0:
            by_file[file][2].append(name)
    with open(path, "w", encoding="utf-8") as handle:
        for file in sorted(by_file):
            missed_lines, missed_arms, missed_covers = by_file[file]
            handle.write(f"{file}\n")
            if missed_lines:
                handle.write(f"  lines     {ranges(missed_lines)}\n")
            for line, column, comment in sorted(missed_arms):
                handle.write(f"  branch    {line}:{column} {comment}\n")
            for name in sorted(missed_covers):
                handle.write(f"  cover     {name}\n")


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", help="build folder of make test")
    parser.add_argument("--known", default="dv/cov/known_misses.txt")
    parser.add_argument("--exclusions", default="dv/cov/kz_cov.vlt")
    parser.add_argument("--toggle", action="store_true", help="add a toggle column, not gated")
    args = parser.parse_args()

    root = os.path.realpath(os.getcwd())
    data_dir = os.path.join(args.build, "coverage")
    problems = []

    try:
        known = read_known(args.known)
        exclusions = read_exclusions(args.exclusions, root)
        files = collect(args.build, problems)
        if not files:
            raise DataError("no coverage data to merge")
        merged = os.path.join(data_dir, "merged.dat")
        merge(files, merged)
        lines, arms, toggles, covers, bins = tally(read_points(merged), root, args.toggle,
                                                   exclusions)
    except (DataError, OSError, KeyError, ValueError) as error:
        for problem in problems:
            print(f"coverage: {problem}")
        if isinstance(error, KeyError):
            print(f"coverage: a code point of the merged data lacks the field {error}")
        else:
            print(f"coverage: {error}")
        print("coverage: FAILED")
        return 1

    subprocess.run(["verilator_coverage", "--annotate", os.path.join(data_dir, "annotated"),
                    merged], stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    misses = os.path.join(data_dir, "misses.txt")
    write_misses(misses, lines, arms, covers)

    # Per-unit figures
    names = [unit for unit, _ in UNITS] + ["block"]
    figures = {name: {"line": [0, 0], "branch": [0, 0], "toggle": [0, 0], "cover": [0, 0]}
               for name in names}
    sources = [("line", lines), ("branch", arms), ("toggle", toggles), ("cover", covers)]
    for kind, table in sources:
        for key, count in table.items():
            unit = unit_of(key[0])
            if unit is None:
                problems.append(f"{key[0]} belongs to no unit")
                continue
            for name in (unit, "block"):
                figures[name][kind][1] += 1
                figures[name][kind][0] += 1 if count > 0 else 0

    print()
    heading = f"{'Unit':<10} {'Lines':>20} {'Branches':>20} {'Cover':>7}"
    if args.toggle:
        heading += f" {'Toggles':>22}"
    print(heading + "  Verdict")
    under = []
    for name in names:
        tally_of = figures[name]
        cells = [f"{percent(*tally_of[kind]):5.1f}% {tally_of[kind][0]:>6}/{tally_of[kind][1]:<6}"
                 for kind in ("line", "branch")]
        row = f"{name:<10} {cells[0]:>20} {cells[1]:>20} {tally_of['cover'][0]:>3}/{tally_of['cover'][1]:<3}"
        if args.toggle:
            row += f" {percent(*tally_of['toggle']):5.1f}% {tally_of['toggle'][0]:>7}/{tally_of['toggle'][1]:<7}"
        if tally_of["line"][1] == 0:
            problems.append(f"no line points for {name}")
        low = [kind for kind in ("line", "branch") if percent(*tally_of[kind]) < TARGET]
        if not low:
            verdict = "met"
            if name in known["unit"]:
                verdict += ", listed in known misses"
        elif name in known["unit"]:
            verdict = f"under target, listed: {known['unit'][name]}"
        else:
            verdict = f"under target ({', '.join(low)})"
            under.append(name)
        print(f"{row}  {verdict}")
    print(f"Missed lines and branch arms per file: {misses}")

    # Exclusions
    print()
    print(f"Exclusions of {args.exclusions}: {len(exclusions)}")
    for file, first, last, text, reason in exclusions:
        print(f"  {file}:{first}-{last} '{text[:40]}': {reason}")

    # KZ_COVER points
    print()
    unhit = []
    hit_count = sum(1 for count in covers.values() if count > 0)
    print(f"KZ_COVER points: {hit_count} of {len(covers)} hit")
    for (path, name), count in sorted(covers.items()):
        if count > 0:
            continue
        if name in known["cover"]:
            print(f"  unhit {name} ({path}), listed: {known['cover'][name]}")
        else:
            print(f"  unhit {name} ({path})")
            unhit.append(name)
    if not covers:
        problems.append("no KZ_COVER point in the data")

    # Functional bins, grouped by covergroup
    print()
    groups = collections.defaultdict(list)
    for name, count in bins.items():
        groups[name.split(".", 1)[0]].append((name, count))
    total_hit = sum(1 for count in bins.values() if count > 0)
    print(f"Functional bins: {total_hit} of {len(bins)} hit")
    for group in sorted(groups):
        members = groups[group]
        group_hit = sum(1 for _, count in members if count > 0)
        print(f"  {group:<24} {group_hit:>4} of {len(members):<4} hit")
    missed_bins = []
    for name, count in sorted(bins.items()):
        if count > 0:
            continue
        if name in known["bin"]:
            print(f"  missed {name}, listed: {known['bin'][name]}")
        else:
            print(f"  missed {name}")
            missed_bins.append(name)
    if not bins:
        problems.append("no functional bins in the data")

    # Verdict
    print()
    for problem in problems:
        print(f"coverage: {problem}")
    for name in under:
        print(f"coverage: {name} is under the {TARGET:.0f}% target and not listed")
    for name in unhit:
        print(f"coverage: KZ_COVER point {name} was not hit and is not listed")
    for name in missed_bins:
        print(f"coverage: bin {name} was not hit and is not listed")
    failed = bool(problems or under or unhit or missed_bins)
    print("coverage: " + ("FAILED" if failed else "targets met or listed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
