#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("max", "min")
# OpenSTA reports a worst slack of about 1e30 where no path is constrained
UNCONSTRAINED = 1e6


def fail(unit, reason):
    print(f"pnr {unit}: FAILED, {reason}")
    sys.exit(1)


def metrics(unit, path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError) as error:
        fail(unit, f"cannot read {path} ({error})")


def metric(unit, values, key, path):
    if key not in values:
        fail(unit, f"{path} has no {key}")
    return values[key]


def main():
    if len(sys.argv) != 3:
        print("usage: check_reports.py <flow work folder> <unit>")
        sys.exit(1)
    work, unit = Path(sys.argv[1]), sys.argv[2]
    reports = work / "reports" / "asap7" / unit / "base"
    logs = work / "logs" / "asap7" / unit / "base"

    # SLACK AND UNROUTED NETS
    final_path = reports / "6_final_checks.rpt"
    try:
        lines = final_path.read_text().splitlines()
    except OSError as error:
        fail(unit, f"cannot read {final_path} ({error})")
    slack = {}
    unrouted = None
    for line in lines:
        fields = line.split()
        if len(fields) == 5 and fields[0] == "slack" and fields[1] in CORNERS and fields[2] in CHECKS:
            try:
                slack[fields[1], fields[2]] = (float(fields[3]), float(fields[4]))
            except ValueError:
                fail(unit, f"unparsed line in {final_path}: {line}")
        elif len(fields) == 2 and fields[0] == "unrouted" and fields[1].isdigit():
            unrouted = int(fields[1])
        else:
            fail(unit, f"unparsed line in {final_path}: {line}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                fail(unit, f"{final_path} has no {check} slack at {corner}")
    if unrouted is None:
        fail(unit, f"{final_path} has no unrouted count")

    # ROUTER DRC
    route_path = logs / "5_2_route.json"
    drc = metric(unit, metrics(unit, route_path), "detailedroute__route__drc_errors", route_path)

    # SIZE
    final_json = logs / "6_report.json"
    final = metrics(unit, final_json)
    cells = metric(unit, final, "finish__design__instance__count__stdcell", final_json)
    macros = metric(unit, final, "finish__design__instance__count__macros", final_json)
    area = metric(unit, final, "finish__design__instance__area", final_json)
    utilisation = metric(unit, final, "finish__design__instance__utilization", final_json)

    # RUN TIME AND MEMORY
    elapsed = 0
    peak = 0
    step_logs = sorted(logs.glob("[1-6]_*.log"))
    if not step_logs:
        fail(unit, f"no step logs in {logs}")
    for log in step_logs:
        found = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB",
                          log.read_text(errors="replace"))
        if not found:
            fail(unit, f"no elapsed time or peak memory in {log}")
        hours, minutes, seconds, kilobytes = found.groups()
        elapsed += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
        peak = max(peak, int(kilobytes))

    # FIGURES
    print(f"pnr {unit}: {cells} cells and {macros} macros, {area:.0f} um2, utilisation {100 * utilisation:.1f} %, "
          f"DRC {drc}, unrouted {unrouted}, {elapsed / 60:.0f} min, peak {peak / 1048576:.1f} GB")
    for corner in CORNERS:
        for check, name in zip(CHECKS, ("setup", "hold")):
            worst, total = slack[corner, check]
            print(f"pnr {unit}: {corner} {name} worst slack {worst:.1f} ps, TNS {total:.1f} ps")

    # VERDICT
    reasons = []
    if unrouted:
        reasons.append(f"{unrouted} unrouted nets")
    if drc:
        reasons.append(f"{drc} router DRC violations")
    for corner in CORNERS:
        for check, name in zip(CHECKS, ("setup", "hold")):
            worst = slack[corner, check][0]
            if worst < 0:
                reasons.append(f"negative {name} slack at {corner}")
            elif not worst < UNCONSTRAINED:
                reasons.append(f"no constrained {name} path at {corner}")
    if reasons:
        fail(unit, ", ".join(reasons))
    print(f"pnr {unit}: passed")


if __name__ == "__main__":
    main()
