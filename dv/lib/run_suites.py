#!/usr/bin/env python3
# =============================================================================
# run_suites.py : run cocotb suites in parallel and total them
# =============================================================================
import argparse
import os
import shlex
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor


def run_one(runner, suite, build, seed):
    out_dir = os.path.join(build, "test", suite)
    os.makedirs(out_dir, exist_ok=True)
    start = time.time()
    proc = subprocess.run(shlex.split(runner) + [os.path.join("dv", "tests", suite), out_dir, str(seed)],
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return suite, proc.returncode, proc.stdout, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runner", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("suites", nargs="*")
    args = parser.parse_args()

    summary = os.path.abspath(os.path.join(args.build, "summary.txt"))
    os.makedirs(args.build, exist_ok=True)
    if os.path.exists(summary):
        os.remove(summary)
    os.environ["TM_SUMMARY"] = summary

    status = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, args.runner, s, args.build, args.seed) for s in args.suites]
        for future in futures:
            suite, code, text, seconds = future.result()
            print("---- %s (%.0f s)" % (suite, seconds))
            print(text.rstrip())
            status |= code != 0

    rows = []
    if os.path.exists(summary):
        with open(summary) as handle:
            rows = [line.split() for line in handle if line.strip()]
    passed = sum(int(r[1]) for r in rows)
    failed = sum(int(r[2]) for r in rows)
    known = sum(int(r[3]) for r in rows)
    missing = len(args.suites) - len(rows)
    if missing > 0:
        print("%d suite(s) produced no result" % missing)
        failed += missing
    print("known issues failing as listed: %d" % known)
    print("%d passed, %d failed" % (passed, failed))
    sys.exit(1 if (status or failed or passed == 0) else 0)


if __name__ == "__main__":
    main()
