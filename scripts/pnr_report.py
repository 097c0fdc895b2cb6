#!/usr/bin/env python3

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(r"^corner (\S+) (setup|hold|recovery|removal) (-?\d+\.\d+)$")
ASYNC_LINE = re.compile(r"^async pins (\d+)$")
UNROUTED_LINE = re.compile(r"^unrouted nets (\d+)$")
AREA_LINE = re.compile(r"^Design area (\d+(?:\.\d+)?) um\^2 (\d+(?:\.\d+)?)% utilization\.$")
VIOLATIONS_LINE = re.compile(r"Number of violations = (\d+)\.?$")
ELAPSED_LINE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text().splitlines()


def corner_figures(reports):
    figures = {}
    async_pins = None
    unrouted = None
    for line in read(reports / "6_corners.rpt"):
        if not line.strip():
            continue
        if match := CORNER_LINE.match(line):
            figures[(match[1], match[2])] = float(match[3])
        elif match := ASYNC_LINE.match(line):
            async_pins = int(match[1])
        elif match := UNROUTED_LINE.match(line):
            unrouted = int(match[1])
        else:
            raise ReportError(f"6_corners.rpt: cannot parse '{line}'")
    if async_pins is None or unrouted is None:
        raise ReportError("6_corners.rpt: async pin or unrouted net count missing")
    checks = ["setup", "hold"] + (["recovery", "removal"] if async_pins else [])
    for corner in CORNERS:
        for check in checks:
            if (corner, check) not in figures:
                raise ReportError(f"6_corners.rpt: no {check} slack at {corner}")
    return figures, async_pins, unrouted


def drc_count(reports, logs):
    markers = sum(1 for line in read(reports / "5_route_drc.rpt")
                  if line.startswith("violation type:"))
    counts = [int(m[1]) for line in read(logs / "5_2_route.log")
              if (m := VIOLATIONS_LINE.search(line))]
    if not counts:
        raise ReportError("5_2_route.log: no violation count")
    if counts[-1] != markers:
        raise ReportError(f"router reports {counts[-1]} violations, DRC file lists {markers}")
    return markers


def design_area(logs):
    found = [m for line in read(logs / "6_report.log") if (m := AREA_LINE.match(line.strip()))]
    if not found:
        raise ReportError("6_report.log: no design area line")
    return float(found[-1][1]), float(found[-1][2])


def run_time(logs):
    seconds = 0.0
    for log in sorted(logs.glob("*.log")):
        for line in log.read_text().splitlines():
            if match := ELAPSED_LINE.match(line):
                seconds += int(match[1] or 0) * 3600 + int(match[2]) * 60 + float(match[3])
    if seconds == 0.0:
        raise ReportError("no elapsed time in the logs")
    return seconds


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py WORK_HOME FLOW_VARIANT")
    work, variant = Path(sys.argv[1]), sys.argv[2]
    reports = work / "reports/asap7/ant_top" / variant
    logs = work / "logs/asap7/ant_top" / variant
    try:
        figures, async_pins, unrouted = corner_figures(reports)
        drc = drc_count(reports, logs)
        area, utilization = design_area(logs)
        seconds = run_time(logs)
    except ReportError as error:
        print(f"{variant}: FAIL, {error}")
        sys.exit(1)

    print(f"{variant}")
    print(f"  {'corner':<8}{'setup':>10}{'hold':>10}{'recovery':>10}{'removal':>10}  (ps)")
    for corner in CORNERS:
        row = [figures.get((corner, check)) for check in ("setup", "hold", "recovery", "removal")]
        print(f"  {corner:<8}" + "".join(f"{v:>10.1f}" if v is not None else f"{'-':>10}"
                                         for v in row))
    print(f"  asynchronous reset pins {async_pins}")
    print(f"  router DRC violations {drc}, unrouted nets {unrouted}")
    print(f"  design area {area:.0f} um^2, utilization {utilization:.0f}%")
    print(f"  run time {seconds / 60:.0f} min")

    failures = [f"{check} slack {value:.1f} ps at {corner}"
                for (corner, check), value in sorted(figures.items()) if value < 0]
    if drc:
        failures.append(f"{drc} DRC violations")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    print(f"{variant}: " + ("FAIL, " + ", ".join(failures) if failures else "PASS"))
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
