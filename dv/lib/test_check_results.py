# =============================================================================
# test_check_results.py : self-test of the suite verdicts
# =============================================================================
import os
import subprocess
import sys

import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
CHECK = os.path.join(HERE, "check_results.py")

SUITE = "fake_suite"

TEST_MODULE = """
import cocotb


@cocotb.test()
async def test_first(dut):
    pass


@cocotb.test()
async def test_second(dut):
    pass
"""

RESULTS = """<?xml version="1.0" encoding="utf-8"?>
<testsuites name="results">
  <testsuite name="all" package="all">
    <testcase name="test_first" classname="test_fake" time="1.0"/>
    <testcase name="test_second" classname="test_fake" time="1.0">{second}</testcase>
  </testsuite>
</testsuites>
"""

FAILURE = '<failure message="Test failed"/>'


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
@pytest.fixture
def suite(tmp_path):
    folder = tmp_path / SUITE
    folder.mkdir()
    (folder / "suite.cfg").write_text('TOP=fake\nFILELISTS=""\nMODULES="test_fake"\n')
    (folder / "test_fake.py").write_text(TEST_MODULE)
    return tmp_path


def judge(base, known=(), log="", results=None, exit_code=0):
    (base / "known.txt").write_text("".join("%s.%s listed for the self-test\n" % (SUITE, t) for t in known))
    (base / "sim.log").write_text(log)
    results_file = base / "results.xml"
    if results is not None:
        results_file.write_text(results)
    elif results_file.exists():
        results_file.unlink()
    command = [sys.executable, CHECK, "--suite", SUITE, "--suite-dir", str(base / SUITE),
               "--results", str(results_file), "--log", str(base / "sim.log"),
               "--exit-code", str(exit_code), "--known", str(base / "known.txt")]
    proc = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return proc.returncode, proc.stdout


# -----------------------------------------------------------------------------
# Runs without a results file
# -----------------------------------------------------------------------------
def test_no_results_fails_with_one_test_listed(suite):
    code, text = judge(suite, known=["test_second"], exit_code=1)
    assert code == 1, text
    assert "not a known issue: %s.test_first" % SUITE in text


def test_no_results_fails_with_no_test_listed(suite):
    code, text = judge(suite, exit_code=1)
    assert code == 1, text


def test_no_results_known_when_every_test_listed(suite):
    code, text = judge(suite, known=["test_first", "test_second"], exit_code=1)
    assert code == 0, text
    assert "2 known" in text


def test_no_results_keeps_assertion_lines(suite):
    log = "Error: a_stream_quiet failed at 1234 ns\n"
    code, text = judge(suite, known=["test_first", "test_second"], log=log, exit_code=1)
    assert code == 1, text
    assert "a_stream_quiet" in text


def test_no_results_fails_when_tests_cannot_be_listed(suite):
    (suite / SUITE / "test_fake.py").write_text("raise ImportError('broken module')\n")
    code, text = judge(suite, known=["test_first", "test_second"], exit_code=1)
    assert code == 1, text


# -----------------------------------------------------------------------------
# Runs with a results file
# -----------------------------------------------------------------------------
def test_results_all_passed(suite):
    code, text = judge(suite, results=RESULTS.format(second=""))
    assert code == 0, text
    assert "2 passed" in text


def test_results_unlisted_failure(suite):
    code, text = judge(suite, results=RESULTS.format(second=FAILURE))
    assert code == 1, text


def test_results_listed_failure(suite):
    code, text = judge(suite, known=["test_second"], results=RESULTS.format(second=FAILURE))
    assert code == 0, text
    assert "1 known" in text


def test_results_assertion_line_fails(suite):
    log = "Fatal: a_ready_before_init failed\n"
    code, text = judge(suite, known=["test_second"], log=log, results=RESULTS.format(second=FAILURE))
    assert code == 1, text
    assert "a_ready_before_init" in text


def running(name, index):
    return "     0.00ns INFO     cocotb.regression                  running test_fake.%s (%d/2)\n" % (name, index)


def test_results_assertion_inside_listed_failure_known(suite):
    log = running("test_first", 1) + running("test_second", 2) + "ERROR: a_stream_stall_bound failed\n"
    code, text = judge(suite, known=["test_second"], log=log, results=RESULTS.format(second=FAILURE))
    assert code == 0, text
    assert "1 assertion or error lines inside listed tests" in text


def test_results_assertion_inside_other_test_fails(suite):
    log = running("test_first", 1) + "ERROR: a_stream_stall_bound failed\n" + running("test_second", 2)
    code, text = judge(suite, known=["test_second"], log=log, results=RESULTS.format(second=FAILURE))
    assert code == 1, text
    assert "a_stream_stall_bound" in text


def test_results_assertion_inside_listed_pass_fails(suite):
    log = running("test_first", 1) + running("test_second", 2) + "ERROR: a_stream_stall_bound failed\n"
    code, text = judge(suite, known=["test_second"], log=log, results=RESULTS.format(second=""))
    assert code == 1, text
