#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : run each mutant of the table against its unit's test
# =============================================================================
"""A mutant is applied to a copy of rtl/ and run against the test named in its
row. Only a failing test or assertion kills it; a build error or a wall-clock
time-out is reported as such and never counts as a kill. Rows whose suite did
not pass unmutated in this run are not run, and said so."""

import argparse
import os
import shlex
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

WALL_LIMIT = 600


def read_table(path):
    with open(path) as handle:
        lines = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    header = lines[0]
    return [dict(zip(header, row)) for row in lines[1:]]


def read_waivers(path):
    waived = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    name, _, reason = line.strip().partition(" ")
                    waived[name] = reason
    return waived


def passed_suites(summary):
    good = set()
    if os.path.exists(summary):
        with open(summary) as handle:
            for line in handle:
                parts = line.split()
                if len(parts) == 4 and int(parts[1]) > 0 and int(parts[2]) == 0:
                    good.add(parts[0])
    return good


def shadow_tree(root, work):
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, "rtl"))
    for name in ("dv", "tools", "Makefile"):
        os.symlink(os.path.join(root, name), os.path.join(work, name))


def apply(work, row):
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return False
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def run_row(root, build, runner, row):
    work = os.path.join(build, row["id"])
    shadow_tree(root, work)
    if not apply(work, row):
        return row, "line-gone", ""
    env = dict(os.environ)
    env.pop("TM_SUMMARY", None)
    if row["test"] not in ("*", ""):
        env["COCOTB_TEST_FILTER"] = row["test"]
    out_dir = os.path.join(work, "out")
    try:
        proc = subprocess.run(shlex.split(runner) + [os.path.join("dv", "tests", row["suite"]), out_dir, "1"],
                              cwd=work, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=WALL_LIMIT)
    except subprocess.TimeoutExpired:
        return row, "timeout", ""
    text = proc.stdout
    if "no results file" in text:
        return row, "build-error", text[-2000:]
    if proc.returncode != 0:
        return row, "killed", text
    return row, "survived", text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--runner", required=True)
    parser.add_argument("--summary", required=True, help="results of the unmutated run")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    root = os.getcwd()
    build = os.path.abspath(args.build)
    rows = read_table(args.table)
    waived = read_waivers(args.waivers)
    good = passed_suites(args.summary)
    if not os.path.exists(args.summary):
        print("no results of the unmutated run: run the suites first")
        sys.exit(1)

    runnable = [r for r in rows if r["suite"] in good]
    for row in rows:
        if row["suite"] not in good:
            print("%s %-10s not run: suite %s did not pass unmutated" % (row["id"], row["unit"], row["suite"]))

    bad = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, text in pool.map(lambda r: run_row(root, build, args.runner, r), runnable):
            note = ""
            if verdict == "survived" and row["id"] in waived:
                note = " (waived: %s)" % waived[row["id"]]
            elif verdict != "killed":
                bad += 1
            print("%s %-10s %-8s %-11s %s:%s  %s  ->  %s%s" % (row["id"], row["unit"], row["kind"], verdict,
                  row["file"], row["line"], row["old"], row["new"], note))
    killed_or_waived = len(runnable) - bad
    print("mutants: %d run, %d killed or waived, %d not killed, %d not run" %
          (len(runnable), killed_or_waived, bad, len(rows) - len(runnable)))
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
