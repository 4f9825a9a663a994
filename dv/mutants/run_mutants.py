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
import signal
import subprocess
import sys
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor

from proof_stamp import read_stamps, stamp_matches

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "lib"))
from job_slots import JobSlots  # noqa: E402

WALL_LIMIT = 600

# the cycle watchdog allows twice the unmutated simulated time plus this margin
WATCHDOG_MARGIN_NS = 20000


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


def wanted_rows(spec):
    """Row ids named by a list such as M33-M44,M47, or None for every row."""
    if not spec:
        return None
    names = set()
    for part in spec.split(","):
        first, _, last = part.partition("-")
        if last:
            names.update("M%02d" % n for n in range(int(first[1:]), int(last[1:]) + 1))
        else:
            names.add(first)
    return names


def passed_suites(summary):
    good = set()
    if os.path.exists(summary):
        with open(summary) as handle:
            for line in handle:
                parts = line.split()
                if len(parts) == 4 and int(parts[1]) > 0 and int(parts[2]) == 0:
                    good.add(parts[0])
    return good


def sim_times(results):
    """Simulated duration in ns of each test of an unmutated run."""
    times = {}
    if os.path.exists(results):
        for case in ET.parse(results).getroot().findall(".//testcase"):
            props = {p.get("name"): p.get("value") for p in case.findall(".//property")}
            try:
                times[case.get("name")] = float(props.get("sim_time_duration", "0"))
            except ValueError:
                times[case.get("name")] = 0.0
    return times


def wall_times(results):
    """Wall seconds of each test of an unmutated run."""
    times = {}
    if os.path.exists(results):
        for case in ET.parse(results).getroot().findall(".//testcase"):
            try:
                times[case.get("name")] = float(case.get("time", "0"))
            except ValueError:
                times[case.get("name")] = 0.0
    return times


def failed_tests(results):
    names = []
    if os.path.exists(results):
        for case in ET.parse(results).getroot().findall(".//testcase"):
            if case.find("failure") is not None or case.find("error") is not None:
                names.append(case.get("name"))
    return names


def shadow_tree(root, work):
    # rtl and dv are copied so that no file list can reach the unmutated sources
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, "rtl"), ignore=ignore)
    shutil.copytree(os.path.join(root, "dv"), os.path.join(work, "dv"), ignore=ignore)
    # the C header test compiles against sw/include
    for name in ("tools", "Makefile", "sw"):
        os.symlink(os.path.join(root, name), os.path.join(work, name))


def squash(text):
    return " ".join(text.split("//")[0].split())


def apply(work, row):
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    wanted = squash(row["old"])
    # the drawn line is the n-th line of its text (white space aside) in its file
    found = [i for i, text in enumerate(lines) if squash(text) == wanted]
    occurrence = int(row.get("occurrence") or 1)
    if len(found) < occurrence:
        return False
    index = found[occurrence - 1]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def run_row(root, build, runner, unmutated, row):
    work = os.path.join(build, row["id"])
    shadow_tree(root, work)
    if not apply(work, row):
        return row, "line-gone", ""
    env = dict(os.environ)
    env.pop("TM_SUMMARY", None)
    times = sim_times(os.path.join(unmutated, "test", row["suite"], "results.xml"))
    if row["test"] not in ("*", ""):
        env["COCOTB_TEST_FILTER"] = r"(^|\.)%s$" % row["test"]
        budget = times.get(row["test"], 0.0)
    else:
        budget = sum(times.values())
    if budget <= 0:
        return row, "no-baseline", ""
    env["TM_SIM_LIMIT_NS"] = str(int(2 * budget + WATCHDOG_MARGIN_NS))
    out_dir = os.path.join(work, "out")
    # own process group, so that a time-out also ends the simulator under the runner
    proc = subprocess.Popen(shlex.split(runner) + [os.path.join("dv", "tests", row["suite"]), out_dir, "1"],
                            cwd=work, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, start_new_session=True)
    try:
        text, _ = proc.communicate(timeout=WALL_LIMIT)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return row, "timeout", ""
    if "no results file" in text:
        return row, "build-error", text[-2000:]
    if proc.returncode != 0:
        return row, "killed", ",".join(failed_tests(os.path.join(out_dir, "results.xml")))
    return row, "survived", text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--runner", required=True)
    parser.add_argument("--summary", required=True, help="results of the unmutated run")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--rows", help="run only these rows, for example M33-M44,M47")
    parser.add_argument("--record", action="store_true",
                        help="write the first killing test into rows whose test is '*'")
    args = parser.parse_args()

    root = os.getcwd()
    build = os.path.abspath(args.build)
    rows = read_table(args.table)
    wanted = wanted_rows(args.rows)
    if wanted is not None:
        rows = [r for r in rows if r["id"] in wanted]
    waived = read_waivers(args.waivers)
    stamps = read_stamps(os.path.join(os.path.dirname(os.path.abspath(args.table)), "equiv", "proved.txt"))
    good = passed_suites(args.summary)
    if not os.path.exists(args.summary):
        print("no results of the unmutated run: run the suites first")
        sys.exit(1)

    runnable = [r for r in rows if r["suite"] in good]
    for row in rows:
        if row["suite"] not in good:
            print("%s %-10s not run: suite %s did not pass unmutated" % (row["id"], row["unit"], row["suite"]))

    bad = 0
    unmutated = os.path.dirname(os.path.abspath(args.summary))
    recorded = {}
    # rows start longest first by the unmutated run and are reported in table order;
    # under make -j each holds a jobserver token
    slots = JobSlots(args.jobs)
    walls = {}

    def expected(row):
        if row["suite"] not in walls:
            walls[row["suite"]] = wall_times(os.path.join(unmutated, "test", row["suite"], "results.xml"))
        times = walls[row["suite"]]
        return sum(times.values()) if row["test"] in ("*", "") else times.get(row["test"], 0.0)

    def run_in_slot(row):
        token = slots.acquire()
        try:
            return run_row(root, build, args.runner, unmutated, row)
        finally:
            slots.release(token)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        started = sorted(runnable, key=lambda r: -expected(r))
        futures = dict(zip((r["id"] for r in started), [pool.submit(run_in_slot, r) for r in started]))
        for row, verdict, text in (futures[r["id"]].result() for r in runnable):
            note = ""
            proof = os.path.join("dv", "mutants", "equiv", row["id"] + ".eqy")
            if verdict == "survived" and os.path.exists(proof) and stamp_matches(stamps, row["id"], row["file"]):
                verdict = "equivalent"
                note = " (proof %s, run by make mutants-equiv on this RTL)" % proof
            elif verdict == "survived" and os.path.exists(proof):
                verdict = "proof-stale"
                note = " (%s changed since make mutants-equiv last proved %s)" % (row["file"], proof)
                bad += 1
            elif verdict == "survived" and row["id"] in waived:
                note = " (waived: %s)" % waived[row["id"]]
            elif verdict == "killed":
                note = "  [%s]" % text
                if row["test"] in ("*", "") and text:
                    recorded[row["id"]] = text.split(",")[0]
            else:
                bad += 1
            print("%s %-10s %-8s %-11s %s:%s  %s  ->  %s%s" % (row["id"], row["unit"], row["kind"], verdict,
                  row["file"], row["line"], row["old"], row["new"], note))
    if args.record and recorded:
        with open(args.table) as handle:
            lines = handle.readlines()
        header = lines[0].rstrip("\n").split("\t")
        column = header.index("test")
        for index in range(1, len(lines)):
            cells = lines[index].rstrip("\n").split("\t")
            if cells[0] in recorded:
                cells[column] = recorded[cells[0]]
                lines[index] = "\t".join(cells) + "\n"
        with open(args.table, "w") as handle:
            handle.writelines(lines)
    killed_or_waived = len(runnable) - bad
    print("mutants: %d run, %d killed, proved equivalent or waived, %d not killed, %d not run" %
          (len(runnable), killed_or_waived, bad, len(rows) - len(runnable)))
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
