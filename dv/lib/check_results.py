#!/usr/bin/env python3
# =============================================================================
# check_results.py : judge a suite run from its results and logs
# =============================================================================
"""Exit 0 only when the run executed tests and every failure is a listed known issue."""

import argparse
import os
import re
import subprocess
import sys
import xml.etree.ElementTree as ET

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# a suite's tests as cocotb itself finds them, one "skip fullname name" line each
DISCOVER = """
import sys
import cocotb
cocotb.RANDOM_SEED = 0
from cocotb.regression import RegressionManager
manager = RegressionManager()
manager.discover_tests(*sys.argv[1:])
for test in manager._test_queue:
    print(int(bool(test.skip)), test.fullname, test.name)
"""


# the line cocotb writes as each test starts, and the messages that fail a run
RUNNING = re.compile(r"running [^.\s]+\.(\S+) \(\d+/\d+\)\s*$")
ERROR_PREFIXES = ("ERROR:", "FATAL:", "Error:", "Fatal:")


def error_lines(logs, excused=()):
    """Error lines of the logs, and apart from them those written while an excused test ran."""
    kept, inside = [], []
    for text in logs:
        current = None
        for line in text.splitlines():
            match = RUNNING.search(line)
            if match:
                current = match.group(1)
            elif line.startswith(ERROR_PREFIXES):
                (inside if current in excused else kept).append(line)
    return kept, inside


def load_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def suite_tests(suite_dir):
    """(skipped, full name, name) of every test of a suite, or None when they cannot be listed."""
    config = os.path.join(suite_dir, "suite.cfg")
    if not os.path.exists(config):
        return None
    text = subprocess.run(["bash", "-c", 'MODULES=""; . "$1"; echo "$MODULES"', "-", config],
                          stdout=subprocess.PIPE, text=True).stdout
    modules = text.replace(",", " ").split()
    if not modules:
        return None
    paths = [os.path.abspath(suite_dir), os.path.join(ROOT, "dv", "lib"), os.path.join(ROOT, "dv", "model")]
    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join(paths + [env.get("PYTHONPATH", "")]).rstrip(os.pathsep)
    proc = subprocess.run([sys.executable, "-c", DISCOVER] + modules, stdout=subprocess.PIPE,
                          stderr=subprocess.DEVNULL, text=True, env=env)
    if proc.returncode != 0:
        return None
    tests = []
    for line in proc.stdout.splitlines():
        fields = line.split()
        if len(fields) != 3:
            return None
        tests.append((fields[0] != "0", fields[1], fields[2]))
    return tests or None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", required=True)
    # a suite run in shards gives one results file, log and exit code a shard
    parser.add_argument("--results", nargs="+", default=[])
    parser.add_argument("--log", nargs="+", required=True)
    parser.add_argument("--exit-code", nargs="+", type=int, required=True)
    parser.add_argument("--known")
    parser.add_argument("--suite-dir", help="folder of the cocotb suite, to list its tests")
    parser.add_argument("--plain", action="store_true", help="no cocotb results file")
    args = parser.parse_args()
    if len(args.log) != len(args.exit_code) or (args.results and len(args.results) != len(args.log)):
        parser.error("one log and exit code for each results file")

    known = load_known(args.known)
    logs = [open(p, errors="replace").read() if os.path.exists(p) else "" for p in args.log]
    log_text = "\n".join(logs)
    exit_code = next((c for c in args.exit_code if c != 0), 0)
    results = [p for p in args.results if os.path.exists(p)]
    shards = len(args.log)
    problems = []
    passed = failed = known_failed = skipped = 0

    # assertion failures and fatal messages in the log
    assertion_lines, _ = error_lines(logs)

    if args.plain:
        if exit_code != 0 or assertion_lines:
            failed = 1
            problems.append("testbench exit code %d" % exit_code)
        elif "TEST PASSED" not in log_text:
            failed = 1
            problems.append("no TEST PASSED line")
        else:
            passed = 1
    else:
        tests = suite_tests(args.suite_dir) if (args.suite_dir and not results) else None
        unlisted = ["%s.%s" % (args.suite, name) for _, _, name in tests or []
                    if "%s.%s" % (args.suite, name) not in known]
        if not results and tests and not unlisted:
            # every test of the suite is a listed known issue, and the run left no results
            known_failed = len(tests)
            print("KNOWN  %s: no results file (simulator exit code %d); all %d tests listed as known issues"
                  % (args.suite, exit_code, len(tests)))
            for line in logs[0].splitlines()[-5:]:
                print("       " + line)
        elif not results:
            failed += 1
            problems.append("no results file (simulator exit code %d)" % exit_code)
            if args.suite_dir and tests is None:
                problems.append("tests of %s could not be listed" % args.suite_dir)
            for name in unlisted:
                problems.append("not a known issue: %s" % name)
        else:
            cases = []
            for index, path in enumerate(args.results):
                shard = " in shard %d of %d" % (index + 1, shards) if shards > 1 else ""
                if not os.path.exists(path):
                    failed += 1
                    problems.append("no results file%s (simulator exit code %d)" % (shard, args.exit_code[index]))
                    continue
                found = ET.parse(path).getroot().findall(".//testcase")
                if not found:
                    failed += 1
                    problems.append("no test ran%s" % shard)
                cases.extend(found)
            seen = set()
            known_bad = set()
            for case in cases:
                name = "%s.%s" % (args.suite, case.get("name"))
                if name in seen:
                    failed += 1
                    problems.append("%s ran in two shards" % name)
                    continue
                seen.add(name)
                bad = case.find("failure") is not None or case.find("error") is not None
                if case.find("skipped") is not None:
                    skipped += 1
                    print("SKIP   %s" % name)
                    continue
                if bad and name in known:
                    known_failed += 1
                    known_bad.add(case.get("name"))
                    print("KNOWN  %s (%s)" % (name, known[name]))
                elif bad:
                    failed += 1
                    print("FAIL   %s" % name)
                else:
                    passed += 1
                    if name in known:
                        print("NOTE   %s is listed as a known issue but passed" % name)
            # a listed test that failed may have fired assertions, which are part of its issue
            assertion_lines, inside = error_lines(logs, known_bad)
            if inside:
                print("KNOWN  %d assertion or error lines inside listed tests, the first: %s" % (len(inside),
                                                                                            inside[0]))
        if assertion_lines:
            failed += 1
            problems.append("assertion or error messages in the log:")
            problems.extend("  " + l for l in assertion_lines[:10])
        elif exit_code != 0 and not problems and failed == 0 and known_failed == 0:
            failed += 1
            problems.append("simulator exit code %d" % exit_code)

    for line in problems:
        print("       " + line)
    status = "ok" if (failed == 0 and not problems) else "FAILED"
    print("%s: %d passed, %d failed, %d known, %d skipped (%s)" % (args.suite, passed, failed, known_failed,
                                                                 skipped, status))
    summary = os.environ.get("TM_SUMMARY")
    if summary:
        with open(summary, "a") as handle:
            handle.write("%s %d %d %d\n" % (args.suite, passed, failed, known_failed))
    sys.exit(0 if status == "ok" else 1)


if __name__ == "__main__":
    main()
