#!/usr/bin/env python3
# ============================================================================
# report.py : timing, cell and macro summary of a netlist
# ============================================================================

import argparse
import collections
import re
import subprocess
import sys
from pathlib import Path

MACRO_PATTERN = re.compile(r"^fake(regfile|ram)")
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1"}
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$\[\].]*)\s*\(")


# ----------------------------------------------------------------------------
# Cell counts from the netlist
# ----------------------------------------------------------------------------

def count_cells(netlist):
    counts = collections.Counter()
    modules = set()
    for line in netlist.read_text().splitlines():
        match = re.match(r"^\s*module\s+(\S+?)\s*[(#;]", line)
        if match:
            modules.add(match.group(1))
            continue
        match = INSTANCE.match(line)
        if match and match.group(1) not in KEYWORDS:
            counts[match.group(1)] += 1
    for module in modules:
        counts.pop(module, None)
    return counts, modules


# ----------------------------------------------------------------------------
# Static timing
# ----------------------------------------------------------------------------

def run_sta(arguments, out):
    lines = [f"read_liberty {lib}" for lib in arguments.libs]
    lines += [
        f"read_verilog {arguments.netlist}",
        f"link_design {arguments.top}",
        f"read_sdc {arguments.sdc}",
        "report_checks -path_delay max -group_path_count 5 -fields {slew cap fanout} -digits 1",
        "report_checks -path_delay min -group_path_count 1 -digits 1",
        "report_worst_slack -max -digits 1",
        "report_worst_slack -min -digits 1",
        "report_tns -max -digits 1",
        "exit",
    ]
    script = out / "report.tcl"
    script.write_text("\n".join(lines) + "\n")
    finished = subprocess.run(
        [arguments.sta, "-no_init", "-no_splash", "-exit", str(script)],
        stdin=subprocess.DEVNULL,
        capture_output=True,
        text=True,
    )
    (out / "timing.txt").write_text(finished.stdout + finished.stderr)
    if finished.returncode != 0:
        sys.stdout.write(finished.stdout[-4000:] + finished.stderr[-4000:])
        raise SystemExit(f"static timing failed with exit {finished.returncode}")
    return finished.stdout


def main():
    parser = argparse.ArgumentParser(description="Summarize timing, cells and macros of a netlist.")
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--sdc", required=True, type=Path)
    parser.add_argument("--sta", default="sta")
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--libs", nargs="+", required=True)
    arguments = parser.parse_args()

    if not arguments.netlist.is_file():
        raise SystemExit(f"no netlist at {arguments.netlist}")
    arguments.out.mkdir(parents=True, exist_ok=True)

    counts, modules = count_cells(arguments.netlist)
    cells = sum(counts.values())
    macros = {name: count for name, count in counts.items() if MACRO_PATTERN.match(name)}
    if cells == 0:
        raise SystemExit("the netlist holds no cells")

    report = run_sta(arguments, arguments.out)

    # Worst paths first, then the summary
    paths = report.split("Startpoint:")
    for path in paths[1:4]:
        print("Startpoint:" + path.rstrip())
        print()

    slacks = {}
    for line in report.splitlines():
        match = re.match(r"^(worst slack|tns) (max|min) (-?[\d.]+)", line)
        if match:
            check = "setup" if match.group(2) == "max" else "hold"
            slacks[f"{check} {match.group(1)}"] = float(match.group(3))

    print("=" * 60)
    print(f"netlist                 {arguments.netlist}")
    print(f"modules                 {len(modules)}")
    print(f"cells                   {cells}")
    print(f"macros                  {sum(macros.values())}")
    for name, count in sorted(macros.items()):
        print(f"  {name:22}{count}")
    for key in ("setup worst slack", "hold worst slack", "setup tns"):
        value = slacks.get(key)
        print(f"{key:24}{'not reported' if value is None else f'{value:.1f} ps'}")
    print(f"full report             {arguments.out / 'timing.txt'}")
    if len(slacks) != 3:
        raise SystemExit("static timing gave no slack")


if __name__ == "__main__":
    main()
