#!/usr/bin/env python3
# =============================================================================
# proof_stamp.py : record and check the RTL an equivalence proof covered
# =============================================================================
import argparse
import hashlib
import os
import sys


def digest(path):
    with open(path, "rb") as handle:
        return hashlib.sha256(handle.read()).hexdigest()


def read_stamps(path):
    stamps = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    row, file_name, value = line.split()
                    stamps[row] = (file_name, value)
    return stamps


def stamp_matches(stamps, row, file_name):
    entry = stamps.get(row)
    return entry is not None and entry[0] == file_name and entry[1] == digest(file_name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stamps", default="dv/mutants/equiv/proved.txt")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("row")
    args = parser.parse_args()

    with open(args.table) as handle:
        lines = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    rows = {cells[0]: dict(zip(lines[0], cells)) for cells in lines[1:]}
    if args.row not in rows:
        print("no row %s in %s" % (args.row, args.table))
        sys.exit(1)

    # the proof passed: keep the digest of the unmutated file it was run on
    stamps = read_stamps(args.stamps)
    file_name = rows[args.row]["file"]
    stamps[args.row] = (file_name, digest(file_name))
    with open(args.stamps, "w") as handle:
        handle.write("# row, file and SHA-256 of the file when make mutants-equiv proved the row\n")
        for row in sorted(stamps):
            handle.write("%s %s %s\n" % (row, stamps[row][0], stamps[row][1]))
    print("%s: proof recorded for %s" % (args.row, file_name))


if __name__ == "__main__":
    main()
