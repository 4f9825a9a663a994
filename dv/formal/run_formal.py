#!/usr/bin/env python3
# =============================================================================
# run_formal.py : run every SymbiYosys proof and total the results
# =============================================================================
import argparse
import glob
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "lib"))
from job_slots import JobSlots  # noqa: E402


# -----------------------------------------------------------------------------
# Proof list
# -----------------------------------------------------------------------------
def sections(path):
    found = {}
    name = None
    with open(path) as handle:
        for line in handle:
            head = re.match(r"^\[(\w+)\]\s*$", line)
            if head:
                name = head.group(1)
                found[name] = []
            elif name is not None:
                found[name].append(line.rstrip("\n"))
    return found


def proofs(folder):
    found = []
    for path in sorted(glob.glob(os.path.join(folder, "*.sby"))):
        base = os.path.splitext(os.path.basename(path))[0]
        tasks = [t.split(":")[0].split()[0] for t in sections(path).get("tasks", []) if t.strip()]
        if not tasks:
            found.append((base, path, None))
        for task in tasks:
            found.append((base + "_" + task, path, task))
    return found


def known_failures(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                parts = line.split(None, 1)
                if parts and parts[0].startswith("formal."):
                    known[parts[0][len("formal."):]] = parts[1].strip() if len(parts) > 1 else ""
    return known


# -----------------------------------------------------------------------------
# One proof
# -----------------------------------------------------------------------------
def describe(workdir):
    """Mode, engine and depth as the task ran them."""
    conf = sections(os.path.join(workdir, "config.sby"))
    options = dict(line.split(None, 1) for line in conf.get("options", []) if len(line.split(None, 1)) == 2)
    engines = [line.strip() for line in conf.get("engines", []) if line.strip()]
    mode = options.get("mode", "?").strip()
    depth = options.get("depth", "20").strip()
    return mode, " / ".join(engines), depth


def run_one(name, path, task, build, limit):
    # one work folder per task, so that tasks of one file run side by side
    workdir = os.path.join(build, name)
    command = ["sby", "-f", "-d", workdir, path]
    if task:
        command.append(task)
    start = time.time()
    # own process group, so that a time-out also ends the solvers
    proc = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True)
    try:
        text, _ = proc.communicate(timeout=limit)
        timed_out = False
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        text, _ = proc.communicate()
        timed_out = True
    seconds = time.time() - start

    status = "ERROR"
    status_file = os.path.join(workdir, "status")
    if timed_out:
        status = "TIMEOUT"
    elif os.path.exists(status_file):
        with open(status_file) as handle:
            words = handle.read().split()
        if words and words[0] in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT"):
            status = words[0]

    mode, engine, depth = ("?", "?", "?")
    if os.path.exists(os.path.join(workdir, "config.sby")):
        mode, engine, depth = describe(workdir)

    # a prove task passes only on a full proof, a bmc task only to its depth
    kind = "bounded, depth %s" % depth if mode == "bmc" else "full" if mode == "prove" else mode
    if status == "PASS" and mode == "prove" and "successful proof" not in text:
        status = "UNKNOWN"

    detail = ""
    for line in text.splitlines():
        if "failed assertion" in line or "counterexample trace" in line:
            detail = line.split("summary:", 1)[-1].strip()
            break
    return name, status, kind, engine, seconds, detail, text


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--folder", default="dv/formal")
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=300, help="seconds per proof")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--first", type=lambda text: text.split(","), default=[],
                        help="proofs started ahead of the others, comma separated")
    parser.add_argument("only", nargs="*", help="proof names to run, all when empty")
    args = parser.parse_args()

    os.makedirs(args.build, exist_ok=True)
    todo = proofs(args.folder)
    if args.only:
        todo = [p for p in todo if p[0] in args.only or any(p[0].startswith(o + "_") for o in args.only)]
    if not todo:
        print("formal: no proof found")
        sys.exit(1)
    known = known_failures(args.known)
    rank = {name: index for index, name in enumerate(args.first)}

    # each proof holds a slot, and under make -j a jobserver token
    slots = JobSlots(args.jobs)

    def run_in_slot(name, path, task):
        token = slots.acquire()
        try:
            return run_one(name, path, task, args.build, args.timeout)
        finally:
            slots.release(token)

    rows = []
    begin = time.time()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # started longest first, reported in file order
        started = sorted(todo, key=lambda p: rank.get(p[0], len(rank)))
        futures = dict(zip(started, [pool.submit(run_in_slot, n, p, t) for n, p, t in started]))
        for future in (futures[p] for p in todo):
            name, status, kind, engine, seconds, detail, text = future.result()
            with open(os.path.join(args.build, name + ".log"), "w") as handle:
                handle.write(text)
            note = ""
            if status != "PASS" and name in known:
                note = "known: " + known[name]
            elif detail:
                note = detail
            line = "%-24s %-8s %-22s %-28s %6.0f s  %s" % (name, status, kind, engine, seconds, note)
            print(line.rstrip())
            rows.append((name, status, line.rstrip()))

    passed = sum(1 for r in rows if r[1] == "PASS")
    failed = len(rows) - passed
    known_failed = sum(1 for r in rows if r[1] != "PASS" and r[0] in known)
    total = "formal: %d proofs, %d passed, %d failed (%d of them known) in %.0f s" % (
        len(rows), passed, failed, known_failed, time.time() - begin)
    print(total)
    with open(os.path.join(args.build, "summary.txt"), "w") as handle:
        for row in rows:
            handle.write(row[2] + "\n")
        handle.write(total + "\n")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
