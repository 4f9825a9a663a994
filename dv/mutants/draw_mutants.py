#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw one-line RTL faults into the mutant table
# =============================================================================
"""Lines are drawn with shuf from a named random source; each line's fault is
the first operator of a fixed list that applies to it. Rows are only added,
never redrawn: units already in the table are skipped."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

HEADER = "id\tunit\tkind\tfile\tline\told\tnew\tsuite\ttest\toccurrence\n"

# fixed operator list, tried in this order
OPERATORS = [
    ("eq-to-ne", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("ne-to-eq", re.compile(r"!=(?!=)"), "=="),
    ("and-to-or", re.compile(r"&&"), "||"),
    ("or-to-and", re.compile(r"\|\|"), "&&"),
    ("not-drop", re.compile(r"!(?=[A-Za-z_(])"), ""),
    ("inv-drop", re.compile(r"~(?=[A-Za-z_(])"), ""),
    ("gt-to-ge", re.compile(r"(?<=[\w)\]]) > (?=[\w(])"), " >= "),
    ("ge-to-gt", re.compile(r"(?<=[\w)\]]) >= (?=[\w(])"), " > "),
    ("lt-to-le", re.compile(r"(?<=[\w)\]]) < (?=[\w(])"), " <= "),
    ("one-to-zero", re.compile(r"1'b1"), "1'b0"),
    ("zero-to-one", re.compile(r"1'b0"), "1'b1"),
    ("plus-to-minus", re.compile(r"(?<=[\w)\]]) \+ (?=[\w(])"), " - "),
    ("minus-to-plus", re.compile(r"(?<=[\w)\]]) - (?=[\w(])"), " + "),
    ("xor-to-or", re.compile(r"(?<=[\w)\]]) \^ (?=[\w(~])"), " | "),
    ("band-to-bor", re.compile(r"(?<=[\w)\]]) & (?=[\w(~])"), " | "),
    ("bor-to-band", re.compile(r"(?<=[\w)\]]) \| (?=[\w(~])"), " & "),
]

CONTROL = re.compile(r"\b(if|case)\b|\?|_next\s*=\s*[A-Z_]+\s*;|(valid|ready|state|sof|eof|start|done|busy|hold|grant|req)\w*(_reg|_next)?\s*(<=|=)")
SKIP = re.compile(r"^\s*(//|`|module\b|endmodule|input\b|output\b|inout\b|wire\b|reg\b|localparam\b|parameter\b|integer\b|genvar\b|end\b|begin\b|else\s*$|default\s*:|\)|\()")


def random_source(seed_name, path):
    # a deterministic byte stream derived from the seed's name
    with open(path, "wb") as handle:
        block = seed_name.encode()
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            handle.write(block)


def candidate_lines(files):
    rows = []
    for path in files:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//")[0].rstrip("\n")
                if not code.strip() or SKIP.match(code):
                    continue
                if not any(regex.search(code) for _, regex, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((path, number, kind, code))
    return rows


def mutate(code):
    for name, regex, replacement in OPERATORS:
        match = regex.search(code)
        if match:
            return name, code[:match.start()] + replacement + code[match.end():]
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed", required=True, help="readable name of the random source")
    parser.add_argument("--unit", action="append", required=True,
                        help="unit:suite:control:data:file[,file...]")
    args = parser.parse_args()

    existing = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle][1:]
    done_units = {row[1] for row in existing}
    next_id = 1 + max([int(row[0][1:]) for row in existing] or [0])

    source = tempfile.NamedTemporaryFile(delete=False)
    source.close()
    random_source(args.seed, source.name)

    added = []
    for spec in args.unit:
        unit, suite, n_control, n_data, files = spec.split(":")
        if unit in done_units:
            print("%s: already drawn, skipped" % unit)
            continue
        lines = candidate_lines(files.split(","))
        listing = "\n".join("%s\t%d\t%s" % (p, n, k) for p, n, k, _ in lines) + "\n"
        shuffled = subprocess.run(["shuf", "--random-source=" + source.name], input=listing,
                                  stdout=subprocess.PIPE, text=True, check=True).stdout.splitlines()
        want = {"control": int(n_control), "data": int(n_data)}
        by_key = {(p, n): code for p, n, _, code in lines}
        for entry in shuffled:
            path, number, kind = entry.split("\t")
            if want[kind] == 0:
                continue
            code = by_key[(path, int(number))]
            operator, new = mutate(code)
            if operator is None:
                continue
            want[kind] -= 1
            same = [n for p, n, _, c in lines if p == path and " ".join(c.split()) == " ".join(code.split())]
            occurrence = same.index(int(number)) + 1
            added.append(["M%02d" % next_id, unit, kind, path, number, code.strip(), new.strip(), suite, "*",
                          str(occurrence)])
            next_id += 1
            if not any(want.values()):
                break
        if any(want.values()):
            print("%s: not enough candidate lines" % unit, file=sys.stderr)
    os.unlink(source.name)

    write_header = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if write_header:
            handle.write(HEADER)
        for row in added:
            handle.write("\t".join(row) + "\n")
    print("added %d rows" % len(added))


if __name__ == "__main__":
    main()
