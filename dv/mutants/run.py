#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""Run every row of the mutant table against its test on a copy of the tree."""

import argparse
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]
PARALLEL = 4
TIMEOUT = 1200

# Results that make the run fail, because the row or its test must be fixed
TABLE_PROBLEMS = ("not applied", "no test", "build error", "timeout")


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_table(table):
    rows = []
    problems = []
    seen = set()
    for number, text in enumerate(table.read_text().splitlines(), start=1):
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS) or not fields[3].isdigit() or fields[0] in seen:
            problems.append(f"{table.name}:{number}: malformed row")
            continue
        seen.add(fields[0])
        rows.append(dict(zip(COLUMNS, fields)))
    return rows, problems


def test_exists(tree, tests):
    top_list = tree / "dv" / "tests" / "top.list"
    names = []
    if top_list.exists():
        names = [line.split()[0] for line in top_list.read_text().splitlines()
                 if line.strip() and not line.startswith("#")]
    for test in tests.split(","):
        if test.startswith("unit/"):
            if not (tree / "dv" / test / "Makefile").exists():
                return False
        elif test.split()[0] not in names:
            return False
    return True


# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------
def copy_tree(destination):
    files = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard", "-z"],
                           cwd=ROOT, capture_output=True, check=True).stdout.split(b"\0")
    shutil.rmtree(destination, ignore_errors=True)
    for name in filter(None, files):
        source = ROOT / name.decode()
        if source.is_file():
            target = destination / name.decode()
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)


def apply(tree, row):
    path = tree / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1

    # Edits above a drawn line move it. The row then follows its text, but
    # only where that text occurs exactly once in the file.
    if index >= len(lines) or row["old"] not in lines[index]:
        places = [number for number, text in enumerate(lines) if row["old"] in text]
        if len(places) != 1:
            return False
        index = places[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return True


def run_mutant(row, work):
    tree = work / row["id"]
    log = work / f"{row['id']}.log"
    copy_tree(tree)

    if not apply(tree, row):
        result = "not applied"
    elif not test_exists(tree, row["test"]):
        result = "no test"
    else:
        # A mutant that fails to compile is an error, never a kill
        lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-f", "rtl/kz_top.f",
                               "--top-module", "kz_top"], cwd=tree, capture_output=True, text=True)
        if lint.returncode != 0:
            log.write_text(lint.stdout + lint.stderr)
            result = "build error"
        else:
            try:
                # A row may name several tests, and any failing one kills it
                test = subprocess.run(["dv/run_tests.sh"] + row["test"].split(","), cwd=tree,
                                      capture_output=True, text=True, timeout=TIMEOUT)
                details = [path.read_text(errors="replace")
                           for path in sorted((tree / "build").glob("*/*.log"))]
                log.write_text("\n".join([test.stdout + test.stderr] + details))
                result = {0: "survived", 1: "killed"}.get(test.returncode, "build error")
            except subprocess.TimeoutExpired:
                # Only the testbench cycle watchdog counts as a kill
                result = "timeout"

    shutil.rmtree(tree, ignore_errors=True)
    return result


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "mutants.tsv")
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "mutants")
    args = parser.parse_args()

    if not args.table.exists():
        sys.exit(f"mutants: {args.table} is missing")
    rows, problems = read_table(args.table)
    for problem in problems:
        print(f"mutants: {problem}")
    if problems:
        sys.exit(1)
    if not rows:
        print("mutants: the table holds no row")
        return

    args.work.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=PARALLEL) as pool:
        results = list(pool.map(lambda row: run_mutant(row, args.work), rows))

    print(f"{'id':<6} {'unit':<8} {'where':<32} {'test':<28} result")
    for row, result in zip(rows, results):
        where = f"{row['file']}:{row['line']}"
        print(f"{row['id']:<6} {row['unit']:<8} {where:<32} {row['test']:<28} {result}")

    killed = sum(result.startswith("killed") for result in results)
    survived = results.count("survived")
    broken = sum(result in TABLE_PROBLEMS for result in results)
    print(f"mutants: {killed} killed, {survived} survived, {broken} not run")
    if broken:
        sys.exit(1)


if __name__ == "__main__":
    main()
