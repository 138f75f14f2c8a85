#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL faults into the mutant table
# =============================================================================
"""Append one-line faults on the logic lines of a unit to the mutant table."""

import argparse
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

import run

ROOT = Path(__file__).resolve().parents[2]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------
APB_TESTS = ("apb_regs_header,apb_pslverr,apb_firmware_flow,apb_fail_run,"
             "apb_release_wrong_port,apb_clear_errors")
FUSE_TESTS = ("fuse_tester_flow,fuse_bad_crc,fuse_verify_mismatch,fuse_cut_burn,"
              "fuse_soft_repair_other,fuse_slots_full")
SCHED_TESTS = ("march_abort,march_cminus_all,cmd_serial_abort,cmd_release_deferred,"
               "cmd_clear_errors,cmd_owned_accumulate")
TOP_TESTS = ("wsp_setup_readback,march_cminus_all,diag_disjoint_16,apb_firmware_flow,"
             "extest_capture_shift")

# Source globs and default tests of each unit
UNITS = {
    "wsp":    (["rtl/wsp/*.sv", "rtl/common/kz_handshake.sv",
                "rtl/common/kz_crossing_rst_sync.sv"],                "unit/wsp"),
    "wbr":    (["rtl/slot/kz_wbr*.sv", "rtl/common/kz_clk_mux.sv"],   "unit/slot,unit/clk_mux"),
    "apb":    (["rtl/apb/*.sv"],                                      APB_TESTS),
    "sched":  (["rtl/sched/*.sv"],                                    SCHED_TESTS),
    "seq":    (["rtl/seq/*.sv"],                                      "unit/seq"),
    "agen":   (["rtl/slot/kz_agen.sv"],                               "unit/agen"),
    "bus":    (["rtl/bus/*.sv"],                                      "unit/diag"),
    "collar": (["rtl/slot/kz_collar.sv"],                             "unit/slot"),
    "slot":   (["rtl/slot/kz_slot.sv"],                               "unit/slot"),
    "diag":   (["rtl/diag/*.sv"],                                     "unit/diag"),
    "bira":   (["rtl/bira/*.sv"],                                     "unit/bira"),
    "fuse":   (["rtl/fuse/*.sv"],                                     FUSE_TESTS),
    "top":    (["rtl/top/*.sv", "rtl/common/kz_sync.sv", "rtl/common/kz_rst_sync.sv",
                "rtl/common/kz_ram_1r1w.sv"],                         TOP_TESTS),
}

# -----------------------------------------------------------------------------
# Line filter
# -----------------------------------------------------------------------------
# Port connections are kept, because an index or operator in one is logic
SKIP_START = re.compile(
    r"^(//|`|\(|\)|input\b|output\b|inout\b|logic\b|wire\b|bit\b|int\b|integer\b|"
    r"localparam\b|parameter\b|typedef\b|import\b|module\b|endmodule\b|function\b|"
    r"endfunction\b|task\b|endtask\b|package\b|endpackage\b|genvar\b|always_ff\b|"
    r"always_comb\b|always_latch\b|begin\b|end\b|endcase\b|endgenerate\b|generate\b|"
    r"default\b|else\s*(begin)?$|initial\b|for\b|while\b|\$)")
DECLARATION = re.compile(r"^[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*[,;]$")
RESET_BRANCH = re.compile(r"^if\s*\(\s*!\s*\w*rst\w*\s*\)")
CONTROL = re.compile(
    r"\bif\s*\(|\bcase\s*\(|\?|\w+_q\s*<=|"
    r"\b\w*(_en|enable|valid|_we|ready|start|stop|abort|credit|grant|push|pop|busy|done)\w*\s*<?=[^=]")


def expression_start(code):
    """Offset where the right-hand side or condition of a line begins."""
    match = re.match(r"^(assign\s+)?[\w.\[\]:'+\-\s]+?(<=|=)(?!=)", code)
    if match and not re.match(r"^(if|else|case|for)\b", code):
        return match.end()
    return 0


# -----------------------------------------------------------------------------
# Fault operators
# -----------------------------------------------------------------------------
# Each entry is (name, pattern, replacement) on the expression part of a line.
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<![<=!>])<(?![<=])", "<="),
    ("le-lt", r"(?<![<=!>])<=", "<"),
    ("gt-ge", r"(?<![>=\-])>(?![>=])", ">="),
    ("ge-gt", r"(?<![>=])>=", ">"),
    ("plus-minus", r"\+\s*(?=(1'b1|1|'1)\b)", "- "),
    ("minus-plus", r"-\s*(?=(1'b1|1|'1)\b)", "+ "),
    ("bit-and-or", r"(?<=\s)&(?=\s)", "|"),
    ("bit-or-and", r"(?<=\s)\|(?=\s)", "&"),
    ("zero-one", r"1'b0", "1'b1"),
    ("one-zero", r"1'b1", "1'b0"),
]


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def faults(code):
    """Every mutated version of one stripped code line."""
    result = []
    start = expression_start(code)
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code[start:]):
            begin = start + match.start()
            end = start + match.end()
            result.append((name, code[:begin] + replacement + code[end:]))

    match = re.search(r"\bif\s*\(", code)
    if match:
        close = matching_paren(code, match.end() - 1)
        if close > 0:
            condition = code[match.end():close]
            result.append(("if-negate", code[:match.end()] + "!(" + condition + ")" +
                           code[close:]))

    match = re.match(r"^(\w+_q)(\s*<=\s*)(\w+)\s*;", code)
    if match and match.group(3) != match.group(1):
        result.append(("hold", f"{match.group(1)}{match.group(2)}{match.group(1)};"))

    # An active-low reset tied off at a port connection
    match = re.match(r"^\.\w*rst\w*_ni\s*\(\s*(\w+)\s*\)", code)
    if match:
        result.append(("reset-off", code[:match.start(1)] + "1'b1" + code[match.end(1):]))
    return result


def candidates(files):
    """Logic lines of the unit as (file, number, code, is_control)."""
    lines = []
    for path in files:
        relative = Path(path).resolve().relative_to(ROOT).as_posix()
        in_reset = False
        for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
            code = text.split("//")[0].strip()

            # Reset values are left alone
            if RESET_BRANCH.match(code):
                in_reset = True
                continue
            if in_reset:
                in_reset = not code.startswith("end")
                continue

            if not code or SKIP_START.match(code) or DECLARATION.match(code):
                continue
            if "\t" in code or not faults(code):
                continue
            lines.append((relative, number, code, bool(CONTROL.search(code))))
    return lines


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_table(table):
    rows = []
    for text in table.read_text().splitlines():
        if text.startswith("#") or not text.strip() or text.startswith("id\t"):
            continue
        rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return rows


def held_lines(table):
    """(file, line) pairs of every row, drawn and where the row applies now."""
    rows, _, _ = run.read_table(table)
    held = set()
    for row in rows:
        held.add((row["file"], int(row["line"])))
        path = ROOT / row["file"]
        found = run.place(path.read_text().splitlines(), row) if path.is_file() else None
        if found:
            held.add((row["file"], found[0] + 1))
    return held


def shuffled(items, seed):
    """Order items with shuf, its random source a stream fixed by the seed."""
    if not items:
        return []
    stream = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest()
                      for block in range(4096))
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        order = subprocess.run(["shuf", f"--random-source={source.name}"],
                               input="\n".join(str(i) for i in range(len(items))) + "\n",
                               capture_output=True, text=True, check=True).stdout.split()
    return [items[int(index)] for index in order]


def changed_lines(files, revision):
    """(file, line) pairs that the working tree adds or changes since revision."""
    changed = set()
    for path in files:
        relative = Path(path).resolve().relative_to(ROOT).as_posix()
        diff = subprocess.run(["git", "-C", str(ROOT), "diff", "--unified=0", revision, "--",
                               relative], capture_output=True, text=True, check=True).stdout
        for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
            first = int(match.group(1))
            count = 1 if match.group(2) is None else int(match.group(2))
            changed.update((relative, number) for number in range(first, first + count))
    return changed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit", help=f"one of {', '.join(UNITS)}, or a new name with files")
    parser.add_argument("count", type=int)
    parser.add_argument("files", nargs="*", help="defaults to the sources of the unit")
    parser.add_argument("--test", help="unit/<name> or test names of dv/tests/top.list, "
                        "comma-separated")
    parser.add_argument("--seed", help="defaults to the unit name")
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "mutants.tsv")
    parser.add_argument("--since", help="draw only from lines added or changed since this "
                        "git revision")
    args = parser.parse_args()

    globs, default_test = UNITS.get(args.unit, ([], f"unit/{args.unit}"))
    files = args.files or sorted(str(path) for pattern in globs for path in ROOT.glob(pattern))
    if not files:
        sys.exit(f"draw: no sources known for unit {args.unit}, give the files")
    test = args.test or default_test
    seed = args.seed or args.unit
    for name in test.split(","):
        if name.startswith("unit/") and not (ROOT / "dv" / name / "Makefile").exists():
            sys.exit(f"draw: no testbench dv/{name}, give --test")

    if not args.table.exists():
        sys.exit(f"draw: {args.table} is missing")
    rows = read_table(args.table)
    # A row whose line has moved still holds it
    taken = held_lines(args.table)
    pool = [line for line in candidates(files) if (line[0], line[1]) not in taken]
    if args.since:
        changed = changed_lines(files, args.since)
        pool = [line for line in pool if (line[0], line[1]) in changed]
    control = shuffled([line for line in pool if line[3]], f"{seed}:control")
    other = shuffled([line for line in pool if not line[3]], f"{seed}:other")

    # Half from control logic, the rest from the other lines
    control_count = min((args.count + 1) // 2, len(control))
    other_count = min(args.count - control_count, len(other))
    control_count = min(args.count - other_count, len(control))
    picked = control[:control_count] + other[:other_count]
    if len(picked) < args.count:
        print(f"draw: only {len(picked)} lines available", file=sys.stderr)

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []
    for file, number, code, _ in picked:
        chooser = random.Random(f"{seed}:{file}:{number}")
        _, mutated = chooser.choice(faults(code))
        new_rows.append([f"M{next_id:03d}", args.unit, file, str(number), code, mutated, test])
        next_id += 1

    with args.table.open("a") as table:
        for row in new_rows:
            table.write("\t".join(row) + "\n")
            print("\t".join(row))


if __name__ == "__main__":
    main()
