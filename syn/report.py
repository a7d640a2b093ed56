#!/usr/bin/env python3
# ============================================================================
# report.py : worst paths, slack, cell and macro counts of a synthesis run
# ============================================================================

import argparse
import collections
import re
from pathlib import Path

MACRO_PATTERN = re.compile(r"^fake(regfile|ram)")
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1"}
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$\[\].]*)\s*\(")
PATH_COUNT = 3


# ----------------------------------------------------------------------------
# Cell counts from the netlist
# ----------------------------------------------------------------------------

def count_cells(netlist):
    counts = collections.Counter()
    modules = set()
    with open(netlist) as handle:
        for line in handle:
            match = re.match(r"^\s*module\s+(\S+?)\s*[(#;]", line)
            if match:
                modules.add(match.group(1))
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS:
                counts[match.group(1)] += 1
    for module in modules:
        counts.pop(module, None)
    return counts


# ----------------------------------------------------------------------------
# Timing from the synthesis reports
# ----------------------------------------------------------------------------

def read_results(path):
    values = {}
    for line in path.read_text().splitlines():
        match = re.match(r"^(worst slack|total negative slack|area)\s+(\S+)", line)
        if match:
            values[match.group(1)] = match.group(2)
    return values


def worst_paths(path, count):
    blocks = []
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("Path from"):
            current = [line]
            blocks.append(current)
        elif current is not None and line.strip():
            current.append(line)
        else:
            current = None
    def slack(block):
        match = re.search(r"slack (-?[\d.]+)", block[0])
        return float(match.group(1)) if match else float("inf")

    blocks.sort(key=slack)
    return [(slack(block), block) for block in blocks[:count]]


def main():
    parser = argparse.ArgumentParser(description="Summarize a synthesis run.")
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--results", required=True, type=Path, help="summary report of the run")
    parser.add_argument("--estimate", required=True, type=Path, help="path report of the run")
    arguments = parser.parse_args()

    for path in (arguments.netlist, arguments.results, arguments.estimate):
        if not path.is_file():
            raise SystemExit(f"missing {path}")

    counts = count_cells(arguments.netlist)
    cells = sum(counts.values())
    macros = {name: count for name, count in counts.items() if MACRO_PATTERN.match(name)}
    if cells == 0:
        raise SystemExit("the netlist holds no cells")

    # Worst paths
    paths = worst_paths(arguments.estimate, PATH_COUNT)
    for _, block in paths:
        print("\n".join(block))
        print()

    # Summary
    results = read_results(arguments.results)
    print("=" * 60)
    print(f"netlist               {arguments.netlist}")
    print(f"cells                 {cells}")
    print(f"macros                {sum(macros.values())}")
    for name, count in sorted(macros.items()):
        print(f"  {name:20}{count}")
    print(f"{'area':22}{results.get('area', 'not reported')}")

    # The estimate counts the buffers and clock tree that layout adds. The
    # plain slack leaves high-fanout nets such as the reset unbuffered.
    if paths:
        print(f"{'worst slack':22}{paths[0][0]:.1f} ps (layout estimate)")
    for key in ("worst slack", "total negative slack"):
        print(f"{key:22}{results.get(key, 'not reported')} ps (before buffering)")
    if "worst slack" not in results or not paths:
        raise SystemExit("the reports give no timing")


if __name__ == "__main__":
    main()
