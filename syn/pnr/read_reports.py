#!/usr/bin/env python3
# =============================================================================
# read_reports.py : layout results from the flow's reports, pass or fail
# =============================================================================
import argparse
import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?(?:e[+-]?\d+)?"
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path.name}")
    return path.read_text().splitlines()


def check_fresh(paths, stamp):
    """Every file must exist and be written after the stamp of this run."""
    start = stamp.stat().st_mtime_ns
    for path in paths:
        if not path.is_file():
            raise ReportError(f"missing {path.name}")
        if path.stat().st_mtime_ns < start:
            raise ReportError(f"{path.name} is older than this run")


def negative(text):
    # a slack printed as -0.00 is still a miss
    return text.startswith("-") or float(text) < 0


# -----------------------------------------------------------------------------
# signoff.rpt
# -----------------------------------------------------------------------------
def read_signoff(path):
    patterns = {
        "slack": re.compile(rf"^slack (WC|BC) (setup|hold) ({NUMBER}|none)$"),
        "gap": re.compile(r"^gap (.+)$"),
        "exception": re.compile(r"^exception (.+)$"),
        "unrouted": re.compile(r"^unrouted (\S+)$"),
        "value": re.compile(rf"^(nets|nets_unrouted|cells|macros|area|core_area|utilization) ({NUMBER})$"),
        "end": re.compile(r"^end$"),
    }
    values = {}
    gaps = []
    exceptions = []
    unrouted = []
    ended = False
    for number, line in enumerate(read(path), 1):
        if ended:
            raise ReportError(f"{path.name}:{number}: text after the end: {line!r}")
        if m := patterns["slack"].match(line):
            values[f"{m[2]}_{m[1]}"] = m[3]
        elif m := patterns["gap"].match(line):
            gaps.append(m[1])
        elif m := patterns["exception"].match(line):
            exceptions.append(m[1])
        elif m := patterns["unrouted"].match(line):
            unrouted.append(m[1])
        elif m := patterns["value"].match(line):
            values[m[1]] = m[2]
        elif patterns["end"].match(line):
            ended = True
        else:
            raise ReportError(f"{path.name}:{number}: unparsed line {line!r}")
    if not ended:
        raise ReportError(f"{path.name}: cut short (no end line)")
    wanted = [f"{kind}_{corner}" for corner in CORNERS for kind in ("setup", "hold")]
    wanted += ["nets", "nets_unrouted", "cells", "macros", "area", "core_area", "utilization"]
    for key in wanted:
        if key not in values:
            raise ReportError(f"{path.name}: no {key}")
        if values[key] == "none":
            raise ReportError(f"{path.name}: no timed path for {key}")
    if int(values["nets_unrouted"]) != len(unrouted):
        raise ReportError(f"{path.name}: unrouted count disagrees with the list")
    return values, gaps, exceptions


# -----------------------------------------------------------------------------
# 5_route_drc.rpt and the router's log
# -----------------------------------------------------------------------------
def read_drc(report, log):
    violation = re.compile(r"^\s*violation type: .+$")
    detail = re.compile(r"^\s*(srcs:.*|bbox = .*|congestion information:.*|comment:.*)$")
    count = 0
    for number, line in enumerate(read(report), 1):
        if violation.match(line):
            count += 1
        elif not line.strip() or detail.match(line):
            continue
        else:
            raise ReportError(f"{report.name}:{number}: unparsed line {line!r}")

    counts = [int(m[1]) for line in read(log)
              if (m := re.search(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.", line))]
    if not counts:
        raise ReportError(f"{log.name}: no violation count from the router")
    if not any("Complete detail routing" in line for line in read(log)):
        raise ReportError(f"{log.name}: detailed routing did not complete")
    if counts[-1] != count:
        raise ReportError(f"{report.name} lists {count} violations, the router counted {counts[-1]}")
    return count


# -----------------------------------------------------------------------------
# 6_finish.rpt
# -----------------------------------------------------------------------------
def read_finish(path):
    sections = {}
    lines = read(path)
    title = None
    for index, line in enumerate(lines):
        if line.startswith("finish ") and index + 1 < len(lines) and lines[index + 1].startswith("-----"):
            title = line[len("finish "):]
            sections[title] = []
        elif title is not None and not line.startswith("=====") and not line.startswith("-----"):
            sections[title].append(line)

    def value(section, pattern):
        if section not in sections:
            raise ReportError(f"{path.name}: no section {section!r}")
        for line in sections[section]:
            if m := re.fullmatch(pattern, line.strip()):
                return m[1]
        raise ReportError(f"{path.name}: section {section!r} not parsed")

    return {
        "worst_setup": value("report_worst_slack", rf"worst slack max ({NUMBER})"),
        "setup_violations": value("setup_violation_count", r"setup violation count (\d+)"),
        "hold_violations": value("hold_violation_count", r"hold violation count (\d+)"),
        "slew_violations": value("max_slew_violation_count", r"max slew violation count (\d+)"),
        "cap_violations": value("max_cap_violation_count", r"max cap violation count (\d+)"),
    }


# -----------------------------------------------------------------------------
# Table of several layouts
# -----------------------------------------------------------------------------
def read_summary(path):
    values = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            key, _, value = line.partition(" ")
            values.setdefault(key, value)
    return values


def summary_state(path, stamp):
    """The result of one summary, or 'not run' or 'stale' when it is missing or older than the stamp."""
    if not path.is_file():
        return "not run", {}
    if stamp is not None and path.stat().st_mtime_ns < stamp.stat().st_mtime_ns:
        return "stale", {}
    values = read_summary(path)
    return values.get("result", "no result"), values


def print_table(base, units, netlist, stamp):
    """Print one row a layout and one a netlist simulation, and return the rows that did not pass."""
    columns = ("unit", "variant", "synthesis", "cells", "area", "utilization", "setup_WC", "hold_WC",
               "setup_BC", "hold_BC", "nets", "nets_unrouted", "drc", "slew", "cap", "equivalence", "result")
    rows = [columns]
    failed = []
    for unit in units:
        result, layout = summary_state(base / unit / "summary.txt", stamp)
        equivalence, _ = summary_state(base / unit / "equiv" / "summary.txt", stamp)
        layout = dict(layout, unit=unit, result=result, equivalence=equivalence,
                      slew=layout.get("slew_violations", "-"), cap=layout.get("cap_violations", "-"))
        rows.append(tuple(layout.get(column, "-") for column in columns))
        if result != "passed" or equivalence != "equivalent":
            failed.append(unit)
    if netlist is not None:
        for test in ("smoke", "reset"):
            result, _ = summary_state(netlist / test / "summary.txt", stamp)
            rows.append((f"netlist {test}",) + ("-",) * (len(columns) - 2) + (result,))
            if result != "passed":
                failed.append(f"netlist {test}")
    widths = [max(len(row[index]) for row in rows) for index in range(len(columns))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    return failed


def table_main(argv):
    parser = argparse.ArgumentParser(prog="read_reports.py --table")
    parser.add_argument("base", type=Path)
    parser.add_argument("units", nargs="*")
    parser.add_argument("--netlist", type=Path, help="folder of the netlist simulations")
    parser.add_argument("--since", type=Path, help="stamp written at the start of the run")
    parser.add_argument("--check", action="store_true", help="fail unless every row passed")
    args = parser.parse_intermixed_args(argv)
    if args.since is not None and not args.since.is_file():
        print(f"no stamp {args.since}")
        return 1
    failed = print_table(args.base, args.units, args.netlist, args.since)
    if not args.check:
        return 0
    total = len(args.units) + (2 if args.netlist is not None else 0)
    if failed:
        print(f"failed: {len(failed)} of {total} ({' '.join(failed)})")
        return 1
    print(f"passed: {total} of {total}")
    return 0


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--table":
        return table_main(sys.argv[2:])

    parser = argparse.ArgumentParser()
    parser.add_argument("--flow", required=True, type=Path)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--variant", default="full")
    parser.add_argument("--flow-status", type=int, default=0)
    parser.add_argument("--since", required=True, type=Path, help="stamp written at the start of the layout")
    parser.add_argument("--synthesis", required=True, type=Path, help="summary of the layout's synthesis")
    parser.add_argument("--summary", required=True, type=Path)
    args = parser.parse_args()

    part = Path("asap7") / args.unit / args.variant
    reports = args.flow / "reports" / part
    logs = args.flow / "logs" / part
    results = args.flow / "results" / part
    summary = {"unit": args.unit, "variant": args.variant}
    failures = []
    gaps = []
    exceptions = []
    try:
        synthesis = read_summary(args.synthesis).get("result", "not run")
        summary["synthesis"] = synthesis
        # a setup miss in synthesis is timed again by the layout, any other failure is final
        if synthesis not in ("met", "violated"):
            raise ReportError(f"synthesis {synthesis}")
        if args.flow_status != 0:
            raise ReportError(f"the flow exited with {args.flow_status}")
        check_fresh([reports / "signoff.rpt", reports / "5_route_drc.rpt", reports / "6_finish.rpt",
                     logs / "5_2_route.log", results / "6_final.v", results / "6_final.spef"], args.since)
        # slacks without extraction would rest on estimated parasitics
        if (results / "6_final.spef").stat().st_size == 0:
            raise ReportError("6_final.spef is empty")
        signoff, gaps, exceptions = read_signoff(reports / "signoff.rpt")
        summary.update(signoff)
        summary["drc"] = str(read_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log"))
        summary.update(read_finish(reports / "6_finish.rpt"))
    except ReportError as error:
        failures.append(str(error))

    if not failures:
        worst = min(float(summary[f"setup_{corner}"]) for corner in CORNERS)
        if abs(worst - float(summary["worst_setup"])) > 0.01:
            failures.append(f"corner setup slacks disagree with the worst slack {summary['worst_setup']}")
        for kind in ("setup", "hold"):
            missed = [corner for corner in CORNERS if negative(summary[f"{kind}_{corner}"])]
            for corner in missed:
                failures.append(f"{kind} slack {summary[f'{kind}_{corner}']} ps at {corner}")
            count = int(summary[f"{kind}_violations"])
            if (count > 0) != bool(missed):
                failures.append(f"{count} {kind} violations in the finish report disagree with the corner slacks")
        if int(summary["nets_unrouted"]) > 0:
            failures.append(f"{summary['nets_unrouted']} nets not routed")
        if int(summary["drc"]) > 0:
            failures.append(f"{summary['drc']} router DRC violations")
        if gaps:
            failures.append(f"constraint gaps: {'; '.join(gaps)}")
        if exceptions:
            failures.append(f"timing exceptions: {'; '.join(exceptions)}")

    summary["result"] = "failed" if failures else "passed"
    with open(args.summary, "w") as out:
        for key, value in summary.items():
            out.write(f"{key} {value}\n")
        for failure in failures:
            out.write(f"reason {failure}\n")

    figures = " ".join(f"{key}={summary[key]}" for key in
                       ("cells", "utilization", "setup_WC", "hold_WC", "setup_BC", "hold_BC", "nets_unrouted", "drc")
                       if key in summary)
    print(f"pnr {args.unit} ({args.variant}): {summary['result']} {figures}")
    for failure in failures:
        print(f"  {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
