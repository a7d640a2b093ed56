#!/usr/bin/env python3
# ============================================================================
# coverage_check.py : coverage goal, exclusions and the plan's cover points
# ============================================================================

import argparse
import os
import re
import sys
import time
from pathlib import Path

from run_cocotb import OUTCOME_FILE, RUNNER_FILE, read_list

REPO = Path(__file__).resolve().parent.parent
COVER_FILE = "cover_points.txt"
SECTION = re.compile(r"^\d+(\.\d+)* Cover points$")
FIGURE = re.compile(r"^\s*(line|branch)\s*:\s*([0-9.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")
RANGE = re.compile(r'^\s*coverage_off\s+-file\s+"([^"]+)"\s+-lines\s+(\d+)\s*-\s*(\d+)\s*//\s*(\w+)')


# ----------------------------------------------------------------------------
# Line and branch figures
# ----------------------------------------------------------------------------

def check_figures(summary, goal):
    figures = {}
    for line in Path(summary).read_text().splitlines():
        match = FIGURE.match(line)
        if match:
            figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    failures = 0
    for kind in ("line", "branch"):
        if kind not in figures or figures[kind][1] == 0:
            print(f"coverage FAILED: no {kind} figure in {summary}")
            failures += 1
            continue
        covered, total = figures[kind]
        percent = 100.0 * covered / total
        verdict = "met" if percent >= goal else "MISSED"
        print(f"{kind:8} {percent:5.1f}%  ({covered} of {total} points, goal {goal:g}%, {verdict})")
        failures += percent < goal
    return failures


# ----------------------------------------------------------------------------
# Exclusions by line range
# ----------------------------------------------------------------------------

def check_exclusions(path):
    """Every line range must still span exactly the function it names."""
    failures = 0
    for raw in Path(path).read_text().splitlines():
        if "-lines" not in raw or raw.lstrip().startswith("//"):
            continue
        match = RANGE.match(raw)
        if not match:
            print(f"exclusion without a function name: {raw.strip()}")
            failures += 1
            continue
        pattern, first, last, name = match.group(1), int(match.group(2)), int(match.group(3)), match.group(4)
        files = [file for file in REPO.glob("rtl/*.v") if file.match(pattern.lstrip("*/"))]
        if len(files) != 1:
            print(f"exclusion of {pattern} matches {len(files)} files")
            failures += 1
            continue
        lines = files[0].read_text().splitlines()
        body = lines[first - 1:last]
        opens = re.match(rf"^\s*function\b.*\b{name}\s*;", body[0]) if body else None
        closes = re.match(r"^\s*endfunction\b", body[-1]) if body else None
        inner = [line for line in body[1:-1] if re.match(r"^\s*(end)?function\b", line)]
        if not (opens and closes) or inner:
            print(f"exclusion {files[0].name} {first}-{last} no longer spans function {name}")
            failures += 1
    return failures


# ----------------------------------------------------------------------------
# Cover points of the plan
# ----------------------------------------------------------------------------

def plan_points(path):
    lines = Path(path).read_text().splitlines()
    start = next((number for number, line in enumerate(lines) if SECTION.match(line.strip())), None)
    if start is None:
        raise SystemExit(f"{path}: no 'Cover points' section")

    # The first table of the section, before the next heading
    borders = []
    for number in range(start + 2, len(lines) - 1):
        line = lines[number]
        if re.match(r"^\d+(\.\d+)* \S", line) and re.match(r"^[=-]+$", lines[number + 1]):
            break
        if re.match(r"^=+( +=+)+ *$", line):
            borders.append(number)
            if len(borders) == 3:
                break
    if len(borders) != 3:
        raise SystemExit(f"{path}: the cover point table has no header and closing rule")

    width = len(lines[borders[0]].split()[0])
    points = [line[:width].strip() for line in lines[borders[1] + 1:borders[2]] if line[:width].strip()]
    if not points:
        raise SystemExit(f"{path}: the cover point table is empty")
    return points


def runner_alive(pid):
    # A runner killed outright leaves its pid file behind, and the pid can be
    # reused, so a live pid counts only when it is still the runner
    try:
        os.kill(pid, 0)
    except OSError:
        return False
    try:
        return b"run_cocotb" in Path(f"/proc/{pid}/cmdline").read_bytes()
    except OSError:
        return True


def wait_for_runner(folder):
    """Wait while the test runner that writes this folder is still going."""
    while True:
        try:
            pid = int((folder / RUNNER_FILE).read_text())
        except (OSError, ValueError):
            return
        if not runner_alive(pid):
            return
        time.sleep(10)


def verdict(folder):
    """Status word of a run's outcome file, None when the run left none."""
    outcome = folder / OUTCOME_FILE
    words = outcome.read_text().split(None, 1) if outcome.is_file() else []
    return words[0] if words else None


def passed(folder):
    return verdict(folder) == "ok"


def test_lane_runs(folder, test_list):
    """Passed runs of make test, and the count of coverage=no lines without one."""
    folder = Path(folder)
    wait_for_runner(folder)
    runs = []
    failures = 0
    for entry in read_list(test_list):
        run = folder / entry.name
        if passed(run):
            runs.append(run)
            continue
        if entry.coverage:
            continue

        # The coverage runs leave this line out, so its own run must be there.
        # The test runner marks a run KNOWN only when its sole failure is the
        # known miss of its line.
        status = verdict(run)
        if status is None:
            print(f"NO RUN   {entry.name}: marked coverage=no and not run by make test in {folder}")
            failures += 1
        elif status == "KNOWN" and entry.known:
            print(f"KNOWN    {entry.name}: known issue '{entry.known}' only, no cover point taken")
        else:
            print(f"FAILED   {entry.name}: marked coverage=no and failed in make test")
            failures += 1
    return runs, failures


def check_points(plan, runs, test_runs):
    points = plan_points(plan)
    reached = {}
    folders = sorted(path.parent for path in Path(runs).glob(f"*/{COVER_FILE}"))
    for folder in [folder for folder in folders if passed(folder)] + test_runs:
        path = folder / COVER_FILE
        if not path.is_file():
            continue
        label = folder.name if folder.parent == Path(runs) else f"{folder.name} (test)"
        for line in path.read_text().splitlines():
            if line.strip():
                reached.setdefault(line.strip(), set()).add(label)

    width = max(len(point) for point in points)
    missing = 0
    for point in points:
        runs_of_point = sorted(reached.get(point, ()))
        if runs_of_point:
            print(f"reached  {point:{width}}  {', '.join(runs_of_point)}")
        else:
            print(f"MISSED   {point}")
            missing += 1

    # A name that the plan does not hold is a typo in a test
    unknown = sorted(set(reached) - set(points))
    for point in unknown:
        print(f"UNKNOWN  {point:{width}}  {', '.join(sorted(reached[point]))}")
    print(f"cover points: {len(points) - missing} of {len(points)} reached")
    return missing + len(unknown)


def main():
    parser = argparse.ArgumentParser(description="Check the coverage goal, the exclusions and the plan's cover points.")
    parser.add_argument("--summary", required=True, help="summary printed by the coverage report")
    parser.add_argument("--goal", type=float, required=True, help="least line and branch coverage in percent")
    parser.add_argument("--exclusions", required=True, help="Verilator control file with the exclusions")
    parser.add_argument("--plan", required=True, help="verification plan with a 'Cover points' table")
    parser.add_argument("--runs", required=True, help="folder of the coverage runs")
    parser.add_argument("--test-runs", help="folder of make test, whose passed runs also record cover points")
    parser.add_argument("--list", help="test list of the runs in --test-runs")
    arguments = parser.parse_args()
    if bool(arguments.test_runs) != bool(arguments.list):
        parser.error("--test-runs and --list go together")

    failures = check_figures(arguments.summary, arguments.goal)
    failures += check_exclusions(arguments.exclusions)
    test_runs = []
    if arguments.test_runs:
        test_runs, missing = test_lane_runs(arguments.test_runs, arguments.list)
        failures += missing
    failures += check_points(arguments.plan, arguments.runs, test_runs)
    print("coverage passed" if failures == 0 else f"coverage FAILED ({failures} problems)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
