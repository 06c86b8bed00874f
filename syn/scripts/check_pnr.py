#!/usr/bin/env python3
"""Sign-off check of one OpenROAD flow run: routing, router DRC and slack per corner."""

import argparse
import json
import re
import sys
from pathlib import Path

CLOCK_PERIOD_PS = 2500.0
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
STEP_LOGS = ("1_2_yosys", "2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route", "6_report")


class Missing(Exception):
    pass


def only_dir(path):
    """The one design folder under logs/asap7 or reports/asap7."""
    dirs = [d for d in path.glob("asap7/*/base") if d.is_dir()]
    if len(dirs) != 1:
        raise Missing(f"expected one design folder under {path}, found {len(dirs)}")
    return dirs[0]


def read(path):
    if not path.is_file():
        raise Missing(f"{path} not found")
    return path.read_text(errors="replace")


def corner_figures(report_dir):
    text = read(report_dir / "6_corners.rpt")
    figures = {}

    match = re.search(r"^clock_period (\S+)$", text, re.M)
    if not match:
        raise Missing("6_corners.rpt has no clock_period line")
    figures["clock_period"] = float(match.group(1))

    match = re.search(r"^routed (\d)$", text, re.M)
    if not match:
        raise Missing("6_corners.rpt has no routed line")
    figures["routed"] = match.group(1) == "1"

    for corner in CORNERS:
        for check in CHECKS:
            match = re.search(rf"^{corner} {check} worst (\S+) tns (\S+)$", text, re.M)
            if not match:
                raise Missing(f"6_corners.rpt has no {corner} {check} line")
            figures[(corner, check)] = (float(match.group(1)), float(match.group(2)))
    return figures


def route_violations(log_dir, report_dir):
    """Violations after the last detailed-route iteration, from the log, and the DRC report's count."""
    text = read(log_dir / "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)", text)
    if not counts:
        raise Missing("5_2_route.log has no violation count")
    if "Complete detail routing" not in text:
        raise Missing("5_2_route.log does not show detailed routing complete")
    log_count = int(counts[-1])

    drc_report = report_dir / "5_route_drc.rpt"
    report_count = 0
    if drc_report.is_file():
        report_count = len(re.findall(r"^\s*violation type", drc_report.read_text(errors="replace"), re.M))
    return max(log_count, report_count)


def design_size(log_dir):
    metrics = json.loads(read(log_dir / "6_report.json"))
    cells = metrics.get("finish__design__instance__count__stdcell")
    area = metrics.get("finish__design__instance__area__stdcell")
    macros = metrics.get("finish__design__instance__count__macros", 0)
    if cells is None or area is None:
        raise Missing("6_report.json has no standard-cell count or area")
    return int(cells), float(area), int(macros)


def run_time_and_memory(log_dir):
    """Summed elapsed time in seconds and the largest peak memory in MB over the step logs."""
    total = 0.0
    peak = 0.0
    for log in sorted(log_dir.glob("*.log")):
        for minutes, peak_kb in re.findall(
            r"Elapsed time: (\S+)\[h:\]min:sec\..*?Peak memory: (\d+)KB", log.read_text(errors="replace")
        ):
            seconds = 0.0
            for part in minutes.split(":"):
                seconds = seconds * 60 + float(part)
            total += seconds
            peak = max(peak, int(peak_kb) / 1024)
    if total == 0.0:
        raise Missing(f"no elapsed time found in {log_dir}")
    return total, peak


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work_home", type=Path, help="WORK_HOME of the run")
    args = parser.parse_args()

    failures = []
    try:
        log_dir = only_dir(args.work_home / "logs")
        report_dir = only_dir(args.work_home / "reports")
        figures = corner_figures(report_dir)
        violations = route_violations(log_dir, report_dir)
        cells, area, macros = design_size(log_dir)
        seconds, peak_mb = run_time_and_memory(log_dir)
    except (Missing, ValueError, json.JSONDecodeError) as error:
        print(f"check_pnr: FAIL {args.work_home.name}: {error}")
        return 1

    if abs(figures["clock_period"] - CLOCK_PERIOD_PS) > 0.5:
        failures.append(f"clock period {figures['clock_period']} ps, not {CLOCK_PERIOD_PS}")
    if not figures["routed"]:
        failures.append("unrouted nets")
    if violations:
        failures.append(f"{violations} router DRC violations")
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = figures[(corner, check)]
            if worst < 0.0:
                failures.append(f"{corner} {check} slack {worst} ps, TNS {total} ps")

    print(f"check_pnr: {args.work_home.name}")
    print(f"  cells {cells}, macros {macros}, area {area:.1f} um2")
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = figures[(corner, check)]
            print(f"  {corner} {check}: worst slack {worst:.1f} ps, TNS {total:.1f} ps")
    print(f"  router DRC violations {violations}")
    print(f"  run time {seconds / 60:.1f} min, peak memory {peak_mb:.0f} MB")

    for failure in failures:
        print(f"check_pnr: FAIL {failure}")
    if failures:
        return 1
    print("check_pnr: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
