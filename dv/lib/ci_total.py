#!/usr/bin/env python3
# =============================================================================
# ci_total.py : closing line of a CI run
# =============================================================================
import sys

passed = failed = 0
with open(sys.argv[1]) as handle:
    for line in handle:
        parts = line.split()
        if len(parts) == 4:
            passed += int(parts[1])
            failed += int(parts[2])
print("tests: %d passed, %d failed" % (passed, failed))
sys.exit(1 if failed or not passed else 0)
