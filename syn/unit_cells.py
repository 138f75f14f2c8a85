#!/usr/bin/env python3
# =============================================================================
# unit_cells.py : cells per unit instance of the synthesized netlist
# =============================================================================

import re
import sys
from collections import Counter

MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
INSTANCE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$")

TOP_UNITS = ["wsp", "sched", "apb", "seq", "bus", "diag", "fuse"]
SLOT_UNITS = ["agen", "wbr", "collar", "bira"]

# The analyzer sits in a generate block, because a ROM slot has none
SLOT_PATHS = {"agen": "u_agen", "wbr": "u_wbr", "collar": "u_collar", "bira": "g_bira.u_bira"}
NUM_SLOTS = 16


def plain(name):
    return name[1:] if name.startswith("\\") else name


def read_modules(path):
    modules = {}
    current = None
    with open(path) as netlist:
        for line in netlist:
            match = MODULE.match(line)
            if match:
                current = plain(match.group(1))
                modules[current] = []
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            if current is None:
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in ("module", "assign"):
                modules[current].append((plain(match.group(1)), plain(match.group(2))))
    return modules


def kind(cell):
    if cell.startswith("sg13g2_buf_") or cell.startswith("sg13g2_dlygate"):
        return "buffers"
    if re.match(r"sg13g2_(s?df|dl)", cell):
        return "flops"
    if cell.startswith("sg13g2_tie"):
        return "ties"
    return "logic"


def totals(modules, name, cache):
    if name in cache:
        return cache[name]
    count = Counter()
    for cell, _ in modules.get(name, []):
        if cell in modules:
            count.update(totals(modules, cell, cache))
        else:
            count[kind(cell)] += 1
    cache[name] = count
    return count


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: unit_cells.py <synthesized netlist>")
    modules = read_modules(sys.argv[1])
    if "kz_top" not in modules:
        sys.exit("units: kz_top is not in the netlist")

    instances = {instance: cell for cell, instance in modules["kz_top"]}
    cache = {}
    rows = []
    for unit in TOP_UNITS:
        rows.append((f"u_{unit}", f"kz_{unit}", f"u_{unit}"))
    for slot in range(NUM_SLOTS):
        for unit in SLOT_UNITS:
            rows.append((f"g_slot[{slot}].u_{unit}", f"kz_{unit}",
                         f"g_slot[{slot}].u_slot.{SLOT_PATHS[unit]}"))

    missing = [instance for _, _, instance in rows if instance not in instances]
    if missing:
        sys.exit("units: not kept as modules: " + ", ".join(missing))

    block = totals(modules, "kz_top", cache)
    block_logic = block["logic"] + block["flops"]
    units = Counter()
    print(f"{'instance':<24} {'module':<10} {'cells':>8} {'flops':>7} {'buffers':>8} {'share':>6}")
    for label, module, instance in rows:
        count = totals(modules, instances[instance], cache)
        cells = count["logic"] + count["flops"]
        units.update(count)
        print(f"{label:<24} {module:<10} {cells:>8} {count['flops']:>7} {count['buffers']:>8} "
              f"{100.0 * cells / block_logic:>5.1f}%")

    # Slot glue, reset synchronizer and the top-level mux stay in kz_top
    rest = block - units
    cells = rest["logic"] + rest["flops"]
    print(f"{'kz_top glue':<24} {'kz_top':<10} {cells:>8} {rest['flops']:>7} {rest['buffers']:>8} "
          f"{100.0 * cells / block_logic:>5.1f}%")
    print(f"{'block':<24} {'kz_top':<10} {block_logic:>8} {block['flops']:>7} {block['buffers']:>8} "
          f"{100.0:>5.1f}%")

    # Sums over the sixteen slots
    for unit in SLOT_UNITS:
        count = Counter()
        for slot in range(NUM_SLOTS):
            count.update(totals(modules, instances[f"g_slot[{slot}].u_slot.{SLOT_PATHS[unit]}"], cache))
        cells = count["logic"] + count["flops"]
        print(f"{'all slots':<24} {'kz_' + unit:<10} {cells:>8} {count['flops']:>7} "
              f"{count['buffers']:>8} {100.0 * cells / block_logic:>5.1f}%")


if __name__ == "__main__":
    main()
