#!/usr/bin/env python3
# ============================================================================
# run_cocotb.py : runs the cocotb test list and sums the results
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
DEFAULT_SEED = 1
DEFAULT_TIMEOUT = 600
BUILD_TIMEOUT = 1800

# Wall-clock limits only catch a hung simulator, since every testbench has its
# own cycle watchdog. They are stretched on machines with fewer than eight
# cores and by SIM_TIME_SCALE when other work shares the cores. The cores are
# those this process may run on, so a run pinned with taskset counts only those.
CORES = len(os.sched_getaffinity(0))

MODEL_LOCKS = {}
MODEL_LOCKS_GUARD = threading.Lock()
BUILD_SLOTS = threading.Semaphore(1)
PYTEST = "pytest"
OUTCOME_FILE = "outcome.txt"
RUNNER_FILE = "runner.pid"

# A test reports the miss of a target listed as a known issue by raising this
# exception type with a message that opens with "known KEY: "
KNOWN_MISS = "KnownMiss"


class Slots:
    """Run slots shared by every runner of a CI run.

    The slots are the bytes held in a named pipe, one a free slot. A run takes
    one before it starts and puts it back when it ends, so the runs of all
    targets together never outnumber the cores. Without a pipe nothing waits.
    """

    def __init__(self, path=None):
        self.pipe = os.open(path, os.O_RDWR) if path else None

    def take(self):
        started = time.monotonic()
        if self.pipe is not None:
            os.read(self.pipe, 1)
        return time.monotonic() - started

    def give(self):
        if self.pipe is not None:
            os.write(self.pipe, b"+")


RUN_SLOTS = Slots()


# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------

class Entry:
    def __init__(self, line_number, build, module, toplevel, options):
        self.line_number = line_number
        self.build = build
        self.module = module
        self.toplevel = toplevel
        self.sources = []
        self.parameters = {}
        self.seed = DEFAULT_SEED
        self.timeout = DEFAULT_TIMEOUT
        self.random_start = True
        self.known = None
        self.coverage = True
        for option in options:
            name, equals, value = option.partition("=")
            if not equals:
                self.sources.append(option)
            elif name == "seed":
                self.seed = int(value, 0)
            elif name == "timeout":
                self.timeout = int(value, 0)
            elif name == "known":
                self.known = value
            elif name == "coverage":
                if value != "no":
                    raise SystemExit(f"line {line_number}: coverage takes only the value no")
                self.coverage = False
            elif name == "start":
                if value not in ("random", "x"):
                    raise SystemExit(f"line {line_number}: start must be random or x")
                self.random_start = value == "random"
            else:
                self.parameters[name] = value

    @property
    def model_key(self):
        """Lines that differ only in their test module share one compiled model."""
        return ".".join([self.build, self.toplevel] + [f"{k}{v}" for k, v in sorted(self.parameters.items())]
                        + [Path(s).stem for s in self.sources])

    @property
    def name(self):
        label = f"{self.build}.{Path(self.module).stem}.{self.toplevel}"
        if self.parameters:
            label += "." + ".".join(f"{k}{v}" for k, v in self.parameters.items())
        if self.seed != DEFAULT_SEED:
            label += f".s{self.seed}"
        if not self.random_start:
            label += ".x"
        return label


def read_list(path):
    entries = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 3:
            raise SystemExit(f"{path}:{number}: expected 'build module toplevel [sources]'")
        entries.append(Entry(number, words[0], words[1], words[2], words[3:]))
    return entries


# ----------------------------------------------------------------------------
# File list of one run
# ----------------------------------------------------------------------------

def build_file_list(entry, workdir, with_checkers):
    build_list = REPO / "rtl" / f"stl_{entry.build}.f"
    if not build_list.is_file():
        raise FileNotFoundError(f"no file list for build '{entry.build}' ({build_list})")

    lines = []
    for raw in build_list.read_text().splitlines():
        word = raw.split("//", 1)[0].split("#", 1)[0].strip()
        if not word:
            continue
        if word.startswith("+incdir+"):
            lines.append("+incdir+" + str(REPO / word[len("+incdir+"):]))
        elif word.startswith(("+", "-")):
            lines.append(word)
        else:
            lines.append(str(REPO / word))

    # Checkers go first in their own folder order so the bind file sees them
    if with_checkers:
        checkers = sorted((REPO / "dv" / "checkers").glob("*.sv"))
        binds = [path for path in checkers if "bind" in path.stem]
        lines += [str(path) for path in checkers if path not in binds]
        lines += [str(path) for path in binds]

    for source in entry.sources:
        path = REPO / source
        if not path.is_file():
            raise FileNotFoundError(f"source {source} of list line {entry.line_number} is missing")
        lines.append(str(path))

    file_list = workdir / "files.f"
    file_list.write_text("\n".join(lines) + "\n")
    return file_list


# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------

class Outcome:
    def __init__(self, entry):
        self.entry = entry
        self.passed = 0
        self.failed = 0
        self.skipped = 0
        self.problems = []
        self.seconds = 0.0
        self.build_seconds = 0.0
        self.cpu_seconds = 0.0
        self.build_cpu_seconds = 0.0
        self.waited = 0.0
        self.log = None
        self.known_misses = []

    @property
    def ok(self):
        return not self.problems and self.failed == 0 and self.passed > 0 and not self.known_misses

    @property
    def excused(self):
        """The run completed and its only failures are the known miss of its line."""
        return not self.problems and self.failed == 0 and bool(self.known_misses)

    @property
    def status(self):
        return "ok" if self.ok else "KNOWN" if self.excused else "FAIL"


def known_miss(problem, key):
    """True when a failure element of a results file is the known miss named by key."""
    message = problem.get("message") or ""
    return bool(key) and problem.get("type") == KNOWN_MISS and message.startswith(f"known {key}: ")


def read_results(outcome, results_file):
    if not results_file.is_file():
        outcome.problems.append("no results file")
        return
    try:
        root = ElementTree.parse(results_file).getroot()
    except ElementTree.ParseError as error:
        outcome.problems.append(f"unreadable results file ({error})")
        return
    for case in root.iter("testcase"):
        problem = case.find("failure")
        if problem is None:
            problem = case.find("error")
        if problem is not None:
            if known_miss(problem, outcome.entry.known):
                outcome.known_misses.append(problem.get("message"))
            else:
                outcome.failed += 1
        elif case.find("skipped") is not None:
            outcome.skipped += 1
        else:
            outcome.passed += 1
    if outcome.passed + outcome.failed + len(outcome.known_misses) == 0:
        outcome.problems.append("no test ran")


# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------

def cocotb_environment(entry, workdir, results_file, extra_environment):
    module_path = REPO / entry.module
    environment = dict(os.environ)
    environment.update(extra_environment)
    python_path = [str(module_path.parent), str(REPO / "dv"), str(REPO)]
    if environment.get("PYTHONPATH"):
        python_path.append(environment["PYTHONPATH"])
    environment["PYTHONPATH"] = os.pathsep.join(python_path)
    environment["COCOTB_TEST_MODULES"] = module_path.stem
    environment["COCOTB_TOPLEVEL"] = entry.toplevel
    environment["TOPLEVEL_LANG"] = "verilog"
    environment["COCOTB_RESULTS_FILE"] = str(results_file)
    environment["COCOTB_RANDOM_SEED"] = str(entry.seed)
    environment["PYGPI_PYTHON_BIN"] = sys.executable
    if "GPI_USERS" not in environment:
        import cocotb_tools.config
        import find_libpython

        library = find_libpython.find_libpython()
        if library is None:
            raise RuntimeError("libpython not found")
        environment["GPI_USERS"] = ";".join([library, cocotb_tools.config.pygpi_entry_point()])
    environment.setdefault("COCOTB_LOG_LEVEL", "INFO")
    environment["STL_WORKDIR"] = str(workdir)
    return environment


def expand(template, fields):
    words = []
    for word in shlex.split(template):
        if word in ("{params}", "{start}"):
            words += fields[word[1:-1]]
            continue
        words.append(word.format(**{k: v for k, v in fields.items() if isinstance(v, str)}))
    return words


def pytest_steps(entry, workdir, results_file):
    environment = dict(os.environ)
    python_path = [str(REPO / "dv"), str(REPO)]
    if environment.get("PYTHONPATH"):
        python_path.append(environment["PYTHONPATH"])
    environment["PYTHONPATH"] = os.pathsep.join(python_path)
    environment["PYTHONDONTWRITEBYTECODE"] = "1"
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
               f"--junitxml={results_file}", str(REPO / entry.module)]
    return environment, [("run", command)]


def run_entry(entry, arguments):
    outcome = Outcome(entry)
    workdir = Path(arguments.out).resolve() / entry.name
    if workdir.exists():
        shutil.rmtree(workdir)
    workdir.mkdir(parents=True)
    outcome.log = workdir / "run.log"
    results_file = workdir / "results.xml"
    started = time.monotonic()

    try:
        if not (REPO / entry.module).is_file():
            raise FileNotFoundError(f"test module {entry.module} is missing")
        if entry.toplevel == PYTEST:
            environment, steps = pytest_steps(entry, workdir, results_file)
        else:
            file_list = build_file_list(entry, workdir, not arguments.no_checkers)
            environment = cocotb_environment(entry, workdir, results_file, {})
    except (FileNotFoundError, RuntimeError, ImportError) as error:
        outcome.problems.append(str(error))
        outcome.log.write_text(str(error) + "\n")
        return outcome

    if entry.toplevel == PYTEST:
        run_steps(entry, steps, environment, workdir, outcome, None, None)
        read_results(outcome, results_file)
        outcome.seconds = time.monotonic() - started - outcome.waited
        return outcome

    parameters = []
    for name, value in entry.parameters.items():
        parameters += expand(arguments.param_format, {"name": name, "value": value})
    fields = {
        "files": str(file_list),
        "top": entry.toplevel,
        "seed": str(entry.seed),
        "workdir": str(workdir),
        "params": parameters,
        "start": [],
    }
    if entry.random_start and arguments.random_start:
        fields["start"] = expand(arguments.random_start, fields)

    model_key = entry.model_key
    model_dir = Path(arguments.out).resolve() / "_models" / model_key
    fields["objdir"] = str(model_dir)

    steps = []
    if arguments.build:
        steps.append(("build", expand(arguments.build, fields)))
    steps.append(("run", expand(arguments.run, fields)))

    step = run_steps(entry, steps, environment, workdir, outcome, model_key, model_dir)
    if step == "run" or not outcome.problems:
        read_results(outcome, results_file)
    outcome.seconds = time.monotonic() - started - outcome.waited
    return outcome


def run_and_record(entry, arguments):
    """Run one line and leave its verdict beside its log for other runners to read."""
    outcome = run_entry(entry, arguments)
    text = (f"{outcome.status} {outcome.passed} passed {outcome.failed} failed\n"
            + "".join(f"{line}\n" for line in outcome.problems + outcome.known_misses))
    workdir = Path(arguments.out).resolve() / entry.name
    if workdir.is_dir():
        partial = workdir / (OUTCOME_FILE + ".part")
        partial.write_text(text)
        partial.replace(workdir / OUTCOME_FILE)
    return outcome


def time_scale():
    try:
        shared = float(os.environ.get("SIM_TIME_SCALE", "1"))
    except ValueError:
        raise SystemExit("SIM_TIME_SCALE must be a number")
    return max(1.0, 8 / CORES) * max(1.0, shared)


def wait_timed(process, limit):
    """Wait like Popen.wait and also return the CPU seconds of the process tree."""
    deadline = time.monotonic() + limit
    pause = 0.05
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid == process.pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() > deadline:
            raise subprocess.TimeoutExpired(process.args, limit)
        time.sleep(pause)
        pause = min(pause * 2, 0.5)


def run_steps(entry, steps, environment, workdir, outcome, model_key, model_dir):
    step = None
    with open(outcome.log, "w") as log:
        for step, command in steps:
            if step == "build":
                with MODEL_LOCKS_GUARD:
                    lock = MODEL_LOCKS.setdefault(model_key, threading.Lock())
                lock.acquire()
                done_marker = model_dir / "built"
                failed_marker = model_dir / "failed"
                if done_marker.is_file():
                    log.write(f"model {model_dir} already built\n")
                    lock.release()
                    continue

                # A model that failed to build is not built again for each of its lines
                if failed_marker.is_file():
                    outcome.problems.append(f"model build failed, see {failed_marker.read_text().strip()}")
                    lock.release()
                    break
                model_dir.mkdir(parents=True, exist_ok=True)

                # Model builds run one at a time, because each compiles on every core
                BUILD_SLOTS.acquire()
            log.write(f"$ {shlex.join(command)}\n")
            log.flush()
            limit = round((BUILD_TIMEOUT if step == "build" else entry.timeout) * time_scale())
            outcome.waited += RUN_SLOTS.take()
            step_started = time.monotonic()
            returncode = None
            cpu = 0.0
            # A session of its own gives the run its own share of the cores
            # under the kernel's autogroup scheduling, and lets a run that
            # times out be ended with its children
            try:
                process = subprocess.Popen(
                    command,
                    cwd=workdir,
                    env=environment,
                    stdin=subprocess.DEVNULL,
                    stdout=log,
                    stderr=subprocess.STDOUT,
                    start_new_session=True,
                )
            except OSError as error:
                outcome.problems.append(f"{step} could not start ({error})")
            else:
                try:
                    returncode, cpu = wait_timed(process, limit)
                except subprocess.TimeoutExpired:
                    os.killpg(process.pid, signal.SIGKILL)
                    _, cpu = wait_timed(process, BUILD_TIMEOUT)
                    outcome.problems.append(f"{step} timed out after {limit} s")
            RUN_SLOTS.give()
            outcome.cpu_seconds += cpu
            if step == "build":
                outcome.build_seconds = time.monotonic() - step_started
                outcome.build_cpu_seconds = cpu
                if returncode == 0:
                    done_marker.write_text(f"{shlex.join(command)}\n")
                else:
                    failed_marker.write_text(f"{outcome.log}\n")
                BUILD_SLOTS.release()
                lock.release()
            if returncode is None:
                break
            if returncode != 0:
                outcome.problems.append(f"{step} exited with {returncode}")
                break
    return step


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Run cocotb test modules from a list and sum the results.")
    parser.add_argument("--list", required=True, help="test list: build module toplevel [sources] [NAME=VALUE]")
    parser.add_argument("--out", required=True, help="folder for the runs")
    parser.add_argument("--run", required=True, help="simulation command template")
    parser.add_argument("--build", help="build command template run before --run")
    parser.add_argument("--param-format", required=True, help="template of one parameter override")
    parser.add_argument("--random-start", help="template of the options for a random start state")
    parser.add_argument("--top-only", help="run only the lines with this toplevel")
    parser.add_argument("--builds", help="run only the lines of these builds, separated by commas")
    parser.add_argument("--filter", help="run only the lines whose name contains one of these space-separated texts")
    parser.add_argument("--coverage", action="store_true", help="leave out the lines marked coverage=no")
    parser.add_argument("--no-checkers", action="store_true", help="leave the bound checkers out")
    parser.add_argument("--jobs", type=int, default=CORES)
    parser.add_argument("--slots", help="named pipe of run slots shared with other runners")
    arguments = parser.parse_args()

    global RUN_SLOTS
    RUN_SLOTS = Slots(arguments.slots)

    entries = read_list(arguments.list)
    if arguments.top_only:
        entries = [entry for entry in entries if entry.toplevel == arguments.top_only]
    if arguments.builds:
        builds = arguments.builds.split(",")
        entries = [entry for entry in entries if entry.build in builds]
    if arguments.coverage:
        entries = [entry for entry in entries if entry.coverage]
    if arguments.filter:
        texts = arguments.filter.split()
        entries = [entry for entry in entries if any(text in entry.name for text in texts)]
    names = [entry.name for entry in entries]
    duplicates = {name for name in names if names.count(name) > 1}
    if duplicates:
        raise SystemExit(f"duplicate list lines: {', '.join(sorted(duplicates))}")

    # Top-level runs take longest, so they start first, and among them the
    # lines with a longer time limit. The first line of each model comes
    # early, so a model can be built while runs of another model go on.
    # Results are printed in list order.
    rank = {}
    keys = {}
    for position, entry in enumerate(entries):
        rank[entry.model_key] = rank.get(entry.model_key, -1) + 1
        keys[id(entry)] = (entry.toplevel != "stl_top", -entry.timeout, rank[entry.model_key] > 0,
                           entry.build != "default", position)
    order = sorted(entries, key=lambda entry: keys[id(entry)])
    outcomes = []
    started = time.monotonic()

    # The mutant runner waits on this file for results of lines it shares
    runner_file = Path(arguments.out).resolve() / RUNNER_FILE
    runner_file.parent.mkdir(parents=True, exist_ok=True)
    runner_file.write_text(f"{os.getpid()}\n")
    try:
        status = run_all(entries, order, arguments, outcomes)
    finally:
        runner_file.unlink(missing_ok=True)
    print(f"{len(outcomes)} runs in {time.monotonic() - started:.1f} s of wall time, "
          f"{sum(outcome.seconds for outcome in outcomes):.1f} s summed over the runs, "
          f"{sum(outcome.cpu_seconds for outcome in outcomes):.1f} s of CPU")
    print(status[0])
    return status[1]


def run_all(entries, order, arguments, outcomes):
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(arguments.jobs, 1)) as pool:
        futures = {id(entry): pool.submit(run_and_record, entry, arguments) for entry in order}
        for entry in entries:
            outcome = futures[id(entry)].result()
            status = outcome.status
            detail = "; ".join(outcome.problems)
            if outcome.build_seconds:
                detail = (f"(model build {outcome.build_seconds:.1f} s, "
                          f"{outcome.build_cpu_seconds:.1f} s of CPU) " + detail)
            print(
                f"{status:4} {outcome.entry.name:60} {outcome.passed:3} passed {outcome.failed:3} failed"
                f" {outcome.seconds:7.1f} s {outcome.cpu_seconds:7.1f} s CPU {detail}",
                flush=True,
            )
            if not outcome.ok and outcome.log and outcome.log.is_file():
                tail = outcome.log.read_text(errors="replace").splitlines()[-25:]
                for line in tail:
                    print(f"     | {line}")
                print(f"     | log: {outcome.log}")
            outcomes.append(outcome)

    # A run of a known= line is excused only when it completed and its only
    # failures are the known miss of its key. Any other failure, a crash and a
    # time-out count as in every other run.
    for outcome in outcomes:
        key = outcome.entry.known
        if not key:
            continue
        if outcome.ok:
            print(f"known issue '{key}' now passes: {outcome.entry.name}")
        elif outcome.excused:
            for message in outcome.known_misses:
                miss = message[len(f"known {key}: "):]
                print(f"known issue '{key}' excused, {outcome.entry.name}: {miss}, "
                      f"its only failure, not counted below")
        else:
            print(f"known issue '{key}' not excused, {outcome.entry.name} failed beyond its known miss "
                  f"and is counted below")
    excused = [outcome for outcome in outcomes if outcome.excused]
    passed = sum(outcome.passed for outcome in outcomes)
    failed = sum(outcome.failed for outcome in outcomes)
    skipped = sum(outcome.skipped for outcome in outcomes)

    # A run that produced no usable results counts as one failure
    broken = sum(1 for outcome in outcomes if outcome.problems and outcome.failed == 0)
    failed += broken

    if not outcomes:
        print("no test modules selected")
    summary = f"{passed} passed, {failed} failed"
    if skipped:
        summary += f", {skipped} skipped"
    return summary, 0 if failed == 0 and (passed > 0 or excused) else 1


if __name__ == "__main__":
    sys.exit(main())
