#!/usr/bin/env python3
# =============================================================================
# cover_by_test.py : run each test of the test plan alone and check its points
# =============================================================================
"""Exit 0 only when every test named in the test plan, run alone on Verilator,
passes and hits every cover point the plan gives it."""

import argparse
import os
import shlex
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

import coverage_report as cr


def run_one(runner, build, seed, suite, test):
    out_dir = os.path.join(build, "%s.%s" % (suite, test))
    os.makedirs(out_dir, exist_ok=True)
    env = dict(os.environ, COCOTB_TEST_FILTER=r"\.%s$" % test)
    proc = subprocess.run(shlex.split(runner) + [os.path.join("dv", "tests", suite), out_dir, str(seed)],
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, env=env)
    return out_dir, proc.returncode, proc.stdout


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runner", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--testplan", required=True)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    plan = cr.load_testplan(args.testplan)
    tests = {}
    for point, where, suite, test in plan:
        tests.setdefault((suite, test), []).append(point)

    problems = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {key: pool.submit(run_one, args.runner, args.build, args.seed, *key) for key in tests}
        for (suite, test), future in futures.items():
            out_dir, code, text = future.result()
            outcome = cr.test_outcome(os.path.join(out_dir, "results.xml"), test)
            dat = os.path.join(out_dir, "coverage.dat")
            counts = cr.cover_counts(dat) if os.path.exists(dat) else {}
            if code != 0 or outcome != "passed":
                problems.append("%s.%s %s" % (suite, test, outcome if outcome != "passed" else "failed"))
            for point in tests[(suite, test)]:
                hits = counts.get(point, 0)
                print("%-34s %-48s %d hits" % (point, suite + "." + test, hits))
                if hits == 0:
                    problems.append("%s not hit by %s.%s alone" % (point, suite, test))

    for line in problems:
        print("FAILED " + line)
    print("%d tests, %d cover points, %s" % (len(tests), len(plan), "FAILED" if problems else "ok"))
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
