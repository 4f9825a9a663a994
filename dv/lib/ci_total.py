#!/usr/bin/env python3
# =============================================================================
# ci_total.py : closing line of a CI run
# =============================================================================
import sys

# summary file, then the suites that must each have exactly one line in it
path, suites = sys.argv[1], sys.argv[2:]
passed = failed = 0
seen = {}
with open(path) as handle:
    for line in handle:
        parts = line.split()
        if len(parts) == 4:
            passed += int(parts[1])
            failed += int(parts[2])
            seen[parts[0]] = seen.get(parts[0], 0) + 1
for suite in suites:
    if seen.get(suite, 0) != 1:
        print("suite %s has %d result lines, not one" % (suite, seen.get(suite, 0)))
        failed += 1
print("tests: %d passed, %d failed" % (passed, failed))
sys.exit(1 if failed or not passed else 0)
