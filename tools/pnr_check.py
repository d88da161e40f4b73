#!/usr/bin/env python3
"""Check a finished layout: no router DRC or antenna fault, no negative slack at either corner."""

import json
import sys
from pathlib import Path

logs, reports = Path(sys.argv[1]), Path(sys.argv[2])

# Gather the metrics of every stage
metrics = {}
for path in sorted(logs.glob("*.json")):
    metrics.update(json.loads(path.read_text()))

# Each check is a metric and the least value it may take
checks = {
    "globalroute__design__violations": 0,
    "detailedroute__route__drc_errors": 0,
    "detailedroute__antenna__violating__nets": 0,
    "finish__timing__setup__ws": 0.0,
    "finish__timing__hold__ws": 0.0,
}
failures = []
for key, bound in checks.items():
    value = metrics.get(key)
    print(f"pnr: {key} = {value}")
    if value is None:
        failures.append(f"{key} is missing")
    elif (value != 0) if isinstance(bound, int) else (value < bound):
        failures.append(f"{key} is {value}")

# The final timing must cover both corners
report = (reports / "6_finish.rpt").read_text() if (reports / "6_finish.rpt").exists() else ""
for corner in ("WC", "BC"):
    if f"Corner: {corner}" not in report:
        failures.append(f"corner {corner} is not in the final timing report")

for failure in failures:
    print(f"pnr: FAIL {failure}")
sys.exit(1 if failures else 0)
