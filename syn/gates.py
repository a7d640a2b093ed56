#!/usr/bin/env python3
# ============================================================================
# gates.py : top-level tests on a synthesized or routed netlist
# ============================================================================

import argparse
import os
import shlex
import subprocess
import sys
import time
from pathlib import Path
from types import SimpleNamespace

REPO = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(REPO / "dv"))

import run_cocotb  # noqa: E402

TOP = "stl_top"
REPLAY_TOP = "stl_replay_tb"
REPLAY_BENCH = REPO / "dv" / "gates" / "stl_replay_tb.sv"
TIMEOUT = 7200


class GatesError(Exception):
    pass


# ----------------------------------------------------------------------------
# Simulator runs
# ----------------------------------------------------------------------------

def run_command(command, workdir, environment, log_path):
    with open(log_path, "w") as log:
        log.write(f"$ {shlex.join(command)}\n")
        log.flush()
        try:
            process = subprocess.run(command, cwd=workdir, env=environment, stdin=subprocess.DEVNULL,
                                     stdout=log, stderr=subprocess.STDOUT, timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            return f"timed out after {TIMEOUT} s"
    if process.returncode != 0:
        return f"simulator exited with {process.returncode}"
    return None


def file_list(workdir, arguments, extra):
    files = [str(Path(path).resolve()) for path in arguments.models]
    files.append(str(Path(arguments.netlist).resolve()))
    files += extra
    path = workdir / "files.f"
    path.write_text("\n".join(files) + "\n")
    return path


def run_cocotb_on_netlist(module, arguments):
    """A cocotb test straight on the netlist, from X."""
    workdir = Path(arguments.out).resolve() / Path(module).stem
    workdir.mkdir(parents=True, exist_ok=True)
    results_file = workdir / "results.xml"
    results_file.unlink(missing_ok=True)
    entry = run_cocotb.Entry(0, "layout", module, TOP, ["start=x"])
    environment = run_cocotb.cocotb_environment(entry, workdir, results_file, {"STL_NETLIST": "1"})
    fields = {"files": str(file_list(workdir, arguments, [])), "top": TOP, "seed": "1",
              "workdir": str(workdir), "params": [], "start": []}
    outcome = run_cocotb.Outcome(entry)
    problem = run_command(run_cocotb.expand(arguments.run, fields), workdir, environment, workdir / "run.log")
    if problem:
        outcome.problems.append(problem)
    run_cocotb.read_results(outcome, results_file)
    if not outcome.ok:
        raise GatesError(f"{module} on the netlist: {'; '.join(outcome.problems) or 'a test failed'}"
                         f" (log {workdir / 'run.log'})")
    return f"{outcome.passed} passed"


def run_replay(module, arguments, activity=None):
    """The module on the RTL with a port trace, then the trace on the netlist."""
    name = Path(module).stem
    workdir = Path(arguments.out).resolve() / name
    workdir.mkdir(parents=True, exist_ok=True)
    trace = workdir / "ports.trace"
    trace.unlink(missing_ok=True)

    # RTL run of the layout build from X, checked by the model
    entry = run_cocotb.Entry(0, "layout", module, TOP, ["start=x"])
    rtl_arguments = SimpleNamespace(out=str(workdir / "rtl"), run=arguments.rtl_run,
                                    param_format=arguments.param_format, random_start=None,
                                    build=None, no_checkers=False)
    os.environ["STL_PORT_TRACE"] = str(trace)
    try:
        outcome = run_cocotb.run_entry(entry, rtl_arguments)
    finally:
        del os.environ["STL_PORT_TRACE"]
    if not outcome.ok:
        raise GatesError(f"{module} on the RTL: {'; '.join(outcome.problems) or 'a test failed'}"
                         f" (log {outcome.log})")
    if not trace.is_file():
        raise GatesError(f"{module} on the RTL wrote no port trace")

    # Replay on the netlist
    fields = {"files": str(file_list(workdir, arguments, [f"+incdir+{REPO / 'rtl'}", str(REPLAY_BENCH)])),
              "top": REPLAY_TOP, "trace": str(trace), "seed": "1", "params": [], "start": []}
    command = run_cocotb.expand(arguments.replay_run, fields)
    if activity is not None:
        activity = Path(activity).resolve()
        activity.unlink(missing_ok=True)
        command += run_cocotb.expand(arguments.activity, {**fields, "file": str(activity),
                                                          "scope": f"{REPLAY_TOP}.dut"})
    log_path = workdir / "replay.log"
    problem = run_command(command, workdir, dict(os.environ), log_path)
    summary = [line for line in log_path.read_text(errors="replace").splitlines() if line.startswith("replay:")]
    if problem:
        detail = "; ".join(summary[-3:])
        raise GatesError(f"{module} replay on the netlist: {problem}; {detail} (log {log_path})")
    if not summary or not summary[-1].endswith(" 0 mismatches"):
        raise GatesError(f"{module} replay on the netlist gave no clean summary (log {log_path})")
    if activity is not None and not activity.is_file():
        raise GatesError(f"{module} replay wrote no activity file")
    return summary[-1][len("replay: "):]


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Run top-level tests on a netlist of stl_top.")
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--models", required=True, nargs="+", help="cell and macro simulation models")
    parser.add_argument("--out", required=True, help="folder for the runs")
    parser.add_argument("--run", help="template of a cocotb run on the netlist")
    parser.add_argument("--rtl-run", help="template of a cocotb run on the RTL")
    parser.add_argument("--param-format", default="-G{name}={value}")
    parser.add_argument("--replay-run", help="template of a trace replay on the netlist")
    parser.add_argument("--activity", help="template of the options that record activity to {file}")
    parser.add_argument("--cocotb", action="append", default=[], help="cocotb module run on the netlist")
    parser.add_argument("--replay", action="append", default=[], help="cocotb module replayed on the netlist")
    parser.add_argument("--record", action="append", default=[], metavar="MODULE=FILE",
                        help="module replayed with the netlist's activity recorded to FILE")
    arguments = parser.parse_args()

    runs = [("cocotb", module, None) for module in arguments.cocotb]
    runs += [("replay", module, None) for module in arguments.replay]
    for item in arguments.record:
        module, equals, activity = item.partition("=")
        if not equals:
            print(f"gates FAILED: --record {item} lacks =FILE")
            return 1
        runs.append(("replay", module, activity))

    missing = [str(path) for path in [arguments.netlist, *arguments.models] if not Path(path).is_file()]
    needs = {"cocotb": ("run",), "replay": ("rtl_run", "replay_run")}
    absent = {option for kind, _, _ in runs for option in needs[kind] if not getattr(arguments, option)}
    if arguments.record and not arguments.activity:
        absent.add("activity")
    if missing or absent or not runs:
        print(f"gates FAILED: missing {', '.join(missing + sorted(absent)) or 'a test'}")
        return 1

    failed = 0
    for kind, module, activity in runs:
        started = time.monotonic()
        try:
            if kind == "cocotb":
                detail = run_cocotb_on_netlist(module, arguments)
            else:
                detail = run_replay(module, arguments, activity)
            status = "ok"
        except GatesError as error:
            detail = str(error)
            status = "FAIL"
            failed += 1
        print(f"{status:4} gates.{kind}.{Path(module).stem:24} {time.monotonic() - started:8.1f} s  {detail}",
              flush=True)
    print(f"{len(runs) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
