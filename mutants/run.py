#!/usr/bin/env python3
# ============================================================================
# run.py : runs every mutant of the table against its test
# ============================================================================

import argparse
import concurrent.futures
import csv
import io
import os
import re
import shutil
import subprocess
import sys
import tarfile
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(REPO / "dv"))
from run_cocotb import OUTCOME_FILE, RUNNER_FILE, Entry, Slots, known_miss, time_scale  # noqa: E402
COPIED = ["rtl", "dv", "doc", "sw"]


# ----------------------------------------------------------------------------
# Table and list
# ----------------------------------------------------------------------------

def read_table(path):
    with open(path, newline="") as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def normal(text):
    return " ".join(text.split())


def line_entry(text):
    words = text.split()
    return Entry(0, words[0], words[1], words[2], words[3:])


def line_name(text):
    return line_entry(text).name


def listed_tests(path):
    """List lines by run name, so options such as timeout= need not match."""
    tests = {}
    for raw in path.read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if line:
            tests[line_name(line)] = normal(line)
    return tests


# ----------------------------------------------------------------------------
# Copy and fault
# ----------------------------------------------------------------------------

def export_tree(folder, worktree):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    if not worktree:
        archive = subprocess.run(["git", "archive", "--format=tar", "HEAD", "--"] + COPIED,
                                 cwd=REPO, capture_output=True)
        if archive.returncode == 0:
            with tarfile.open(fileobj=io.BytesIO(archive.stdout)) as tar:
                tar.extractall(folder, filter="data")
            return
        print("git archive failed, copying the working tree")
    for name in COPIED:
        shutil.copytree(REPO / name, folder / name,
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))


def make_copy(folder, source):
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(source, folder)


def locate(lines, row):
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0]
    return None


def plant(folder, row):
    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = locate([line.rstrip("\n") for line in lines], row)
    if index is None:
        return None
    old = lines[index]
    indent = old[:len(old) - len(old.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return index + 1


# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------

class Result:
    def __init__(self, name):
        self.name = name
        self.status = "error"
        self.detail = ""
        self.seconds = 0.0
        self.cpu_seconds = 0.0
        self.log = None


def run_test(folder, test, arguments, extra, first_failure=False):
    list_file = folder / "mutant_list.txt"
    list_file.write_text(test + " " + " ".join(extra) + "\n")
    out = folder / "run"
    command = [
        sys.executable, str(folder / "dv" / "run_cocotb.py"),
        "--list", str(list_file), "--out", str(out), "--jobs", "1",
        f"--run={arguments.run}", f"--param-format={arguments.param_format}",
    ]
    if arguments.random_start:
        command.append(f"--random-start={arguments.random_start}")
    if arguments.slots:
        command.append(f"--slots={arguments.slots}")
    # A mutant is killed by its first failing test, so the later ones are skipped
    environment = dict(os.environ)
    if first_failure:
        environment["COCOTB_MAX_FAILURES"] = "1"
    summary = folder / "runner.txt"
    with open(summary, "w") as handle:
        subprocess.run(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                       stdin=subprocess.DEVNULL, env=environment)
    runs = [path for path in out.iterdir() if path.is_dir()] if out.is_dir() else []
    return summary.read_text(errors="replace"), (runs[0] if runs else None)


def cpu_seconds(runner_text):
    match = re.search(r"([\d.]+) s of CPU$", runner_text, re.MULTILINE)
    return float(match.group(1)) if match else 0.0


def judge(result, runner_text, workdir, known=None):
    if workdir is None:
        result.status = "error"
        result.detail = runner_text.strip().splitlines()[-1] if runner_text.strip() else "no run"
        return
    result.log = workdir / "run.log"
    log = result.log.read_text(errors="replace") if result.log.is_file() else ""
    if "timed out after" in runner_text:
        result.status = "timeout"
        result.detail = "wall-clock limit"
        return

    # The known miss of a known= line fails on the unchanged design as well,
    # so it neither kills a mutant nor breaks a baseline
    results_file = workdir / "results.xml"
    failures = []
    passed = 0
    excused = 0
    stopped = False
    if results_file.is_file():
        try:
            root = ElementTree.parse(results_file).getroot()
        except ElementTree.ParseError:
            root = None
        for case in (root.iter("testcase") if root is not None else []):
            problem = case.find("failure")
            if problem is None:
                problem = case.find("error")
            if problem is not None and known_miss(problem, known):
                excused += 1
            elif problem is not None:
                message = (problem.get("message") or "").strip().splitlines()
                failures.append(f"{case.get('name')}: {message[0][:100] if message else 'failed'}")
                stopped = stopped or (len(failures) == 1 and problem.get("type") == "SimFailure")
            elif case.find("skipped") is None:
                passed += 1

    testbench_ran = "cocotb.regression" in log
    exited = re.search(r"run exited with (\d+)", runner_text)
    if stopped and exited:
        # The simulator stops at the first failed bound assertion and the test
        # that was running fails with it
        result.status = "killed"
        result.detail = "assertion or $error in the simulator"
    elif failures:
        result.status = "killed"
        result.detail = failures[0]
    elif (passed or excused) and exited:
        # The simulator exits non-zero on a failed bound assertion
        result.status = "killed"
        result.detail = "assertion or $error in the simulator"
    elif passed or excused:
        result.status = "survived"
        result.detail = f"{passed} tests passed"
        if excused:
            result.detail += f", known issue '{known}' only"
    elif not testbench_ran:
        result.status = "build error"
        result.detail = "the simulator did not start the testbench"
    else:
        result.status = "error"
        result.detail = "no results after the testbench started"


def run_proof(folder, template, limit, arguments):
    text = (REPO / template).read_text()
    text = text.replace("{gold}", str(arguments.source)).replace("{gate}", str(folder))
    config = folder / "proof.eqy"
    config.write_text(text)
    log = folder / "proof.log"
    arguments.run_slots.take()
    try:
        with open(log, "w") as handle:
            process = subprocess.run([arguments.eqy, "-f", "-d", str(folder / "proof"), str(config)],
                                     cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                     stdin=subprocess.DEVNULL, start_new_session=True,
                                     timeout=round(limit * time_scale()))
    except FileNotFoundError:
        return "error", f"{arguments.eqy} not found", log
    except subprocess.TimeoutExpired:
        return "timeout", "proof hit the wall-clock limit", log
    finally:
        arguments.run_slots.give()
    if process.returncode == 0:
        return "equivalent", f"proved by {template}", log
    return "not proved", f"eqy exited with {process.returncode}", log


def run_row(row, arguments):
    result = Result(row["id"])
    started = time.monotonic()
    folder = Path(arguments.out).resolve() / row["id"]
    make_copy(folder, arguments.source)

    line = plant(folder, row)
    if line is None:
        result.status = "line gone"
        result.detail = f"{row['file']}:{row['line']} no longer holds the old text"
        return result
    if line != int(row["line"]):
        result.detail = f"moved to line {line}; "

    detail = result.detail
    words = row["test"].split()
    if words[0] == "eqy":
        # A proof row can state a longer wall-clock limit of its own (timeout=S)
        limit = arguments.proof_timeout
        for word in words[2:]:
            name, _, value = word.partition("=")
            if name == "timeout":
                limit = max(limit, int(value))
        result.status, result.detail, result.log = run_proof(folder, words[1], limit, arguments)
    else:
        runner_text, workdir = run_test(folder, row["test"], arguments, arguments.extra, True)
        judge(result, runner_text, workdir, line_entry(row["test"]).known)
        result.cpu_seconds = cpu_seconds(runner_text)
    result.detail = detail + result.detail
    result.seconds = time.monotonic() - started
    return result


def shared_baseline(test, arguments, started):
    """Result of a test line from the test runner of the same tree, or None."""
    entry = line_entry(test)
    name = entry.name
    folder = Path(arguments.baselines).resolve()
    workdir = folder / name
    outcome = workdir / OUTCOME_FILE
    while True:
        try:
            os.kill(int((folder / RUNNER_FILE).read_text()), 0)
            running = True
        except (OSError, ValueError):
            running = False

        # The runner writes each verdict before it ends, so a missing one is final
        if outcome.is_file() and outcome.stat().st_mtime >= started:
            result = Result(test)
            judge(result, outcome.read_text(errors="replace"), workdir, entry.known)
            result.detail = f"from {workdir}: {result.detail}"
            return result
        if not running:
            return None
        time.sleep(5)


def run_baseline(test, index, arguments):
    result = Result(test)
    started = time.monotonic()
    folder = Path(arguments.out).resolve() / f"baseline{index:02d}"
    make_copy(folder, arguments.source)
    runner_text, workdir = run_test(folder, test, arguments, arguments.extra)
    judge(result, runner_text, workdir, line_entry(test).known)
    result.cpu_seconds = cpu_seconds(runner_text)
    result.seconds = time.monotonic() - started
    return result


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy and run its test.")
    parser.add_argument("--table", default=str(REPO / "mutants" / "table.csv"))
    parser.add_argument("--list", default=str(REPO / "dv" / "tests" / "list.txt"),
                        help="test list that every row's test must appear in")
    parser.add_argument("--out", required=True, help="folder for the copies")
    parser.add_argument("--run", required=True, help="simulation command template")
    parser.add_argument("--param-format", required=True, help="template of one parameter override")
    parser.add_argument("--random-start", help="template of the options for a random start state")
    parser.add_argument("--only", help="comma-separated row ids")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--eqy", default="eqy", help="equivalence checker of proof rows")
    parser.add_argument("--proof-timeout", type=int, default=600)
    parser.add_argument("--worktree", action="store_true",
                        help="copy the working tree instead of the last commit")
    parser.add_argument("--slots", help="named pipe of run slots shared with other runners")
    parser.add_argument("--baselines", help="take the unchanged runs from this test runner folder of the "
                        "same tree where it has them, and run the rest")
    parser.add_argument("extra", nargs="*", help="options added to every list line, such as timeout=S")
    arguments = parser.parse_args()
    arguments.run_slots = Slots(arguments.slots)
    started = time.time()

    arguments.source = Path(arguments.out).resolve() / "source"
    export_tree(arguments.source, arguments.worktree)
    rows = read_table(arguments.table)
    if arguments.only:
        wanted = set(arguments.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("no mutants selected")
        return 1

    listed = listed_tests(Path(arguments.list))
    unlisted = [row for row in rows
                if not row["test"].startswith("eqy ") and line_name(row["test"]) not in listed]
    for row in rows:
        if row not in unlisted and not row["test"].startswith("eqy "):
            row["test"] = listed[line_name(row["test"])]
    rows = [row for row in rows if row not in unlisted]
    tests = sorted({normal(row["test"]) for row in rows if not row["test"].startswith("eqy ")})

    # Top-level runs of the default build are the longest, so they start first
    def weight(test):
        words = test.split()
        if "stl_top" in words:
            return 2 if words[0] == "default" else 1
        return 1 if words[0] == "eqy" else 0

    # The unchanged runs that the test runner shares are read after the rows,
    # by which time it has usually finished them
    own = [] if arguments.baselines else tests
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(arguments.jobs, 1)) as pool:
        jobs = [(weight(test), 1, test, None) for test in own]
        jobs += [(weight(row["test"]), 0, row["id"], row) for row in rows]
        baseline_jobs = {}
        row_jobs = []
        for _, _, name, row in sorted(jobs, key=lambda job: (-job[0], -job[1], job[2])):
            if row is None:
                baseline_jobs[name] = pool.submit(run_baseline, name, tests.index(name), arguments)
            else:
                row_jobs.append((row, pool.submit(run_row, row, arguments)))
        results = [(row, job.result()) for row, job in row_jobs]
        baselines = {}
        for test in tests:
            if test not in baseline_jobs:
                baselines[test] = shared_baseline(test, arguments, started)
                if baselines[test] is None:
                    baseline_jobs[test] = pool.submit(run_baseline, test, tests.index(test), arguments)
        baselines.update({test: job.result() for test, job in baseline_jobs.items()})

    for row in unlisted:
        result = Result(row["id"])
        result.status = "error"
        result.detail = f"test '{normal(row['test'])}' is not in {arguments.list}"
        results.append((row, result))

    if arguments.baselines:
        shared = len(tests) - len(baseline_jobs)
        print(f"unchanged runs: {shared} of {len(tests)} taken from {arguments.baselines}")

    # A kill only counts where the test passes on the unchanged design
    broken = {test for test, result in baselines.items() if result.status != "survived"}
    for test in sorted(broken):
        print(f"baseline FAILED: {test}: {baselines[test].status}, {baselines[test].detail}")
    for row, result in results:
        if normal(row["test"]) in broken and result.status == "killed":
            result.status = "error"
            result.detail = "its test fails on the unchanged design"

    counts = {}
    waived = 0
    equivalent = 0
    for row, result in sorted(results, key=lambda pair: pair[0]["id"]):
        status = result.status
        if status == "survived" and row.get("waiver", "").strip():
            status = "waived"
        counts[status] = counts.get(status, 0) + 1
        print(f"{row['id']:4} {status:11} {row['file']}:{row['line']:<5} {row['kind']:7} "
              f"{result.seconds:6.1f} s {result.cpu_seconds:6.1f} s CPU  {result.detail}", flush=True)
        if status not in ("killed", "waived", "equivalent") and result.log:
            print(f"     log: {result.log}")
        waived += status == "waived"
        equivalent += status == "equivalent"

    passed = counts.get("killed", 0)
    failed = len(results) - passed - waived - equivalent
    print("mutants: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    summary = f"{passed} passed, {failed} failed"
    if equivalent:
        summary += f", {equivalent} equivalent"
    if waived:
        summary += f", {waived} waived"
    print(summary)
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
