# ============================================================================
# test_known_runs.py : test runner verdicts of known= lines (pytest)
# ============================================================================

from types import SimpleNamespace

import run_cocotb
from run_cocotb import Entry, Outcome, read_results

KEY = "closed-loop-balance"
MISS = f'<failure message="known {KEY}: deepest queue averages 2.56 x the mean, target 2.0" type="KnownMiss"/>'
MISMATCH = '<failure message="1 mismatches, first: GCNT TEL_ACCEPT reads 5, model gives 6" type="AssertionError"/>'


def results(tmp_path, *cases):
    body = "".join(f'<testcase classname="test_loop" name="test_{number}">{case}</testcase>'
                   for number, case in enumerate(cases))
    path = tmp_path / "results.xml"
    path.write_text(f'<testsuites><testsuite name="test_loop">{body}</testsuite></testsuites>')
    return path


def outcome(tmp_path, *cases, options=(f"known={KEY}",), problems=()):
    run = Outcome(Entry(1, "default", "dv/tests/test_loop.py", "stl_top", list(options)))
    run.problems += problems
    read_results(run, results(tmp_path, *cases))
    return run


# ----------------------------------------------------------------------------
# Verdict of one run
# ----------------------------------------------------------------------------

def test_known_miss_alone_is_excused(tmp_path):
    run = outcome(tmp_path, MISS, "")
    assert run.excused and not run.ok and run.status == "KNOWN"
    assert (run.passed, run.failed) == (1, 0)


def test_other_failure_is_counted(tmp_path):
    run = outcome(tmp_path, MISS, MISMATCH)
    assert not run.excused and run.status == "FAIL" and run.failed == 1


def test_watchdog_is_counted(tmp_path):
    run = outcome(tmp_path, '<failure message="watchdog: test ran past cycle 90000" type="BenchError"/>')
    assert not run.excused and run.failed == 1


def test_miss_of_another_key_is_counted(tmp_path):
    run = outcome(tmp_path, MISS, options=("known=closed-loop-conn",))
    assert not run.excused and run.failed == 1


def test_miss_without_known_line_is_counted(tmp_path):
    run = outcome(tmp_path, MISS, options=())
    assert not run.excused and run.failed == 1


def test_key_in_a_plain_assertion_is_counted(tmp_path):
    run = outcome(tmp_path, f'<failure message="known {KEY}: text" type="AssertionError"/>')
    assert not run.excused and run.failed == 1


def test_crash_is_counted(tmp_path):
    run = outcome(tmp_path, MISS, problems=["run exited with 1"])
    assert not run.excused and run.status == "FAIL"


def test_time_out_is_counted(tmp_path):
    run = Outcome(Entry(1, "default", "dv/tests/test_loop.py", "stl_top", [f"known={KEY}"]))
    run.problems.append("run timed out after 600 s")
    read_results(run, tmp_path / "results.xml")
    assert not run.excused and run.status == "FAIL"


# ----------------------------------------------------------------------------
# Summary line and exit status
# ----------------------------------------------------------------------------

def summary(monkeypatch, runs):
    verdicts = {id(run.entry): run for run in runs}
    monkeypatch.setattr(run_cocotb, "run_and_record", lambda entry, arguments: verdicts[id(entry)])
    entries = [run.entry for run in runs]
    return run_cocotb.run_all(entries, entries, SimpleNamespace(jobs=1), [])


def test_summary_of_an_excused_run(tmp_path, monkeypatch, capsys):
    line, status = summary(monkeypatch, [outcome(tmp_path, MISS)])
    assert (line, status) == ("0 passed, 0 failed", 0)
    assert f"known issue '{KEY}' excused" in capsys.readouterr().out


def test_summary_of_a_failed_known_run(tmp_path, monkeypatch, capsys):
    line, status = summary(monkeypatch, [outcome(tmp_path, MISS, MISMATCH)])
    assert (line, status) == ("0 passed, 1 failed", 1)
    assert f"known issue '{KEY}' not excused" in capsys.readouterr().out


def test_summary_of_a_crashed_known_run(tmp_path, monkeypatch):
    line, status = summary(monkeypatch, [outcome(tmp_path, MISS, problems=["run exited with 1"])])
    assert (line, status) == ("0 passed, 1 failed", 1)
