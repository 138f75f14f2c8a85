#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""Run every row of the mutant table against its test on a copy of the tree."""

import argparse
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

import equiv

ROOT = Path(__file__).resolve().parents[2]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]
JOBS_PER_ROW = 2
TIMEOUT = 3600

# Rows on the top-level testbench build it on the reduced cluster, which
# compiles in a third of the CPU time of the default one. A row that needs
# the default cluster says so in a comment line that starts with
# "# M<nn> runs on the default cluster".
MUTANT_CLUSTER = "pnr"
DEFAULT_CLUSTER = re.compile(r"^#\s*(M\d+) runs on the default cluster\b")

# The DFG optimizer numbers the temporaries it adds across the whole model,
# so a fault shifts the names in the class header and every C++ file misses
# the compiler cache. Without it most rows recompile a handful of files.
# The options of the reduced cluster are those of its build in make test
# (PNR_OPTIONS in dv/run_tests.sh), so after make test the reference run
# compiles nothing.
CLUSTER_OPTIONS = {"default": "-fno-dfg", "pnr": "+define+KZ_PNR_CLUSTER -fno-dfg"}

# Results that make the run fail, because the row or its test must be fixed
TABLE_PROBLEMS = ("not applied", "no test", "build error", "timeout", "reference failed",
                  "proof error")

# A test entry equiv/<module> proves the mutated module equal to the tree's
# (dv/mutants/equiv.py). It runs only when the row's simulations leave it
# alive, because an RTL assertion may still kill a fault that the proof,
# which compares values only, calls equivalent.
PROOF_PREFIX = "equiv/"

# A survivor passes only when the table argues it, in a comment line that
# starts with "# M<nn> is waived", and no more than MAX_WAIVED rows may be
MAX_WAIVED = 2
WAIVER = re.compile(r"^#\s*(M\d+) is waived\b")

# A row whose text occurs on several lines of its file may name the line
# above its own, in a comment line "# M<nn> sits below: <text>"
ANCHOR = re.compile(r"^#\s*(M\d+) sits below: (.+?)\s*$")

# Exit codes of dv/run_tests.sh
OUTCOME = {0: "survived", 1: "killed", 2: "build error", 3: "timeout"}


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_table(table):
    rows = []
    problems = []
    seen = set()
    waived = set()
    default_cluster = set()
    anchors = {}
    for number, text in enumerate(table.read_text().splitlines(), start=1):
        match = ANCHOR.match(text)
        if match:
            anchors[match.group(1)] = match.group(2)
        match = WAIVER.match(text)
        if match:
            waived.add(match.group(1))
        match = DEFAULT_CLUSTER.match(text)
        if match:
            default_cluster.add(match.group(1))
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS) or not fields[3].isdigit() or fields[0] in seen:
            problems.append(f"{table.name}:{number}: malformed row")
            continue
        seen.add(fields[0])
        row = dict(zip(COLUMNS, fields))
        row["cluster"] = "default" if fields[0] in default_cluster else MUTANT_CLUSTER
        row["anchor"] = anchors.get(fields[0])
        rows.append(row)
    if len(waived) > MAX_WAIVED:
        problems.append(f"{table.name}: {len(waived)} rows waived, at most {MAX_WAIVED} may be")
    return rows, problems, waived


def rtl_modules(tree):
    """Module names defined in the sources of the shipped file list."""
    names = set()
    for path in equiv.sources(tree)[1]:
        if path.is_file():
            names.update(re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE))
    return names


def split_tests(tests):
    """Simulation entries and proof modules of a test column."""
    entries = tests.split(",")
    proofs = [entry[len(PROOF_PREFIX):] for entry in entries if entry.startswith(PROOF_PREFIX)]
    return [entry for entry in entries if not entry.startswith(PROOF_PREFIX)], proofs


def test_exists(tree, tests):
    # A test of the reduced-cluster list is named pnr/<name>, as in dv/run_tests.sh
    names = []
    for listed, prefix in (("top.list", ""), ("top_pnr.list", "pnr/")):
        top_list = tree / "dv" / "tests" / listed
        if top_list.exists():
            names += [prefix + line.split()[0] for line in top_list.read_text().splitlines()
                      if line.strip() and not line.startswith("#")]
    simulations, proofs = split_tests(tests)
    if proofs and not set(proofs) <= rtl_modules(tree):
        return False
    for test in simulations:
        if test.startswith("unit/"):
            # unit/bira.rows2 is one part of the split unit/bira bench
            if not (tree / "dv" / test.split(".")[0] / "Makefile").exists():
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


def loose(text):
    """Pattern for text in which every run of whitespace matches any run."""
    parts = re.split(r"(\s+)", text)
    return re.compile("".join(r"\s+" if part.isspace() else re.escape(part)
                              for part in parts if part))


def place(lines, row):
    """Line index where the row applies and the rule that chose it, or None."""
    old = loose(row["old"])
    whole = loose(row["old"].strip())
    index = int(row["line"]) - 1

    # Edits above a drawn line move it. The row then follows its text where
    # that text occurs once in the file, or else once as a whole line, or
    # else as the whole line nearest the drawn one. Text is compared with
    # runs of whitespace collapsed, so that a realigned line still matches.
    bodies = [text.rstrip("\r\n") for text in lines]
    if row.get("anchor"):
        anchor = loose(row["anchor"].strip())
        above = [number for number in range(1, len(bodies))
                 if whole.fullmatch(bodies[number].strip())
                 and anchor.fullmatch(bodies[number - 1].strip())]
        return (above[0], "below its anchor") if len(above) == 1 else None
    if index < len(bodies) and old.search(bodies[index]):
        return index, "drawn line"
    places = [number for number, text in enumerate(bodies) if old.search(text)]
    if len(places) == 1:
        return places[0], "only occurrence"
    places = [number for number in places if whole.fullmatch(bodies[number].strip())]
    if len(places) == 1:
        return places[0], "only whole line"
    distances = sorted((abs(number - index), number) for number in places)
    if len(distances) > 1 and distances[0][0] < distances[1][0]:
        return distances[0][1], f"nearest of {len(places)} whole lines"
    return None


def apply(tree, row):
    path = tree / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    found = place(lines, row)
    if found is None:
        return None
    index, _ = found
    text = lines[index]
    body = text.rstrip("\r\n")
    match = loose(row["old"]).search(body)
    lines[index] = body[:match.start()] + row["new"] + body[match.end():] + text[len(body):]
    path.write_text("".join(lines))
    return index + 1


def run_tree(tree, tests, log, environment):
    """Run tests in a copy and return the exit code of dv/run_tests.sh and its CPU seconds.

    The CPU seconds are those of the runner and every process it waited for.
    A time-out ends the whole process group and returns None as the code.
    """
    output = log.with_suffix(".out")
    with open(output, "w") as stream:
        test = subprocess.Popen(["dv/run_tests.sh"] + tests, cwd=tree, env=environment,
                                stdout=stream, stderr=subprocess.STDOUT, text=True,
                                start_new_session=True)
        deadline = time.monotonic() + TIMEOUT
        timed_out = False
        while True:
            pid, status, usage = os.wait4(test.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() > deadline:
                timed_out = True
                os.killpg(test.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(test.pid, 0)
                break
            time.sleep(1)
    test.returncode = os.waitstatus_to_exitcode(status)
    cpu = round(usage.ru_utime + usage.ru_stime)
    details = [path.read_text(errors="replace")
               for path in sorted((tree / "build").glob("*/*.log"))]
    with open(log, "a") as text:
        text.write("\n".join([output.read_text(errors="replace")] + details) + "\n")
    output.unlink()
    return (None if timed_out else test.returncode), cpu


def combined(codes):
    """Exit code of several runs, ranked as dv/run_tests.sh ranks its entries."""
    for code in (None, 1, 2, 3):
        if code in codes:
            return code
    return max(codes)


def run_mutant(row, work, environment):
    tree = work / row["id"]
    start = time.monotonic()
    copy_tree(tree)
    cpu = 0
    log = work / f"{row['id']}.log"
    log.unlink(missing_ok=True)

    simulations, proofs = split_tests(row["test"])
    result = "survived"
    if apply(tree, row) is None:
        result = "not applied"
    elif not test_exists(tree, row["test"]):
        result = "no test"
    elif simulations:
        # A row may name several tests, and any failing one kills it. Only
        # the testbench cycle watchdog counts as a kill, never a wall-clock
        # time-out. The unit benches of a row run before its top-level tests,
        # which run only when no bench has killed the row, because a rebuild
        # of the top-level testbench costs more than any bench.
        units = [test for test in simulations if test.startswith("unit/")]
        stages = [stage for stage in (units, [test for test in simulations if test not in units])
                  if stage]
        codes = []
        for stage in stages:
            code, seconds = run_tree(tree, stage, log,
                                     dict(environment, TB_OPTIONS=CLUSTER_OPTIONS[row["cluster"]]))
            codes.append(code)
            cpu += seconds
            if code in (1, None):
                break
        code = combined(codes)
        result = "timeout" if code is None else OUTCOME.get(code, "build error")

    if result == "survived" and proofs:
        result = prove(row, tree, proofs, work)

    shutil.rmtree(tree, ignore_errors=True)
    return result, round(time.monotonic() - start), cpu


def prove(row, tree, proofs, work):
    """Result of the equivalence proofs that a surviving row names."""
    verdicts = []
    for top in proofs:
        verdict, seconds, detail = equiv.prove(ROOT, tree, top, work / f"{row['id']}_{top}")
        verdicts.append(verdict)
        with open(work / f"{row['id']}.log", "a") as log:
            log.write(f"equiv: {top} {verdict} in {seconds} s{', ' + detail if detail else ''}\n")
    if any(verdict in ("error", "timeout") for verdict in verdicts):
        return "proof error"
    if all(verdict == "equivalent" for verdict in verdicts):
        return "proved"
    return "survived"


def run_reference(cluster, tests, work, environment):
    """Run the top-level tests of the rows on an unmutated copy.

    A row on the reduced cluster is killed only by a test that passes there
    without its fault, which make test does not show. The run also fills the
    compiler cache that the rows of this cluster rebuild from.
    """
    tree = work / f"reference_{cluster}"
    start = time.monotonic()
    copy_tree(tree)
    (work / f"reference_{cluster}.log").unlink(missing_ok=True)
    code, cpu = run_tree(tree, sorted(tests), work / f"reference_{cluster}.log",
                         dict(environment, TB_OPTIONS=CLUSTER_OPTIONS[cluster], FIRST_FAIL="0"))
    shutil.rmtree(tree, ignore_errors=True)
    return code == 0, round(time.monotonic() - start), cpu


def check(rows):
    """Apply every row to a scratch copy of its file, without building."""
    problems = 0
    print(f"{'id':<6} {'where':<34} {'applied':>7}  result")
    for row in rows:
        source = ROOT / row["file"]
        with tempfile.TemporaryDirectory() as scratch:
            tree = Path(scratch)
            target = tree / row["file"]
            if source.is_file():
                target.parent.mkdir(parents=True, exist_ok=True)
                shutil.copy2(source, target)
            found = place(source.read_text().splitlines(), row) if source.is_file() else None
            line = apply(tree, row)
            if line is None:
                result = "not applied"
            else:
                before = source.read_text().splitlines()
                after = target.read_text().splitlines()
                changed = [number for number, (old, new) in enumerate(zip(before, after), start=1)
                           if old != new]
                if len(before) != len(after) or changed != [line]:
                    result = "changed " + (", ".join(map(str, changed)) or "nothing")
                elif not test_exists(ROOT, row["test"]):
                    result = "no test"
                else:
                    result = "ok, " + found[1]
        problems += not result.startswith("ok")
        where = f"{row['file']}:{row['line']}"
        print(f"{row['id']:<6} {where:<34} {line or '-':>7}  {result}")
    print(f"mutants: {len(rows) - problems} of {len(rows)} rows apply once, {problems} do not")
    return problems == 0


def top_level(row):
    """True for a row that needs the top-level testbench."""
    return any(not test.startswith("unit/") for test in split_tests(row["test"])[0])


def costs(table):
    """CPU seconds of each build and run of make test, by entry name."""
    cost = {}
    if table.exists():
        for line in table.read_text().splitlines():
            fields = line.split("\t")
            if len(fields) == 3 and fields[2].isdigit():
                cost[fields[0]] = int(fields[2])
    return cost


def row_cost(row, cost):
    """CPU seconds of the benches and tests a row names, unit/bira counting all its parts."""
    total = 0
    for test in split_tests(row["test"])[0]:
        if test.startswith("unit/"):
            for name, seconds in cost.items():
                entry = name.split(" ")[-1]
                if entry == test or entry.startswith(test + "."):
                    total += seconds
        else:
            total += cost.get(f"run {test}_s1", 0)
    return total


def schedule(rows, work, environment, parallel, records):
    """Run the rows, each top-level row after the reference run of its cluster.

    The reference runs start first, and the unit-bench rows fill the other
    slots until a reference has passed. Its top-level rows then go ahead of
    the unit-bench rows that are left, because they take longest.
    """
    references = {}
    for row in rows:
        if top_level(row):
            tests = references.setdefault(row["cluster"], set())
            tests.update(test for test in split_tests(row["test"])[0]
                         if not test.startswith("unit/"))
    waiting = {cluster: [index for index, row in enumerate(rows)
                         if top_level(row) and row["cluster"] == cluster]
               for cluster in references}
    units = [index for index, row in enumerate(rows) if not top_level(row)]
    ready = []
    outcomes = {}

    with ThreadPoolExecutor(max_workers=parallel) as pool:
        running = {pool.submit(run_reference, cluster, tests, work, environment): cluster
                   for cluster, tests in references.items()}
        while running or ready or units:
            while len(running) < parallel and (ready or units):
                index = ready.pop(0) if ready else units.pop(0)
                running[pool.submit(run_mutant, rows[index], work, environment)] = index
            done, _ = wait(running, return_when=FIRST_COMPLETED)
            for future in done:
                task = running.pop(future)
                if isinstance(task, int):
                    outcomes[task] = future.result()
                    continue
                passed, seconds, cpu = future.result()
                records.append((f"mutant reference_{task}", seconds, cpu))
                print(f"mutants: reference run on the {task} cluster "
                      f"{'passed' if passed else 'FAILED'} in {seconds} s, {cpu} s CPU, "
                      f"see {work / f'reference_{task}.log'}", flush=True)
                if passed:
                    ready.extend(waiting[task])
                else:
                    outcomes.update((index, ("reference failed", 0, 0)) for index in waiting[task])
    return [outcomes[index] for index in range(len(rows))]


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "mutants.tsv")
    parser.add_argument("--build", type=Path, default=ROOT / "build",
                        help="build folder of make test, whose compiler cache and times are used")
    parser.add_argument("--parallel", type=int, help="rows at a time, half the cores by default")
    parser.add_argument("--check", action="store_true",
                        help="apply every row to a scratch copy of its file, without building")
    parser.add_argument("ids", nargs="*", help="rows to run, all by default")
    args = parser.parse_args()

    if not args.table.exists():
        sys.exit(f"mutants: {args.table} is missing")
    rows, problems, waived = read_table(args.table)
    for problem in problems:
        print(f"mutants: {problem}")
    if problems:
        sys.exit(1)
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"mutants: no row {', '.join(sorted(unknown))}")
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("mutants: the table holds no row")
        return
    if args.check:
        sys.exit(0 if check(rows) else 1)

    build = args.build if args.build.is_absolute() else ROOT / args.build
    work = build / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    cores = len(os.sched_getaffinity(0))
    parallel = args.parallel or max(2, cores // JOBS_PER_ROW)

    # Every copy compiles through the cache of make test, so a row recompiles
    # only the C++ files its fault changes. Each copy hashes its paths
    # relative to its own root, so the copies and the tree share entries.
    # The unit benches and the top-level testbench are built with coverage as
    # in make test, because that build is in the cache already. The coverage
    # counters change no verdict.
    environment = dict(os.environ, OBJCACHE="ccache", CCACHE_DIR=str(build / "ccache"),
                       CCACHE_NOHASHDIR="1", JOBS=str(JOBS_PER_ROW), TB_JOBS=str(JOBS_PER_ROW),
                       CHAIN_JOBS="1", UNIT_JOBS="1", BUILD="build", FIRST_FAIL="1",
                       COVERAGE="1", UNIT_COVERAGE="1")
    environment.pop("CCACHE_BASEDIR", None)

    # Longest rows first, as far as the times of make test tell
    cost = costs(build / "results" / "cpu.tsv")
    order = sorted(range(len(rows)), key=lambda index: -row_cost(rows[index], cost))
    records = []
    outcomes = schedule([rows[index] for index in order], work, environment, parallel, records)
    outcomes = dict(zip(order, outcomes))
    results = [outcomes[index][0] for index in range(len(rows))]

    print(f"{'id':<6} {'unit':<8} {'where':<34} {'cluster':<8} {'time':>6} {'CPU':>6}  "
          f"{'result':<16} test")
    for index, row in enumerate(rows):
        where = f"{row['file']}:{row['line']}"
        cluster = row["cluster"] if top_level(row) else "-"
        result, seconds, cpu = outcomes[index]
        print(f"{row['id']:<6} {row['unit']:<8} {where:<34} {cluster:<8} {seconds:>4} s "
              f"{cpu:>4} s  {result:<16} {row['test']}")

    # CPU seconds of every row and reference run, and of the rest (copies and
    # proofs), which .ci/run ranks with the entries of make test
    records += [(f"mutant {row['id']}", outcomes[index][1], outcomes[index][2])
                for index, row in enumerate(rows)]
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    own = resource.getrusage(resource.RUSAGE_SELF)
    total = round(children.ru_utime + children.ru_stime + own.ru_utime + own.ru_stime)
    counted = sum(record[2] for record in records)
    with open(work / "cpu.tsv", "w") as table:
        for name, seconds, cpu in records:
            table.write(f"{name}\t{seconds}\t{cpu}\n")
        table.write(f"mutant copies and proofs\t0\t{max(0, total - counted)}\n")
    print(f"mutants: {sum(outcome[2] for outcome in outcomes.values())} s CPU in the rows, "
          f"{total} s CPU in all, see {work / 'cpu.tsv'}")

    killed = sum(result.startswith("killed") for result in results)
    proved = results.count("proved")
    survived = results.count("survived")
    broken = sum(result in TABLE_PROBLEMS for result in results)
    unwaived = [row["id"] for row, result in zip(rows, results)
                if result == "survived" and row["id"] not in waived]
    print(f"mutants: {len(rows)} rows, {killed} killed, {proved} proved equivalent, "
          f"{survived} survived ({survived - len(unwaived)} waived), {broken} not run")
    if broken or unwaived:
        sys.exit(1)


if __name__ == "__main__":
    main()
