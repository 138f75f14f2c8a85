#!/usr/bin/env python3
# =============================================================================
# equiv.py : equivalence of a mutated module with the tree's
# =============================================================================
"""Prove a module of a mutated copy equivalent to the same module of the tree.

Each version is read on its own with the RTL assertions left out, flattened
and its memories turned into flops, with X read as 0. Yosys pairs the flops
and nets of the two versions by name, and equiv_simple proves every pair
equal in a cycle when the paired flops and inputs were equal in the cycle
before. From a power-up state in which the paired flops agree, the two
versions are therefore equal from the first clock edge on, with or without
a reset. The fault must lie in the file of the module, and the module must
have one clock edge. A module without parameters is proved once. A module
whose parameters kz_top sets from its cluster or from one memory of it is
proved with the values of every cluster or memory that the repository
builds, so the proof holds for every instance in kz_top and kz_top_pnr.
A fault that adds X bits to a source line or moves a flop to another clock
is refused.
"""

import argparse
import difflib
import re
import shutil
import subprocess
import sys
import time
from collections import Counter
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FILE_LIST = Path("rtl") / "kz_top.f"
ASSERT_OFF = Path("dv") / "formal" / "kz_rtl_assert_off.sv"
TOOLS = ("yosys",)
TIMEOUT = 1800

# Clusters of the default kz_top and of kz_top_pnr, each with the signature
# table that its top level passes as ROM_SIG
CLUSTERS = {"KZ_DEFAULT_CFG": "kz_pkg::KZ_DEFAULT_ROM_SIG",
            "KZ_PNR_CFG":     "kz_rom_pkg::KZ_PNR_ROM_SIG"}
PACKAGE = Path("rtl") / "pkg" / "kz_pkg.sv"

# Values that kz_top gives a parameter, by its type and name (None for any
# name), from the cluster alone or from one memory of it
CLUSTER_VALUES = {
    ("kz_cluster_cfg_t", None):                "kz_pkg::{cluster}",
    ("logic [KZ_NUM_MEMS-1:0]", "ROM_MASK"):   "kz_pkg::kz_rom_mask(kz_pkg::{cluster})",
}
MEMORY_VALUES = {
    ("kz_mem_cfg_t", None):                    "kz_pkg::{cluster}[{memory}]",
    ("logic [KZ_ROM_SIG_W-1:0]", "SIGNATURE"): "{signatures}[{memory}]",
}

# Slang refuses a constant select outside its vector, which the language
# reads as X. Such a fault is read, and the X check below refuses it.
OUT_OF_RANGE = "-Wno-error=range-oob -Wno-error=index-oob"

UNPROVEN = re.compile(r"Found a total of (\d+) unproven")
CONSTANT = re.compile(r"\b\d+'([01xzm-]+)")
SOURCE = re.compile(r'attribute \\src "([^"]*)"')
PLACE = re.compile(r"^(.*):(\d+)\.\d+(?:-(\d+)\.\d+)?$")
CLOCK = re.compile(r"^connect \\CLK (.+)$")
CLOCK_POLARITY = re.compile(r"^parameter \\CLK_POLARITY (\S+)")
OUTPUT = re.compile(r"^connect \\Q (.+)$")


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


def changed_lines(gold, gate):
    """Lines of each source file that the copy changes, as {relative path: {line}}."""
    _, gold_files = sources(gold)
    changed = {}
    for path in gold_files:
        relative = path.relative_to(gold)
        other = gate / relative
        old = path.read_text().splitlines()
        new = other.read_text().splitlines() if other.is_file() else []
        lines = set()
        matcher = difflib.SequenceMatcher(None, old, new, autojunk=False)
        for tag, _, _, first, last in matcher.get_opcodes():
            if tag != "equal":
                lines.update(range(first + 1, max(first + 1, last) + 1))
        if lines:
            changed[relative] = lines
    return changed


def defines(path, top):
    """True for a source file that holds module top and no package."""
    text = path.read_text()
    return (re.search(rf"^\s*module\s+{top}\b", text, re.MULTILINE) is not None and
            re.search(r"^\s*package\b", text, re.MULTILINE) is None)


def header_parameters(text, top):
    """(type, name) of every parameter in the header of module top, or None.

    Localparams of the header are left out, because no instance can set them.
    None stands for a header that could not be read.
    """
    header = re.search(rf"^\s*module\s+{top}\b(\s*import\s[^;]*;)*\s*#\s*\(", text,
                       re.MULTILINE)
    if not header:
        return []
    depth = 1
    position = header.end()
    declarations = [""]
    while depth and position < len(text):
        character = text[position]
        depth += character in "([{"
        depth -= character in ")]}"
        if character == "," and depth == 1:
            declarations.append("")
        elif depth:
            declarations[-1] += character
        position += 1
    found = []
    keyword = None
    for declaration in declarations:
        declaration = " ".join(re.sub(r"//[^\n]*", "", declaration).split())
        match = re.match(r"^(?:(parameter|localparam)\s+)?(.*?)\s*\b(\w+)\s*=", declaration)
        if not match:
            return None
        keyword = match.group(1) or keyword
        if keyword is None:
            return None
        if keyword == "parameter":
            found.append((re.sub(r"\s*\[", " [", match.group(2)).strip(), match.group(3)))
    return found


def parameter_value(table, kind, name):
    """Value pattern of a parameter in one of the tables above, or None."""
    return table.get((kind, name), table.get((kind, None)))


def parameter_sets(tree, top):
    """Parameter overrides of every version of module top to prove, or None.

    A module without parameters has one version. A module whose parameters
    are all set from the cluster has one version for each cluster, and one
    with a parameter set from a memory one for each memory of each cluster.
    Any other parameter is refused, because only its default would be proved.
    """
    texts = [path.read_text() for path in sources(tree)[1]
             if path.is_file() and defines(path, top)]
    if len(texts) != 1:
        return None
    found = header_parameters(texts[0], top)
    if found is None or len(re.findall(r"\bparameter\b", texts[0])) != len(found):
        return None
    if not found:
        return [[]]
    values = {}
    per_memory = False
    for kind, name in found:
        value = parameter_value(CLUSTER_VALUES, kind, name)
        if value is None:
            value = parameter_value(MEMORY_VALUES, kind, name)
            per_memory = True
        if value is None:
            return None
        values[name] = value
    count = int(re.search(r"\bKZ_NUM_MEMS\s*=\s*(\d+)", (tree / PACKAGE).read_text()).group(1))
    memories = range(count) if per_memory else [None]
    return [[f"{name}={value.format(cluster=cluster, signatures=signatures, memory=memory)}"
             for name, value in values.items()]
            for cluster, signatures in CLUSTERS.items() for memory in memories]


# -----------------------------------------------------------------------------
# Netlists
# -----------------------------------------------------------------------------
def read_script(tree, top, work, name, overrides=()):
    folders, files = sources(tree)
    includes = " ".join(f"-I {folder}" for folder in folders)
    settings = "".join(f" -G {override}" for override in overrides)
    return "\n".join([
        f"read_slang {includes} {OUT_OF_RANGE} --single-unit --top {top}{settings} "
        f"{' '.join(map(str, files))}",
        f"hierarchy -top {top}",
        f"rename {top} {name}",
        "proc",
        "flatten",
        "memory -nomap",
        "memory_map",
        "opt_clean",
        f"write_rtlil {work}/{name}.il",
    ]) + "\n"


# Pairs whose merged net drives nothing are removed before the proof, so
# that a difference in logic that never reaches a port is not reported
def equiv_script(work):
    return "\n".join([
        f"read_rtlil {work}/gold.il",
        f"read_rtlil {work}/gate.il",
        "async2sync",
        "setundef -zero",
        "equiv_make gold gate equiv",
        "hierarchy -top equiv",
        "opt_clean",
        "equiv_simple",
        f"tee -o {work}/equiv_status.txt equiv_status",
    ]) + "\n"


def cell_places(path):
    """Every cell of an RTLIL dump as (source places, body lines)."""
    cells = []
    places = []
    body = None
    for line in path.read_text().splitlines():
        stripped = line.strip()
        match = SOURCE.search(stripped)
        if match and body is None:
            places = match.group(1).split("|")
        elif stripped.startswith("cell "):
            body = []
        elif stripped == "end" and body is not None:
            cells.append((places, body))
            places, body = [], None
        elif body is not None:
            body.append(stripped)
        elif not stripped.startswith("attribute"):
            places = []
    return cells


def relative_place(place, tree, base):
    """(relative file, first line, last line) of one source place, or None.

    Yosys writes a path relative to the folder it ran in, base.
    """
    match = PLACE.match(place)
    if not match:
        return None
    path = Path(match.group(1))
    path = path if path.is_absolute() else base / path
    try:
        relative = path.resolve().relative_to(tree)
    except ValueError:
        return None
    first = int(match.group(2))
    return relative, first, int(match.group(3) or first)


def undefined_by_line(path, tree):
    """X bits of every cell, counted by source line, and of the plain connections."""
    base = path.parent
    counts = Counter()
    for places, body in cell_places(path):
        bits = sum(match.group(1).count("x") for line in body
                   for match in CONSTANT.finditer(line))
        if not bits:
            continue
        found = [relative_place(place, tree, base) for place in places]
        found = [place for place in found if place]
        key = (found[0][0], found[0][1]) if found else ("", 0)
        counts[key] += bits

    # Connections outside cells carry no source position
    depth = 0
    for line in path.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith(("cell ", "process ", "switch ")):
            depth += 1
        elif stripped == "end" and depth:
            depth -= 1
        elif depth == 0 and stripped.startswith("connect "):
            counts[("", 0)] += sum(match.group(1).count("x")
                                   for match in CONSTANT.finditer(stripped))
    return counts


def clocks(path):
    """Clock net and polarity of every flop, by the net it drives."""
    found = {}
    for _, body in cell_places(path):
        clock = [match.group(1) for match in map(CLOCK.match, body) if match]
        if not clock:
            continue
        polarity = [match.group(1) for match in map(CLOCK_POLARITY.match, body) if match]
        output = [match.group(1) for match in map(OUTPUT.match, body) if match]
        found[output[0] if output else ""] = (clock[0], polarity[0] if polarity else "1")
    return found


# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------
def yosys(script, work, name, timeout):
    (work / f"{name}.ys").write_text(script)
    try:
        result = subprocess.run(["yosys", "-q", "-l", str(work / f"{name}.log"), "-s",
                                 str(work / f"{name}.ys")],
                                cwd=work, capture_output=True, text=True, timeout=timeout,
                                check=False)
    except subprocess.TimeoutExpired:
        return False
    return result.returncode == 0


def prove(gold, gate, top, work, timeout=TIMEOUT):
    """Return (verdict, seconds, detail) for the module top of both trees.

    The verdict is equivalent, not proved, reads x, or error when the proof
    could not be run.
    """
    start = time.monotonic()
    gold, gate, work = gold.resolve(), gate.resolve(), work.resolve()

    def elapsed():
        return round(time.monotonic() - start)

    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        return "error", 0, f"missing {', '.join(missing)}"
    changed = changed_lines(gold, gate)
    if not changed:
        return "error", 0, "the two trees hold the same sources"
    # Every instance of a module with the same parameters is the same, so a
    # proof of each version holds wherever it is placed
    if list(changed) != [file for file in changed if defines(gold / file, top)]:
        return "error", 0, f"the fault lies outside the file of module {top}"
    versions = parameter_sets(gold, top)
    if versions is None:
        return "error", 0, f"{top} has parameters, and only their defaults would be proved"

    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for index, overrides in enumerate(versions):
        folder = work / f"version{index}" if overrides else work
        folder.mkdir(parents=True, exist_ok=True)
        verdict, detail = prove_version(gold, gate, top, folder, overrides,
                                        max(1, timeout - elapsed()))
        if verdict != "equivalent":
            label = f"{', '.join(overrides)}: " if overrides else ""
            return verdict, elapsed(), label + detail
    count = f" in {len(versions)} versions" if versions != [[]] else ""
    return "equivalent", elapsed(), "equiv_simple" + count


def prove_version(gold, gate, top, work, overrides, timeout):
    """Verdict and detail for one parameter set of module top."""
    start = time.monotonic()

    def elapsed():
        return round(time.monotonic() - start)

    for tree, name in ((gold, "gold"), (gate, "gate")):
        if not yosys(read_script(tree, top, work, name, overrides), work, name, timeout):
            return "error", f"yosys failed on {name}, see {work}/{name}.log"

    # The fault must add no X of its own
    gold_x = undefined_by_line(work / "gold.il", gold)
    gate_x = undefined_by_line(work / "gate.il", gate)
    added = sum(max(0, count - gold_x[key]) for key, count in gate_x.items())
    if added:
        return "reads x", f"{added} more X bits"

    # One clock edge for every flop, the same in both versions
    gold_clocks = clocks(work / "gold.il")
    if gold_clocks != clocks(work / "gate.il"):
        return "error", "the fault moves a flop to another clock or edge"
    if len(set(gold_clocks.values())) > 1:
        return "error", f"{top} has more than one clock or edge"

    if not yosys(equiv_script(work), work, "equiv", max(1, timeout - elapsed())):
        return "error", f"yosys failed, see {work}/equiv.log"
    status = (work / "equiv_status.txt").read_text()
    unproven = UNPROVEN.search(status)
    if unproven:
        return "not proved", f"{unproven.group(1)} unproven pairs, see {work}"
    if "Equivalence successfully proven!" not in status:
        return "error", f"no equiv_status verdict, see {work}/equiv_status.txt"
    return "equivalent", ""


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

    verdict, seconds, detail = prove(args.gold, args.gate, args.top, args.work)
    print(f"equiv: {args.top} {verdict} in {seconds} s{', ' + detail if detail else ''}")
    sys.exit(0 if verdict == "equivalent" else 1)


if __name__ == "__main__":
    main()
