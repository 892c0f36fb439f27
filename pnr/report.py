#!/usr/bin/env python3
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SIGNOFF_KEYS = ("cells", "macros", "signal_nets", "routed_nets", "wiring_faults")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")
VIOLATIONS = re.compile(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.$")
PLATFORM_CHECKED = re.compile(r"^PLATFORM_DRC checked (\S+)$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace").splitlines()


def signoff_figures(path):
    figures = {}
    for line in read(path):
        if not line.startswith("SIGNOFF "):
            continue
        words = line.split()
        if len(words) == 3 and words[1] in SIGNOFF_KEYS and words[2].isdigit():
            figures[words[1]] = int(words[2])
        elif len(words) == 4 and words[1] in ("setup_slack", "hold_slack") and words[2] in CORNERS:
            try:
                figures[(words[1], words[2])] = float(words[3])
            except ValueError:
                raise ReportError(f"{path}: cannot parse '{line}'") from None
        elif len(words) == 4 and words[1] == "path":
            continue
        else:
            raise ReportError(f"{path}: cannot parse '{line}'")
    wanted = list(SIGNOFF_KEYS) + [(kind, corner) for kind in ("setup_slack", "hold_slack") for corner in CORNERS]
    missing = [str(key) for key in wanted if key not in figures]
    if missing:
        raise ReportError(f"{path}: missing section {', '.join(missing)}")
    return figures


def listed_violations(drc_report):
    return sum(1 for line in read(drc_report) if line.startswith("violation type:"))


def router_violations(route_log, drc_report):
    counts = [int(match.group(1)) for match in map(VIOLATIONS.match, read(route_log)) if match]
    if not counts:
        raise ReportError(f"{route_log}: no count of violations from the router")
    listed = listed_violations(drc_report)
    if listed != counts[-1]:
        raise ReportError(f"{drc_report}: {listed} violations listed, the router counted {counts[-1]}")
    return counts[-1]


def platform_violations(log, drc_report):
    checked = [Path(match.group(1)).resolve() for match in map(PLATFORM_CHECKED.match, read(log)) if match]
    if checked != [drc_report.resolve()]:
        raise ReportError(f"{log}: no end of the check of {drc_report} against the platform's views")
    return listed_violations(drc_report)


def run_seconds(log_folder):
    logs = sorted(log_folder.glob("[1-6]_*.log"))
    if not logs:
        raise ReportError(f"missing logs in {log_folder}")
    total = 0.0
    for log in logs:
        times = [ELAPSED.match(line) for line in read(log) if line.startswith("Elapsed time:")]
        if not times or any(match is None for match in times):
            raise ReportError(f"{log}: no elapsed time it can parse")
        for match in times:
            total += int(match.group(1) or 0) * 3600 + int(match.group(2)) * 60 + float(match.group(3))
    return total


def unit_row(build, unit):
    folder = build / unit
    base = Path("asap7") / unit / "base"
    figures = signoff_figures(folder / "signoff.rpt")
    figures["drc"] = router_violations(folder / "logs" / base / "5_2_route.log",
                                       folder / "reports" / base / "5_route_drc.rpt")
    figures["platform_drc"] = platform_violations(folder / "platform_drc.rpt",
                                                  folder / "reports" / base / "6_platform_drc.rpt")
    figures["seconds"] = run_seconds(folder / "logs" / base)
    failures = []
    for corner in CORNERS:
        for kind in ("setup_slack", "hold_slack"):
            if figures[(kind, corner)] < 0:
                failures.append(f"{kind.split('_')[0]} {corner}")
    if figures["routed_nets"] != figures["signal_nets"] or figures["wiring_faults"]:
        failures.append("unrouted nets")
    if figures["drc"]:
        failures.append("router DRC")
    if figures["platform_drc"]:
        failures.append("DRC on the platform's views")
    figures["result"] = "pass" if not failures else "FAIL (" + ", ".join(failures) + ")"
    return figures


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: report.py BUILD_FOLDER UNIT..")
    build = Path(sys.argv[1])
    header = ("unit", "cells", "macros", "setup WC", "hold WC", "setup BC", "hold BC",
              "routed nets", "DRC", "DRC platform", "layout s", "result")
    rows = []
    broken = False
    for unit in sys.argv[2:]:
        try:
            figures = unit_row(build, unit)
        except ReportError as error:
            print(f"report.py: {unit}: {error}", file=sys.stderr)
            rows.append((unit,) + ("?",) * 10 + ("NO REPORT",))
            broken = True
            continue
        rows.append((unit, figures["cells"], figures["macros"],
                     *(f"{figures[(kind, corner)]:.1f}" for corner in CORNERS for kind in ("setup_slack", "hold_slack")),
                     f"{figures['routed_nets']}/{figures['signal_nets']}", figures["drc"], figures["platform_drc"],
                     f"{figures['seconds']:.0f}", figures["result"]))
    widths = [max(len(str(row[index])) for row in rows + [header]) for index in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(value).rjust(width) for value, width in zip(row, widths)).rstrip())
    print("slacks in ps at 1,667 ps, routed nets of those with two pins or more")
    if broken or any(row[-1] != "pass" for row in rows):
        sys.exit(1)


if __name__ == "__main__":
    main()
