#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw one-line RTL faults into the mutant table
# =============================================================================
"""Lines are drawn with shuf from a named random source; each line's fault is
the first operator of a fixed list that applies to it. Rows are only added,
never redrawn: a unit already in the table is skipped under --unit, and under
--add it gets further rows on lines that no row holds yet."""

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

# a net declared with its assignment, drawn only under --nets
NET = re.compile(r"^\s*wire\b[^=;]*?\w\s*=(?!=)")


def random_source(seed_name, path):
    # a deterministic byte stream derived from the seed's name
    with open(path, "wb") as handle:
        block = seed_name.encode()
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            handle.write(block)


def section_span(lines, title):
    """First and last line of the ruled section whose heading begins with title,
    or of the line range first-last."""
    if re.fullmatch(r"\d+-\d+", title):
        first, last = title.split("-")
        return int(first), int(last)
    heading = [i for i, text in enumerate(lines) if i > 0 and lines[i - 1].strip().startswith("// ----")
               and re.match(re.escape("// " + title) + r"(\W|$)", text.strip())]
    if len(heading) != 1:
        sys.exit("section %r found %d times" % (title, len(heading)))
    first = heading[0] + 2
    last = len(lines)
    for i in range(first, len(lines)):
        if lines[i].strip().startswith("// ----") and i + 1 < len(lines) and lines[i + 1].strip().startswith("// "):
            last = i
            break
    return first + 1, last


def split_net(code, nets):
    """Declaration part kept as it is and the part an operator may change."""
    match = NET.match(code) if nets else None
    return (code[:match.end()], code[match.end():]) if match else ("", code)


def candidate_lines(files, nets=False):
    rows = []
    for spec in files:
        path, _, title = spec.partition("@")
        with open(path) as handle:
            lines = handle.read().splitlines()
        first, last = section_span(lines, title) if title else (1, len(lines))

        # the n-th line of the same text in the whole file, as the runner finds it
        seen = {}
        for number, text in enumerate(lines, 1):
            key = squash(text)
            seen[key] = seen.get(key, 0) + 1
            if number < first or number > last:
                continue
            code = text.split("//")[0]
            head, body = split_net(code, nets)
            if not code.strip() or (SKIP.match(code) and not head):
                continue
            if not any(regex.search(body) for _, regex, _ in OPERATORS):
                continue
            kind = "control" if CONTROL.search(code) else "data"
            rows.append((path, number, kind, code, seen[key]))
    return rows


def squash(text):
    return " ".join(text.split("//")[0].split())


def held_lines(rows):
    return {(row[3], squash(row[5]), int(row[9] or 1)) for row in rows}


def locate(rows):
    """Current line of each row's old text, or None where it is gone."""
    found = {}
    cache = {}
    for row in rows:
        path = row[3]
        if path not in cache:
            cache[path] = open(path).read().splitlines() if os.path.exists(path) else []
        hits = [i + 1 for i, text in enumerate(cache[path]) if squash(text) == squash(row[5])]
        occurrence = int(row[9] or 1)
        found[row[0]] = hits[occurrence - 1] if len(hits) >= occurrence else None
    return found


def mutate(code, nets=False):
    head, body = split_net(code, nets)
    for name, regex, replacement in OPERATORS:
        match = regex.search(body)
        if match:
            return name, head + body[:match.start()] + replacement + body[match.end():]
    return None, None


def draw(lines, source, counts, held, nets=False):
    listing = "\n".join("%s\t%d\t%s" % (p, n, k) for p, n, k, _, _ in lines) + "\n"
    shuffled = subprocess.run(["shuf", "--random-source=" + source], input=listing,
                              stdout=subprocess.PIPE, text=True, check=True).stdout.splitlines()
    want = dict(counts)
    by_key = {(p, n): (code, occurrence) for p, n, _, code, occurrence in lines}
    picked = []
    for entry in shuffled:
        if not any(want.values()):
            break
        path, number, kind = entry.split("\t")
        if want[kind] == 0:
            continue
        code, occurrence = by_key[(path, int(number))]
        if (path, squash(code), occurrence) in held:
            continue
        operator, new = mutate(code, nets)
        if operator is None:
            continue
        want[kind] -= 1
        picked.append((kind, path, number, code.strip(), new.strip(), occurrence))
    return picked, any(want.values())


def write_rows(path, rows):
    with open(path, "w") as handle:
        handle.write(HEADER)
        for row in rows:
            handle.write("\t".join(row) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed", help="readable name of the random source")
    parser.add_argument("--unit", action="append", default=[],
                        help="unit:suite:control:data:file[,file...] for a unit not yet drawn; "
                        "file@title keeps the lines of the ruled section whose heading begins "
                        "with title, file@first-last those of a line range")
    parser.add_argument("--add", action="append", default=[],
                        help="unit:suite:control:data:file[,file...] adds rows to a unit already drawn")
    parser.add_argument("--nets", action="store_true",
                        help="also draw nets declared with their assignment (wire x = ...)")
    parser.add_argument("--lines", action="store_true",
                        help="rewrite the line column to where each row's old text now stands")
    parser.add_argument("--drop-gone", action="store_true",
                        help="remove the rows whose old text is no longer found")
    args = parser.parse_args()
    if (args.unit or args.add) and not args.seed:
        parser.error("a draw needs --seed")

    existing = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle if line.strip()][1:]

    # bookkeeping of rows already drawn
    if args.lines or args.drop_gone:
        where = locate(existing)
        kept = []
        for row in existing:
            if where[row[0]] is None:
                print("%s: line gone (%s: %s)%s" % (row[0], row[3], row[5],
                                                     ", removed" if args.drop_gone else ""))
                if args.drop_gone:
                    continue
            elif args.lines:
                row[4] = str(where[row[0]])
            kept.append(row)
        existing = kept
        write_rows(args.table, existing)

    done_units = {row[1] for row in existing}
    held = held_lines(existing)
    next_id = 1 + max([int(row[0][1:]) for row in existing] or [0])

    if not (args.unit or args.add):
        return

    source = tempfile.NamedTemporaryFile(delete=False)
    source.close()
    random_source(args.seed, source.name)

    added = []
    specs = [(spec, False) for spec in args.unit] + [(spec, True) for spec in args.add]
    for spec, more in specs:
        unit, suite, n_control, n_data, files = spec.split(":")
        if unit in done_units and not more:
            print("%s: already drawn, skipped" % unit)
            continue
        if more and unit not in done_units:
            print("%s: not drawn yet, use --unit" % unit, file=sys.stderr)
            continue
        lines = candidate_lines(files.split(","), args.nets)
        picked, short = draw(lines, source.name, {"control": int(n_control), "data": int(n_data)}, held,
                             args.nets)
        for kind, path, number, old, new, occurrence in picked:
            added.append(["M%02d" % next_id, unit, kind, path, number, old, new, suite, "*", str(occurrence)])
            held.add((path, squash(old), occurrence))
            next_id += 1
        if short:
            print("%s: not enough candidate lines" % unit, file=sys.stderr)
    os.unlink(source.name)

    write_rows(args.table, existing + added)
    print("added %d rows" % len(added))


if __name__ == "__main__":
    main()
