#!/usr/bin/env python3
"""Check a finished layout: every net routed, no router DRC or antenna fault, every port timed, no negative slack at either corner."""

import json
import re
import sys
from pathlib import Path

logs, reports, signoff = Path(sys.argv[1]), Path(sys.argv[2]), Path(sys.argv[3])
failures = []


def fail(text):
    print(f"pnr: FAIL {text}", flush=True)
    failures.append(text)


# Gather the metrics of every stage
metrics = {}
for path in sorted(logs.glob("*.json")):
    metrics.update(json.loads(path.read_text()))
if not metrics:
    fail(f"no stage metrics in {logs}")

# Every step must have timed the ports against the clock tree
for path in sorted(logs.glob("*.log")):
    if "LPN-0034" in path.read_text(errors="replace"):
        fail(f"{path.name} timed the ports against a port clock apart from the tree (LPN-0034)")

# Router results, each a count that must be zero
for key in ("globalroute__design__violations",
            "detailedroute__route__drc_errors",
            "detailedroute__antenna__violating__nets"):
    value = metrics.get(key)
    print(f"pnr: {key} = {value}")
    if value is None:
        fail(f"{key} is missing")
    elif value != 0:
        fail(f"{key} is {value}")

# Timing per corner, wiring and cell counts from the final timing run
text = signoff.read_text() if signoff.exists() else ""
if not text:
    fail(f"{signoff} is missing or empty")
if "pnr: parasitics extracted from 6_final" not in text:
    fail("the final timing did not read extracted parasitics")
if "pnr: port clock aligned to the clock tree of each corner" not in text or "LPN-0100" not in text:
    fail("the final timing did not align the port clock to the clock tree")
for corner in ("WC", "BC"):
    for side in ("setup", "hold"):
        found = re.search(rf"^pnr: corner {corner} {side} worst slack (\S+) ps, total negative slack (\S+) ps$",
                          text, re.MULTILINE)
        if not found:
            fail(f"no {side} slack for corner {corner}")
            continue
        worst, total = found.groups()
        print(f"pnr: {corner} {side}: worst slack {worst} ps, total negative slack {total} ps")
        try:
            if float(worst) < 0:
                fail(f"{side} slack at corner {corner} is {worst} ps")
        except ValueError:
            fail(f"{side} slack at corner {corner} reads '{worst}'")

found = re.search(r"^pnr: inputs without a delay (\d+), unconstrained endpoints (\d+)$", text, re.MULTILINE)
if not found:
    fail("no count of ports without a delay")
else:
    print(f"pnr: inputs without a delay {found.group(1)}, unconstrained endpoints {found.group(2)}")
    if found.group(1) != "0" or found.group(2) != "0":
        fail("a port has no delay or an endpoint is not timed")

found = re.search(r"^pnr: wiring faults (\d+)$", text, re.MULTILINE)
if not found:
    fail("no wiring fault count")
else:
    print(f"pnr: wiring faults (opens and dead ends) {found.group(1)}")
    if int(found.group(1)) != 0:
        fail(f"{found.group(1)} wiring faults")

found = re.search(r"^pnr: cells (\d+) .*, macros (\d+)$", text, re.MULTILINE)
if not found:
    fail("no cell and macro counts")
else:
    print(f"pnr: {found.group(1)} standard cells, {found.group(2)} macros")

# Add up the flow's own step times
seconds = 0.0
for path in sorted(logs.glob("*.log")):
    for hours, minutes, secs in re.findall(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+\.\d+)",
                                           path.read_text(errors="replace"), re.MULTILINE):
        seconds += 3600 * int(hours or 0) + 60 * int(minutes) + float(secs)
print(f"pnr: flow steps took {seconds / 60:.0f} minutes in all")

# The flow's last step must have run
if not (logs / "6_report.log").exists():
    fail("the flow's last step left no log (6_report.log)")

print(f"pnr: {'FAILED, ' + str(len(failures)) + ' checks' if failures else 'all checks passed'}")
sys.exit(1 if failures else 0)
