#!/usr/bin/env python3
# =============================================================================
# run.py : run every SymbiYosys proof and report each result
# =============================================================================
"""Run the proofs of dv/formal one after the other and print one line each."""

import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
TOOLS = ("sby", "yosys", "yosys-smtbmc", "yices-smt2")
TIMEOUT = 1800

# Proofs that take too long for every CI run. make formal names them as not
# run, with the reason, and make formal-words runs them.
SLOW = {"kz_wsp_reset_words": "three pdr tasks of 11 to 15 minutes each"}

# Engines that give a full proof, never a bounded check alone
PROOF_ENGINES = ("smtbmc", "abc pdr")


# -----------------------------------------------------------------------------
# Proof files
# -----------------------------------------------------------------------------
def sections(text):
    parts = {}
    name = None
    for line in text.splitlines():
        match = re.fullmatch(r"\[(\w+)\]\s*", line)
        if match:
            name = match.group(1)
            parts[name] = []
        elif name and line.strip() and not line.lstrip().startswith("#"):
            parts[name].append(line.strip())
    return parts


def proofs(files):
    found = []
    problems = []
    for sby in files:
        parts = sections(sby.read_text())
        options = dict(line.split(None, 1) for line in parts.get("options", []))
        engines = parts.get("engines", [])
        if options.get("mode") != "prove":
            problems.append(f"{sby.name}: mode is not prove")
        if not engines or not all(line.startswith(PROOF_ENGINES) for line in engines):
            problems.append(f"{sby.name}: engine is not smtbmc or abc pdr")
        if engines and engines[0].startswith("smtbmc"):
            engine = f"k-induction, depth {options.get('depth', '20')}"
        else:
            engine = "pdr"
        for task in parts.get("tasks", []) or [None]:
            name = sby.stem if task is None else f"{sby.stem}_{task}"
            found.append((name, sby, task, engine))
    return found, problems


# -----------------------------------------------------------------------------
# One proof
# -----------------------------------------------------------------------------
def run_proof(name, sby, task, workdir):
    command = ["sby", "-f", sby.name, "-d", str(workdir / name)]
    if task:
        command.append(task)
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=HERE, capture_output=True, text=True,
                                timeout=TIMEOUT, check=False)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired:
        output = ""
        code = None
    seconds = time.monotonic() - start
    (workdir / f"{name}.log").write_text(output)

    # Only an explicit full proof counts, anything else is a failure. SBY
    # reports the pdr result in capitals.
    if code is None:
        return "TIMEOUT", seconds
    done = re.search(r"DONE \((\w+), rc=(\d+)\)", output)
    if not done:
        return "ERROR", seconds
    status = done.group(1)
    proved = ("successful proof by k-induction" in output or
              re.search(r"engine_\d+ \(abc pdr\) returned PASS", output))
    if status == "PASS" and code == 0 and proved:
        return "PASS", seconds
    if status == "PASS":
        return "UNPROVED", seconds
    return status, seconds


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build", help="work folder")
    parser.add_argument("--slow", action="store_true", help="run the slow proofs alone")
    parser.add_argument("names", nargs="*", help="proofs to run, all but the slow ones by default")
    args = parser.parse_args()

    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if not missing:
        check = subprocess.run(["yosys", "-q", "-p", "help read_slang"], capture_output=True,
                               check=False)
        if check.returncode != 0:
            missing.append("yosys read_slang")
    if missing:
        print(f"formal: missing {', '.join(missing)}")
        print("formal: 0 passed, 1 failed")
        return 1

    found, problems = proofs(sorted(HERE.glob("*.sby")))
    if args.names:
        unknown = set(args.names) - {name for name, *_ in found}
        problems += [f"{name}: no such proof" for name in sorted(unknown)]
        found = [entry for entry in found if entry[0] in args.names]
    elif args.slow:
        found = [entry for entry in found if entry[1].stem in SLOW]
    else:
        for name, sby, *_ in found:
            if sby.stem in SLOW:
                print(f"formal: {name:<26} not run, {SLOW[sby.stem]} (make formal-words)")
        found = [entry for entry in found if entry[1].stem not in SLOW]
    for problem in problems:
        print(f"formal: {problem}")
    if not found:
        problems.append("no proof found")

    workdir = Path(args.build).resolve() / "formal"
    workdir.mkdir(parents=True, exist_ok=True)

    passed = 0
    failed = len(problems)
    for name, sby, task, engine in found:
        status, seconds = run_proof(name, sby, task, workdir)
        print(f"formal: {name:<26} {status:<8} {seconds:6.0f} s  {engine}", flush=True)
        if status == "PASS":
            passed += 1
        else:
            failed += 1

    print(f"formal: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
