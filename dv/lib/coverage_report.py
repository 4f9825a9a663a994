#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : merge Verilator coverage, judge units and cover points
# =============================================================================
"""Exit 0 only when every unit and the total reach the threshold in lines and
branches, every exclusion matches exactly one source line, and every cover
point of the test plan was hit in the run of the suite that holds its test."""

import argparse
import glob
import os
import re
import subprocess
import sys
import xml.etree.ElementTree as ET

ROOT = os.getcwd()


# -----------------------------------------------------------------------------
# Units: each RTL file belongs to one rtl/<unit>.f build
# -----------------------------------------------------------------------------
def read_filelist(path):
    base = os.path.dirname(path)
    files = []
    for line in open(path):
        line = line.split("//")[0].strip()
        if line and not line.startswith(("-", "+")):
            files.append(os.path.normpath(os.path.join(base, line)))
    return files


def unit_map():
    """Shared files go to tm_common, the top takes only what no unit lists."""
    lists = {os.path.basename(p)[:-2]: read_filelist(p) for p in sorted(glob.glob("rtl/tm_*.f"))}
    owner = {}
    order = ["tm_common"] + sorted(lists, key=lambda name: len(lists[name]))
    order = [name for name in order if name != "tm_hsr_engine"] + ["tm_hsr_engine"]
    for name in order:
        for path in lists.get(name, []):
            owner.setdefault(path, name)
    for path in glob.glob("rtl/include/*.vh"):
        owner.setdefault(os.path.normpath(path), "tm_common")
    return owner


# -----------------------------------------------------------------------------
# Verilator coverage files
# -----------------------------------------------------------------------------
def parse_dat(path):
    """Points of a coverage.dat as (fields, count)."""
    points = []
    with open(path, errors="replace") as handle:
        first = handle.readline()
        if not first.startswith("# SystemC::Coverage"):
            raise ValueError("%s: not a Verilator coverage file" % path)
        for number, line in enumerate(handle, 2):
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                raise ValueError("%s:%d: unparsed line" % (path, number))
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def span_lines(span, first):
    """Source lines of a point's span such as 6,9-13,16."""
    if not span:
        return [first]
    lines = []
    for part in span.split(","):
        low, _, high = part.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


def collect(dats):
    """Line and branch points of every run per source file, the same point of
    every hierarchy and build summed into one."""
    blocks = {}
    branches = {}
    for path in dats:
        for fields, count in parse_dat(path):
            kind = fields.get("t")
            if kind not in ("line", "branch"):
                continue
            source = os.path.relpath(fields["f"], ROOT)
            key = (source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""), fields.get("S", ""))
            table = blocks if kind == "line" else branches
            table[key] = table.get(key, 0) + count
    # a branch point's span holds the statements of its body, and a line ran
    # when any point through it ran
    files = {}
    for table in (blocks, branches):
        for (source, line, column, comment, span), count in table.items():
            lines = files.setdefault(source, {"lines": {}, "branches": []})["lines"]
            for lineno in span_lines(span, line):
                lines[lineno] = max(lines.get(lineno, 0), count)
    for (source, line, column, comment, span), count in sorted(branches.items()):
        files[source]["branches"].append((line, comment, count))
    return files


# -----------------------------------------------------------------------------
# Exclusions: <file> "<source text>" <line|branch|all> <reason>, or
# <file> * all <reason> for a whole file
# -----------------------------------------------------------------------------
def load_exclusions(path, problems):
    entries = []
    for number, line in enumerate(open(path), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        whole = re.match(r'^(\S+)\s+\*\s+all\s+(\S.*)$', line)
        if whole:
            if not os.path.exists(whole.group(1)):
                problems.append("%s:%d: no file %s" % (path, number, whole.group(1)))
            else:
                entries.append((os.path.normpath(whole.group(1)), 0, "file", whole.group(2)))
            continue
        match = re.match(r'^(\S+)\s+"([^"]*)"\s+(line|branch|all)\s+(\S.*)$', line)
        if not match:
            problems.append("%s:%d: unparsed exclusion" % (path, number))
            continue
        source, text, kind, reason = match.groups()
        if not os.path.exists(source):
            problems.append("%s:%d: no file %s" % (path, number, source))
            continue
        hits = [n for n, src in enumerate(open(source), 1) if text in src]
        if len(hits) != 1:
            problems.append("%s:%d: %r matches %d lines of %s, not one" % (path, number, text, len(hits), source))
            continue
        entries.append((os.path.normpath(source), hits[0], kind, reason))
    return entries


# -----------------------------------------------------------------------------
# Test plan: the cover-point table of doc/testplan.rst
# -----------------------------------------------------------------------------
def load_testplan(path):
    rows = []
    for line in open(path):
        match = re.match(r"^``(c_\w+)``\s+.*?\s+``(\w+)``\s+``(\w+)\.(\w+)``\s*$", line.rstrip())
        if match:
            rows.append(match.groups())
        elif line.startswith("``c_"):
            raise ValueError("%s: unparsed cover-point row %r" % (path, line.strip()))
    return rows


def cover_counts(dat_path):
    counts = {}
    for fields, count in parse_dat(dat_path):
        if fields.get("t") == "user":
            name = fields.get("h", "").split(".")[-1]
            counts[name] = counts.get(name, 0) + count
    return counts


def test_outcome(results, test):
    if not os.path.exists(results):
        return "no results"
    for case in ET.parse(results).getroot().iter("testcase"):
        if case.get("name") == test:
            if case.find("failure") is not None or case.find("error") is not None:
                return "failed"
            if case.find("skipped") is not None:
                return "skipped"
            return "passed"
    return "not run"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True, help="folder of the suites' run folders")
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--testplan", required=True)
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("suites", nargs="+")
    args = parser.parse_args()

    problems = []
    out = []

    # merge the suites
    dats = []
    for suite in args.suites:
        path = os.path.join(args.runs, suite, "coverage.dat")
        if not os.path.exists(path) or os.path.getsize(path) == 0:
            problems.append("suite %s wrote no coverage data" % suite)
        else:
            dats.append(path)
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    if not dats:
        problems.append("no coverage data at all")
    else:
        # the merged file serves verilator_coverage --annotate
        proc = subprocess.run(["verilator_coverage", "--write", merged] + dats,
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if proc.returncode != 0 or not os.path.exists(merged):
            problems.append("verilator_coverage failed: " + proc.stdout.strip()[-500:])

    try:
        files = collect(dats)
    except ValueError as error:
        problems.append(str(error))
        files = {}
    owner = unit_map()
    exclusions = load_exclusions(args.exclusions, problems)

    # RTL files only, every one of them known to a unit
    rtl = {}
    for path, data in files.items():
        if not path.startswith("rtl/"):
            continue
        if path not in owner:
            problems.append("%s is in no rtl/<unit>.f build" % path)
            continue
        rtl[path] = data
    excluded_files = set(source for source, lineno, kind, reason in exclusions if kind == "file")
    structural = []
    for path in sorted(owner):
        if path in rtl or path in excluded_files or not path.endswith(".v"):
            continue
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", open(path).read(), flags=re.S)
        if re.search(r"\balways\b|\?", text):
            problems.append("%s has procedural or conditional code but no coverage data" % path)
        else:
            structural.append(path)
    for path in excluded_files:
        rtl.pop(path, None)

    # exclusions
    excluded_lines = set()
    excluded_branches = set()
    for source, lineno, kind, reason in exclusions:
        if kind in ("line", "all"):
            excluded_lines.add((source, lineno))
        if kind in ("branch", "all"):
            excluded_branches.add((source, lineno))

    # figures per unit
    units = {}
    missed = {}
    used = set()
    for path in sorted(rtl):
        data = rtl[path]
        unit = units.setdefault(owner[path], [0, 0, 0, 0])
        for lineno, count in sorted(data["lines"].items()):
            if (path, lineno) in excluded_lines:
                used.add((path, lineno))
                continue
            unit[1] += 1
            if count:
                unit[0] += 1
            else:
                missed.setdefault(owner[path], []).append("%s:%d line" % (path, lineno))
        for lineno, name, count in data["branches"]:
            if (path, lineno) in excluded_branches:
                used.add((path, lineno))
                continue
            unit[3] += 1
            if count:
                unit[2] += 1
            else:
                missed.setdefault(owner[path], []).append("%s:%d branch %s" % (path, lineno, name))
    for source, lineno, kind, reason in exclusions:
        if kind != "file" and (source, lineno) not in used:
            problems.append("exclusion %s:%d (%s) matches no coverage point" % (source, lineno, kind))

    out.append("Line and branch coverage of the RTL, %d suites merged, threshold %.0f %%" %
               (len(dats), args.threshold))
    out.append("")
    out.append("%-16s %8s %8s %8s   %8s %8s %8s" % ("unit", "lines", "hit", "%", "branches", "hit", "%"))
    total = [0, 0, 0, 0]
    for name in sorted(units):
        hit_l, all_l, hit_b, all_b = units[name]
        total = [a + b for a, b in zip(total, units[name])]
        out.append("%-16s %8d %8d %8.1f   %8d %8d %8.1f" %
                   (name, all_l, hit_l, percent(hit_l, all_l), all_b, hit_b, percent(hit_b, all_b)))
        for label, hit, count in (("lines", hit_l, all_l), ("branches", hit_b, all_b)):
            if percent(hit, count) < args.threshold:
                problems.append("%s: %s %.1f %% below %.0f %%" % (name, label, percent(hit, count), args.threshold))
    out.append("%-16s %8d %8d %8.1f   %8d %8d %8.1f" %
               ("total", total[1], total[0], percent(total[0], total[1]), total[3], total[2],
                percent(total[2], total[3])))
    for label, hit, count in (("lines", total[0], total[1]), ("branches", total[2], total[3])):
        if percent(hit, count) < args.threshold:
            problems.append("total: %s %.1f %% below %.0f %%" % (label, percent(hit, count), args.threshold))

    out.append("")
    out.append("Files without line or branch points (instances and assignments only):")
    out.extend("  " + path for path in structural)

    out.append("")
    out.append("Exclusions (%s): %d" % (args.exclusions, len(exclusions)))
    for source, lineno, kind, reason in exclusions:
        if kind == "file":
            out.append("  %s: %s" % (source, reason))
        else:
            out.append("  %s:%d %s: %s" % (source, lineno, kind, reason))

    # cover points
    out.append("")
    out.append("Cover points of %s" % args.testplan)
    try:
        plan = load_testplan(args.testplan)
    except ValueError as error:
        problems.append(str(error))
        plan = []
    if not plan:
        problems.append("%s: no cover point rows" % args.testplan)
    declared = set()
    for path in glob.glob("dv/checkers/tm_cover_*.sv"):
        declared.update(re.findall(r"^\s*(c_\w+)\s*:", open(path).read(), flags=re.M))
    for point in sorted(declared - set(row[0] for row in plan)):
        problems.append("%s is declared in dv/checkers but not in %s" % (point, args.testplan))
    counts_by_suite = {}
    for point, where, suite, test in plan:
        if suite not in counts_by_suite:
            path = os.path.join(args.runs, suite, "coverage.dat")
            counts_by_suite[suite] = cover_counts(path) if os.path.exists(path) else None
        counts = counts_by_suite[suite]
        outcome = test_outcome(os.path.join(args.runs, suite, "results.xml"), test)
        if counts is None:
            hits = None
            problems.append("%s: suite %s has no coverage data" % (point, suite))
        elif point not in counts:
            hits = None
            problems.append("%s: no such cover point in the run of %s" % (point, suite))
        else:
            hits = counts[point]
            if hits == 0:
                problems.append("%s: not hit in the run of %s" % (point, suite))
        if outcome != "passed":
            problems.append("%s: test %s.%s %s" % (point, suite, test, outcome))
        out.append("  %-34s %-24s %-44s %s" % (point, where, suite + "." + test,
                                               "missing" if hits is None else "%d hits" % hits))

    out.append("")
    out.append("Missed lines and branches")
    for name in sorted(missed):
        out.append("  %s: %d" % (name, len(missed[name])))
        out.extend("    " + item for item in missed[name])

    out.append("")
    if problems:
        out.append("FAILED")
        out.extend("  " + p for p in problems)
    else:
        out.append("ok")

    summary = os.path.join(args.out, "summary.txt")
    with open(summary, "w") as handle:
        handle.write("\n".join(out) + "\n")
    cut = out.index("Missed lines and branches")
    print("\n".join(out[:cut] + out[cut:][-len(problems) - 1:] if problems else out[:cut] + ["ok"]))
    print("full summary: %s" % summary)
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
