#!/usr/bin/env python3
# ============================================================================
# signoff.py : layout figures and sign-off limits of a routed run
# ============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
TIMING_LINE = re.compile(r"^timing\s+(\S+)\s+(setup|hold)\s+worst\s+(-?[\d.]+(?:e[-+]?\d+)?)\s+tns\s+(-?[\d.]+(?:e[-+]?\d+)?)$")
NETS_LINE = re.compile(r"^nets signal (\d+) routed (\d+) unrouted (\d+)$")
HOLD_LINE = re.compile(r"^buffers hold (\d+)$")
CORNER_PORTS_LINE = re.compile(r"^ports\s+(\S+)\s+latency\s+(-?[\d.]+)\s+setup\s+(-?[\d.]+)\s+hold\s+(-?[\d.]+)$")
PATH_LINE = re.compile(r"^(\S+)\s+\(([^)]*)\)\s+(\S+)\s+\(([^)]*)\)\s+(-?[\d.]+)$")
ELAPSED_LINE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
PORT_LINE = re.compile(r"^(input|output)\s+(\S+)\s+buffers\s+(\d+)\s+chain\s+(\d+)$")
POWER_TOTAL = re.compile(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s+100\.0%$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


# ----------------------------------------------------------------------------
# Flow metrics
# ----------------------------------------------------------------------------

def read_metrics(path, keys):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: unreadable ({error})")
    values = {}
    for key in keys:
        if key not in metrics:
            raise ReportError(f"{path}: no metric {key}")
        values[key] = metrics[key]
    return values


def count_drc(path):
    lines = read_text(path).splitlines()
    return sum(1 for line in lines if line.strip().startswith("violation type:"))


def read_run_times(log_dir):
    stages = []
    for log in sorted(log_dir.glob("[0-9]_*.log")):
        for line in read_text(log).splitlines():
            match = ELAPSED_LINE.match(line)
            if match:
                hours, minutes, seconds, memory = match.groups()
                elapsed = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
                stages.append((log.stem, elapsed, int(memory) / 1024))
    if not stages:
        raise ReportError(f"{log_dir}: no stage logs with run times")
    return stages


# ----------------------------------------------------------------------------
# Sign-off reports of syn/signoff.tcl
# ----------------------------------------------------------------------------

def read_signoff(path):
    timing = {}
    nets = None
    hold_buffers = None
    ports = {}
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        match = TIMING_LINE.match(line.strip())
        if match:
            corner, check, worst, total = match.groups()
            timing[(corner, check)] = (float(worst), float(total))
            continue
        match = NETS_LINE.match(line.strip())
        if match:
            nets = tuple(int(value) for value in match.groups())
            continue
        match = HOLD_LINE.match(line.strip())
        if match:
            hold_buffers = int(match.group(1))
            continue
        match = CORNER_PORTS_LINE.match(line.strip())
        if match:
            corner, latency, setup, hold = match.groups()
            ports[corner] = (float(latency), float(setup), float(hold))
            continue
        raise ReportError(f"{path}: cannot parse line: {line}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in timing:
                raise ReportError(f"{path}: no {check} timing at corner {corner}")
    if nets is None:
        raise ReportError(f"{path}: no routed-net line")
    if hold_buffers is None:
        raise ReportError(f"{path}: no hold buffer line")
    for corner in CORNERS:
        if corner not in ports:
            raise ReportError(f"{path}: no port timing at corner {corner}")
    return timing, nets, hold_buffers, ports


def read_paths(path):
    paths = []
    for line in read_text(path).splitlines():
        text = line.strip()
        if not text or text.startswith(("Startpoint", "---", "No paths found")):
            continue
        match = PATH_LINE.match(text)
        if not match:
            raise ReportError(f"{path}: cannot parse path line: {line}")
        paths.append((match.group(1), match.group(3), float(match.group(5))))
    return paths


def read_ports(path):
    ports = {"input": [], "output": []}
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        match = PORT_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: cannot parse port line: {line}")
        side, name, count, chain = match.groups()
        ports[side].append((name, int(count), int(chain)))
    for side, rows in ports.items():
        if not rows:
            raise ReportError(f"{path}: no {side} ports")
    return ports


def print_ports(side, rows):
    total = sum(count for _, count, _ in rows)
    buffered = sum(1 for _, count, _ in rows if count)
    name, _, chain = max(rows, key=lambda row: row[2])
    label = f"{side} port buffers, ports with any"
    print(f"{label:34}{total:>14}{buffered:>14}   of {len(rows)}, longest chain {chain} ({name})")


def read_power(path):
    for line in read_text(path).splitlines():
        match = POWER_TOTAL.match(line.strip())
        if match:
            return tuple(float(value) for value in match.groups())
    raise ReportError(f"{path}: no Total line")


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Print the layout figures and check the sign-off limits.")
    parser.add_argument("--logs", required=True, type=Path, help="flow log folder of the run")
    parser.add_argument("--reports", required=True, type=Path, help="flow report folder of the run")
    parser.add_argument("--signoff", required=True, type=Path, help="folder written by syn/signoff.tcl")
    parser.add_argument("--power", action="store_true", help="require the power reports")
    arguments = parser.parse_args()

    design_keys = (
        "finish__design__instance__count__stdcell",
        "finish__design__instance__count__macros",
        "finish__design__instance__area",
        "finish__design__instance__area__stdcell",
        "finish__design__instance__area__macros",
        "finish__design__instance__utilization",
        "finish__design__core__area",
    )
    try:
        design = read_metrics(arguments.logs / "6_report.json", design_keys)
        route = read_metrics(arguments.logs / "5_2_route.json", ("detailedroute__route__drc_errors",))
        drc_report = count_drc(arguments.reports / "5_route_drc.rpt")
        timing, nets, hold_buffers, corner_ports = read_signoff(arguments.signoff / "signoff.rpt")
        ports = read_ports(arguments.signoff / "ports.rpt")
        paths = {(corner, check): read_paths(arguments.signoff / f"paths_{corner}_{check}.rpt")
                 for corner in CORNERS for check in CHECKS}
        power = {}
        if arguments.power:
            power = {corner: read_power(arguments.signoff / f"power_{corner}.rpt") for corner in CORNERS}
        stages = read_run_times(arguments.logs)
    except ReportError as error:
        print(f"signoff FAILED: {error}")
        return 1

    # ------------------------------------------------------------------------
    # Figures
    # ------------------------------------------------------------------------
    drc = max(drc_report, int(route["detailedroute__route__drc_errors"]))
    print("=" * 72)
    print(f"{'standard cells':34}{design['finish__design__instance__count__stdcell']:>14}")
    print(f"{'macros':34}{design['finish__design__instance__count__macros']:>14}")
    print(f"{'cell area (um2)':34}{design['finish__design__instance__area']:>14.1f}")
    print(f"{'  standard cells (um2)':34}{design['finish__design__instance__area__stdcell']:>14.1f}")
    print(f"{'  macros (um2)':34}{design['finish__design__instance__area__macros']:>14.1f}")
    print(f"{'core area (um2)':34}{design['finish__design__core__area']:>14.1f}")
    print(f"{'utilization (%)':34}{100 * design['finish__design__instance__utilization']:>14.1f}")
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = timing[(corner, check)]
            label = f"{check} WNS / TNS at {corner} (ps)"
            print(f"{label:34}{min(worst, 0.0):>14.2f}{total:>14.2f}   (worst slack {worst:.2f})")
    for corner, (latency, setup, hold) in corner_ports.items():
        label = f"port setup / hold at {corner} (ps)"
        print(f"{label:34}{setup:>14.2f}{hold:>14.2f}   (neighbour latency {latency:.0f} ps)")
    signal, routed, unrouted = nets
    print(f"{'signal nets, routed, unrouted':34}{signal:>14}{routed:>14}{unrouted:>8}")
    print(f"{'router DRC violations':34}{drc:>14}")
    print(f"{'hold buffers':34}{hold_buffers:>14}")
    for side, rows in ports.items():
        print_ports(side, rows)
    for corner, (internal, switching, leakage, total) in power.items():
        label = f"power at {corner} (W)"
        print(f"{label:34}{total:>14.4g}   internal {internal:.4g}, switching {switching:.4g}, leakage {leakage:.4g}")
    total_time = sum(elapsed for _, elapsed, _ in stages)
    peak = max(stages, key=lambda stage: stage[2])
    print(f"{'flow run time (min)':34}{total_time / 60:>14.1f}")
    print(f"{'peak memory (MB), stage':34}{peak[2]:>14.0f}   {peak[0]}")

    # Failing paths
    for (corner, check), rows in paths.items():
        for start, end, slack in rows:
            print(f"failing {check:5} {corner}  {slack:10.2f}  {start} -> {end}")

    # ------------------------------------------------------------------------
    # Limits
    # ------------------------------------------------------------------------
    unmet = []
    for (corner, check), (worst, _) in timing.items():
        if worst < 0:
            unmet.append(f"negative {check} slack at {corner} ({worst:.2f} ps)")
    for corner, (_, setup, hold) in corner_ports.items():
        for check, worst in (("setup", setup), ("hold", hold)):
            if worst < 0:
                unmet.append(f"negative port {check} slack at {corner} at its own latency ({worst:.2f} ps)")
    if unrouted:
        unmet.append(f"{unrouted} unrouted nets")
    if drc:
        unmet.append(f"{drc} router DRC violations")
    for line in unmet:
        print(f"signoff: requirement not met: {line}")
    if unmet:
        print("signoff FAILED")
        return 1
    print("signoff passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
