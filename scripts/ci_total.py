#!/usr/bin/env python3
"""Closing line of make ci: the tests of every step that counts them."""
import pathlib
import sys

passed = failed = 0
for name in sys.argv[1:]:
    path = pathlib.Path(name)
    fields = path.read_text().split() if path.exists() else []
    if len(fields) < 2:
        print(f"{name}: no test counts, so its step did not finish")
        failed += 1
        continue
    passed += int(fields[0])
    failed += int(fields[1])
print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed else 0)
