#!/usr/bin/env python3
# ============================================================================
# gates.py : top-level cocotb tests on a synthesized or routed netlist
# ============================================================================

import argparse
import shlex
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(REPO / "dv"))

import run_cocotb  # noqa: E402

TOP = "stl_top"
TIMEOUT = 3600


# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------

def run_test(module, arguments, activity=None):
    name = Path(module).stem
    workdir = Path(arguments.out).resolve() / name
    workdir.mkdir(parents=True, exist_ok=True)
    results_file = workdir / "results.xml"
    results_file.unlink(missing_ok=True)

    # Cell models first, then the macro model and the netlist
    files = [str(Path(path).resolve()) for path in arguments.models]
    files.append(str(Path(arguments.netlist).resolve()))
    file_list = workdir / "files.f"
    file_list.write_text("\n".join(files) + "\n")

    environment = run_cocotb.cocotb_environment(
        run_cocotb.Entry(0, "layout", module, TOP, []),
        workdir,
        results_file,
        {"STL_NETLIST": "1"},
    )
    fields = {"files": str(file_list), "top": TOP, "seed": "1", "workdir": str(workdir), "params": [], "start": []}
    command = run_cocotb.expand(arguments.run, fields)
    if activity is not None:
        command += run_cocotb.expand(arguments.activity, {**fields, "file": str(Path(activity).resolve())})

    outcome = run_cocotb.Outcome(run_cocotb.Entry(0, "layout", module, TOP, []))
    started = time.monotonic()
    log_path = workdir / "run.log"
    with open(log_path, "w") as log:
        log.write(f"$ {shlex.join(command)}\n")
        log.flush()
        try:
            process = subprocess.run(command, cwd=workdir, env=environment, stdin=subprocess.DEVNULL,
                                     stdout=log, stderr=subprocess.STDOUT, timeout=TIMEOUT)
            if process.returncode != 0:
                outcome.problems.append(f"simulator exited with {process.returncode}")
        except subprocess.TimeoutExpired:
            outcome.problems.append(f"timed out after {TIMEOUT} s")
    run_cocotb.read_results(outcome, results_file)
    if activity is not None and not Path(activity).is_file():
        outcome.problems.append("no activity file written")
    outcome.seconds = time.monotonic() - started

    status = "ok" if outcome.ok else "FAIL"
    detail = "; ".join(outcome.problems)
    print(f"{status:4} gates.{name:40} {outcome.passed:3} passed {outcome.failed:3} failed "
          f"{outcome.seconds:7.1f} s {detail}", flush=True)
    if not outcome.ok:
        for line in log_path.read_text(errors="replace").splitlines()[-25:]:
            print(f"     | {line}")
        print(f"     | log: {log_path}")
    return outcome


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Run top-level cocotb tests on a netlist of stl_top.")
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--models", required=True, nargs="+", help="cell and macro simulation models")
    parser.add_argument("--out", required=True, help="folder for the runs")
    parser.add_argument("--run", required=True, help="simulation command template")
    parser.add_argument("--activity", help="template of the options that record activity to {file}")
    parser.add_argument("--test", action="append", default=[], help="test module to run")
    parser.add_argument("--record", action="append", default=[], metavar="MODULE=FILE",
                        help="test module to run with its activity recorded to FILE")
    arguments = parser.parse_args()

    missing = [str(path) for path in [arguments.netlist, *map(Path, arguments.models)] if not Path(path).is_file()]
    if missing:
        print(f"gates FAILED: missing {', '.join(missing)}")
        return 1
    if arguments.record and not arguments.activity:
        print("gates FAILED: --record needs --activity")
        return 1

    runs = [(module, None) for module in arguments.test]
    for item in arguments.record:
        module, equals, activity = item.partition("=")
        if not equals:
            print(f"gates FAILED: --record {item} lacks =FILE")
            return 1
        runs.append((module, activity))
    if not runs:
        print("gates FAILED: no test given")
        return 1

    outcomes = [run_test(module, arguments, activity) for module, activity in runs]
    passed = sum(outcome.passed for outcome in outcomes)
    failed = sum(outcome.failed for outcome in outcomes)
    failed += sum(1 for outcome in outcomes if outcome.problems and outcome.failed == 0)
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
