#!/usr/bin/env python3
"""Judge the formal group results against the list of known failures."""
import pathlib
import sys

known = {}
for line in pathlib.Path("formal/known_failures.txt").read_text().splitlines():
    if line.strip() and not line.startswith("#"):
        name, reason = line.split(None, 1)
        known[name] = reason

passed = failed = 0
for path in sys.argv[1:]:
    fields = pathlib.Path(path).read_text().split()
    group, status = fields[0], fields[1]
    if group in known and status != "PASS":
        print(f"known failure: {group}: {status}: {known[group]}")
    elif group in known:
        print(f"known failure now passes: {group}")
        failed += 1
    elif status == "PASS":
        passed += 1
    else:
        print(f"failed: {group}: {status}")
        failed += 1
print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed else 0)
