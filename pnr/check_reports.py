#!/usr/bin/env python3
# usage: pnr/check_reports.py WORK_HOME UNIT
import json
import re
import sys
from pathlib import Path

SUMMARY_SECTIONS = ("report_tns", "report_wns", "report_worst_slack")
SUMMARY_LINE = re.compile(r"(tns|wns|worst slack) (max|min) (-?\d+(\.\d+)?(e[-+]?\d+)?)")
METRICS = {
    "5_1_grt.json": ("globalroute__route__net",),
    "5_2_route.json": (
        "detailedroute__route__net",
        "detailedroute__route__drc_errors",
        "detailedroute__antenna__violating__nets",
    ),
    "6_report.json": (
        "finish__design__instance__count__stdcell",
        "finish__design__instance__count__macros",
        "finish__design__instance__area",
        "finish__design__die__area",
        "finish__timing__setup__ws",
        "finish__timing__hold__ws",
        "finish__timing__setup__tns",
        "finish__timing__hold__tns",
    ),
}


class ReportError(Exception):
    pass


def read_metrics(log_dir):
    values = {}
    for name, keys in METRICS.items():
        path = log_dir / name
        if not path.is_file():
            raise ReportError(f"missing report {path}")
        data = json.loads(path.read_text())
        for key in keys:
            if key not in data:
                raise ReportError(f"{path}: missing {key}")
            values[key] = float(data[key])
    return values


# The summary sections of the final report hold one value line each. Every line of them must
# parse, and the path reports between them are skipped.
def read_summary(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    lines = path.read_text().splitlines()
    found = {}
    index = 0
    while index < len(lines):
        match = re.fullmatch(r"finish (\S+)( .*)?", lines[index])
        index += 1
        if not match or match.group(1) not in SUMMARY_SECTIONS:
            continue
        section = match.group(1)
        if index >= len(lines) or not lines[index].startswith("---"):
            raise ReportError(f"{path}: no ruler after {section}")
        index += 1
        while index < len(lines) and lines[index].strip():
            value = SUMMARY_LINE.fullmatch(lines[index].strip())
            if not value:
                raise ReportError(f"{path}: unparsed line in {section}: {lines[index]!r}")
            found[f"{value.group(1)} {value.group(2)}"] = float(value.group(3))
            index += 1
    for section in SUMMARY_SECTIONS:
        if not any(line == f"finish {section}" for line in lines):
            raise ReportError(f"{path}: missing section {section}")
    return found


def read_drc(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


# The repair after global route can insert buffers, each with a net of its own, after the global
# route count was taken. Every such net must reach the detailed router as well.
def buffers_after_global_route(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    added = 0
    for line in path.read_text().splitlines():
        if "RSZ-0038" in line:
            match = re.search(r"Inserted (\d+) buffers in (\d+) nets", line)
            if not match:
                raise ReportError(f"{path}: unparsed line {line!r}")
            added += int(match.group(1))
    return added


def check(work_home, unit):
    base = Path("asap7") / unit / "base"
    results = work_home / "results" / base
    if not (results / "6_final.odb").is_file():
        raise ReportError(f"unfinished run: no {results / '6_final.odb'}")
    metrics = read_metrics(work_home / "logs" / base)
    summary = read_summary(work_home / "reports" / base / "6_finish.rpt")
    drc = read_drc(work_home / "reports" / base / "5_route_drc.rpt")

    failures = []
    added = buffers_after_global_route(work_home / "logs" / base / "5_1_grt.log")
    if metrics["detailedroute__route__net"] != metrics["globalroute__route__net"] + added:
        failures.append("nets left unrouted")
    if metrics["detailedroute__route__drc_errors"] != 0 or drc != 0:
        failures.append(f"{drc} router DRC violations")
    if metrics["finish__timing__setup__ws"] < 0:
        failures.append("negative setup slack")
    if metrics["finish__timing__hold__ws"] < 0:
        failures.append("negative hold slack")
    if summary.get("worst slack max", 0.0) < 0:
        failures.append("negative worst slack in the final report")

    print(
        f"{unit}: {metrics['finish__design__instance__count__stdcell']:.0f} cells, "
        f"{metrics['finish__design__instance__count__macros']:.0f} macros, "
        f"die {metrics['finish__design__die__area']:.1f} um2, "
        f"setup {metrics['finish__timing__setup__ws']:.1f} ps "
        f"(tns {metrics['finish__timing__setup__tns']:.1f}), "
        f"hold {metrics['finish__timing__hold__ws']:.1f} ps "
        f"(tns {metrics['finish__timing__hold__tns']:.1f}), "
        f"{metrics['detailedroute__route__net']:.0f} nets routed, {drc} DRC violations, "
        f"{metrics['detailedroute__antenna__violating__nets']:.0f} antenna nets"
    )
    return failures


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check_reports.py WORK_HOME UNIT")
    unit = sys.argv[2]
    try:
        failures = check(Path(sys.argv[1]), unit)
    except (ReportError, ValueError) as error:
        print(f"FAIL  pnr-{unit} ({error})")
        sys.exit(1)
    if failures:
        print(f"FAIL  pnr-{unit} ({', '.join(failures)})")
        sys.exit(1)
    print(f"PASS  pnr-{unit}")


if __name__ == "__main__":
    main()
