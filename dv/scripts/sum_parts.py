#!/usr/bin/env python3
# usage: sum_parts.py upsets|timestamps LOG...
import re
import sys

kind = sys.argv[1]
logs = sys.argv[2:]
totals_tag = {"upsets": "upset totals:", "timestamps": "timestamp totals:"}[kind]
failures = []
parts = []

for log in logs:
    try:
        text = open(log).read()
    except OSError:
        failures.append(f"{log}: no log")
        continue
    lines = text.splitlines()
    passes = sum(1 for line in lines if line.startswith("PASS"))
    errors = [line for line in lines
              if re.match(r"(FAIL|%Error|%Fatal)", line) or "ssertion failed" in line]
    if passes != 1 or errors:
        failures.append(f"{log}: " + (errors[0] if errors else "no PASS line"))
    found = [line.split(totals_tag, 1)[1].split() for line in lines if totals_tag in line]
    if not found:
        failures.append(f"{log}: no totals, the part did not run to its end")
        continue
    words = found[-1]
    parts.append(words)
    print(f"{log}: {' '.join(words)}")

if kind == "upsets":
    keys = ["drawn", "used", "corrected", "uncorrectable", "missed", "overwritten", "never_read",
            "escaped", "by_time", "redrawn", "unwritten_reads"]
    sums = dict.fromkeys(keys, 0)
    for words in parts:
        fields = dict(zip(words[0::2], words[1::2]))
        for key in keys:
            sums[key] += int(fields[key])
    handled = sums["corrected"] + sums["uncorrectable"]
    used_share = 100.0 * handled / sums["used"] if sums["used"] else 0.0
    drawn_share = 100.0 * (handled + sums["overwritten"]) / sums["drawn"] if sums["drawn"] else 0.0
    print(f"{len(parts)} parts")
    for key in keys:
        print(f"  {key:<26} {sums[key]:8d}")
    print(f"  {'used, handled in bound':<26} {used_share:8.2f} %")
    print(f"  {'drawn, handled':<26} {drawn_share:8.2f} %")
    if drawn_share < 99.0:
        failures.append(f"{drawn_share:.2f} % of drawn upsets handled, below 99 %")
    for key in ("escaped", "by_time", "unwritten_reads"):
        if sums[key] != 0:
            failures.append(f"{sums[key]} {key}")
else:
    counts = {}
    for words in parts:
        fields = iter(words)
        for key in fields:
            if key.startswith(("egress", "ingress")):
                n, low, high = int(next(fields)), float(next(fields)), float(next(fields))
                if n:
                    old = counts.get(key, (0, low, high))
                    counts[key] = (old[0] + n, min(old[1], low), max(old[2], high))
            else:
                counts[key] = counts.get(key, 0) + int(next(fields))
    print(f"{len(parts)} parts, {counts.get('frames', 0)} frames under {counts.get('phases', 0)} "
          f"phase settings, {counts.get('records', 0)} egress records")
    for key in ("egress_10g", "egress_1g", "ingress_10g", "ingress_1g"):
        n, low, high = counts.get(key, (0, 0.0, 0.0))
        print(f"  {key:<12} {n:6d} timestamps, {low:+.2f} to {high:+.2f} ns")
        if n == 0:
            failures.append(f"no {key} timestamp")
    for key in ("misses", "unmatched"):
        if counts.get(key, 0):
            failures.append(f"{counts[key]} {key}")

if len(parts) != len(logs):
    failures.append(f"{len(logs) - len(parts)} of {len(logs)} parts without totals")
for failure in failures:
    print(f"FAIL  {failure}")
if not failures:
    print(f"PASS  {kind}, {len(parts)} parts")
sys.exit(1 if failures else 0)
