#!/usr/bin/env python3
# =============================================================================
# summary.py : total of all suites run by make test
# =============================================================================
import sys

path, expected = sys.argv[1], int(sys.argv[2])
rows = []
try:
    with open(path) as handle:
        rows = [line.split() for line in handle if line.strip()]
except FileNotFoundError:
    pass
passed = sum(int(r[1]) for r in rows)
failed = sum(int(r[2]) for r in rows)
known = sum(int(r[3]) for r in rows)
missing = expected - len(rows)
if missing > 0:
    print("%d suite(s) produced no result" % missing)
    failed += missing
print("known issues failing as listed: %d" % known)
print("%d passed, %d failed" % (passed, failed))
sys.exit(0 if failed == 0 and passed > 0 else 1)
