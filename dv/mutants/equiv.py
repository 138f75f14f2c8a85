#!/usr/bin/env python3
# =============================================================================
# equiv.py : sequential equivalence of a mutated module
# =============================================================================
"""Prove a module of a mutated copy equivalent to the same module of the tree.

Both versions are read with the RTL assertions left out, flattened, their
memories turned into flops, and joined in a miter on every output. ABC's
dprove then checks the miter from an all-zero power-up state, with every
input free in every cycle, reset included. Both versions read X as 0, which
covers the don't-care arms of unique case statements. A fault that adds an
X bit to its module is never proved.
"""

import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FILE_LIST = Path("rtl") / "kz_top.f"
ASSERT_OFF = Path("dv") / "formal" / "kz_rtl_assert_off.sv"
TOOLS = ("yosys", "yosys-abc")

# Slang refuses a constant select outside its vector, which the language
# reads as X. Such a fault is read, and the X check below refuses it.
OUT_OF_RANGE = "-Wno-error=range-oob -Wno-error=index-oob"
TIMEOUT = 900

VERDICTS = {
    "Networks are equivalent": "equivalent",
    "Networks are NOT EQUIVALENT": "not equivalent",
}


# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
def sources(tree):
    """Include folders and source files of the shipped file list, as paths in tree."""
    folders = []
    files = []
    for line in (tree / FILE_LIST).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            folders.append(tree / line[len("+incdir+"):])
        else:
            files.append(tree / line)
    return folders, [tree / ASSERT_OFF] + files


def read_version(tree, top, name):
    folders, files = sources(tree)
    includes = " ".join(f"-I {folder}" for folder in folders)
    return [
        f"read_slang {includes} {OUT_OF_RANGE} --single-unit --top {top} "
        f"{' '.join(map(str, files))}",
        f"hierarchy -top {top}",
        "proc",
        "flatten",
        "memory -nomap",
        "memory_map",
        "opt_clean",
        f"write_rtlil {{work}}/{name}.il",
        f"rename {top} {name}",
        f"design -stash {name}",
    ]


def script(gold, gate, top, work):
    lines = read_version(gold, top, "gold") + read_version(gate, top, "gate") + [
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        "miter -equiv -flatten gold gate miter",
        "hierarchy -top miter",

        # One clock domain, asynchronous resets as logic
        "async2sync",
        "dffunmap",
        "formalff -clk2ff",

        # X reads as 0, flops power up at zero
        "setundef -zero -init",

        "techmap",
        "opt -fast",
        "aigmap",
        "opt_clean",
        "tee -q -o {work}/miter_stat.txt stat",
        "write_aiger -zinit {work}/miter.aig",
    ]
    return "\n".join(line.format(work=work) for line in lines) + "\n"


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def sourced_files(path):
    """Source files named in the src attributes of an RTLIL dump."""
    names = set()
    for value in re.findall(r'attribute \\src "([^"]*)"', path.read_text()):
        names.update(place.rsplit(":", 1)[0] for place in value.split("|"))
    return names


CONSTANT = re.compile(r"\b\d+'([01xz]+)\b")


def undefined_bits(path):
    """X bits in the constants of an RTLIL dump."""
    return sum(match.group(1).count("x") for match in CONSTANT.finditer(path.read_text()))


def changed_files(gold, gate):
    """Source files of the file list whose text differs between the two trees."""
    _, gold_files = sources(gold)
    changed = []
    for path in gold_files:
        relative = path.relative_to(gold)
        other = gate / relative
        if not other.is_file() or other.read_bytes() != path.read_bytes():
            changed.append(relative)
    return changed


def prove(gold, gate, top, work, timeout=TIMEOUT):
    """Return (verdict, seconds, detail) for the module top of both trees."""
    start = time.monotonic()
    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        return "error", 0, f"missing {', '.join(missing)}"

    # The proof means something only if the fault lies inside top
    changed = changed_files(gold, gate)
    if not changed:
        return "error", 0, "the two trees hold the same sources"

    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    (work / "miter.ys").write_text(script(gold, gate, top, work))
    try:
        build = subprocess.run(["yosys", "-q", "-l", str(work / "yosys.log"), "-s",
                                str(work / "miter.ys")],
                               capture_output=True, text=True, timeout=timeout, check=False)
    except subprocess.TimeoutExpired:
        return "timeout", round(time.monotonic() - start), "yosys"
    if build.returncode != 0 or not (work / "miter.aig").is_file():
        return "error", round(time.monotonic() - start), f"yosys failed, see {work}/yosys.log"

    sourced = {Path(name).resolve() for name in sourced_files(work / "gate.il")}
    outside = [str(path) for path in changed if (gate / path).resolve() not in sourced]
    if outside:
        return "error", round(time.monotonic() - start), f"{', '.join(outside)} not under {top}"

    gold_x = undefined_bits(work / "gold.il")
    gate_x = undefined_bits(work / "gate.il")
    if gate_x > gold_x:
        return "reads x", round(time.monotonic() - start), f"{gate_x - gold_x} more X bits"

    remaining = max(1, timeout - round(time.monotonic() - start))
    try:
        check = subprocess.run(["yosys-abc", "-c",
                                f"read_aiger {work}/miter.aig; print_stats; dprove"],
                               capture_output=True, text=True, timeout=remaining, check=False)
    except subprocess.TimeoutExpired:
        return "timeout", round(time.monotonic() - start), "dprove"
    (work / "abc.log").write_text(check.stdout + check.stderr)
    seconds = round(time.monotonic() - start)
    for text, verdict in VERDICTS.items():
        if text in check.stdout:
            return verdict, seconds, ""
    return "undecided", seconds, f"see {work}/abc.log"


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--gold", type=Path, default=ROOT, help="unmutated tree")
    parser.add_argument("--gate", type=Path, required=True, help="mutated copy")
    parser.add_argument("--top", required=True, help="module to compare")
    parser.add_argument("--work", type=Path, required=True, help="scratch folder")
    args = parser.parse_args()

    verdict, seconds, detail = prove(args.gold.resolve(), args.gate.resolve(), args.top,
                                     args.work.resolve())
    print(f"equiv: {args.top} {verdict} in {seconds} s{', ' + detail if detail else ''}")
    sys.exit(0 if verdict == "equivalent" else 1)


if __name__ == "__main__":
    main()
