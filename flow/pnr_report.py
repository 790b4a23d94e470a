"""Release figures of a finished layout, read from the flow's own reports and logs.

usage: pnr_report.py CONFIG_MK WORK_HOME

Reads logs/<platform>/<design>/base/pnr_report.log (flow/pnr_report.tcl's output: slack per
corner, OpenSTA's check_setup, port delays, routed nets, cell usage), 5_2_route.log and
reports/.../5_route_drc.rpt (router DRC violations) and 6_report.json (the flow's final
metrics). Prints the figures and exits 1 on a negative slack, a check_setup finding, a port
without a delay, an unrouted net, a DRC violation, or a file, line or figure it cannot read.
"""

from __future__ import annotations

import json
import re
import sys
from pathlib import Path

CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def config_value(config: str, name: str) -> str:
    match = re.search(rf"^\s*export\s+{name}\s*[:?]?=\s*(.+?)\s*$", config, re.M)
    if not match:
        raise ReportError(f"{name} not set in the flow settings")
    return match.group(1)


def read(path: Path) -> str:
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def one(pattern: str, text: str, what: str) -> re.Match:
    matches = list(re.finditer(pattern, text, re.M))
    if len(matches) != 1:
        raise ReportError(f"{what}: {len(matches)} matching lines, expected one")
    return matches[0]


def main(argv: list[str]) -> int:
    if len(argv) != 3:
        print(__doc__.strip().splitlines()[2], file=sys.stderr)
        return 1
    failures: list[str] = []
    try:
        report(Path(argv[1]), Path(argv[2]), failures)
    except ReportError as error:
        # What was found before the unreadable part is shown too.
        failures.append(str(error))
    if failures:
        print("pnr-report: FAIL: " + "; ".join(failures))
        return 1
    print(
        "pnr-report: PASS: no negative slack, every port delayed (min and max), drive, load and"
        " clock uncertainty set, check_setup clean, every net"
        " routed, no router DRC violation"
    )
    return 0


def report(config_path: Path, work: Path, failures: list[str]) -> None:
    """Print the figures; append each failed sign-off check to failures."""
    config = read(config_path)
    design = config_value(config, "DESIGN_NAME")
    platform = config_value(config, "PLATFORM")
    corners = config_value(config, "CORNERS").split()
    logs = work / "logs" / platform / design / "base"
    reports = work / "reports" / platform / design / "base"

    print(f"pnr-report: {design} on {platform}, {work}")
    report_log = read(logs / "pnr_report.log")
    if not re.search(r"^pnr-report done$", report_log, re.M):
        raise ReportError(f"{logs / 'pnr_report.log'} is incomplete (flow/pnr_report.tcl stopped)")
    print(f"{'corner':8}{'check':8}{'worst slack (ns)':>18}{'total negative (ns)':>22}")
    for corner in corners:
        for check in CHECKS:
            line = one(
                rf"^pnr-report slack {corner} {check} worst (\S+) total (\S+)$",
                report_log,
                f"{check} slack at corner {corner}",
            )
            worst, total = float(line.group(1)), float(line.group(2))
            print(f"{corner:8}{check:8}{worst:18.4f}{total:22.4f}")
            if worst < 0 or total < 0:
                failures.append(f"negative {check} slack at corner {corner}")

    uncertainty = one(
        r"^pnr-report uncertainty setup (\S+) hold (\S+)$", report_log, "clock uncertainty"
    )
    print(f"clock uncertainty: setup {uncertainty.group(1)} ns, hold {uncertainty.group(2)} ns")
    for check, value in zip(CHECKS, uncertainty.groups()):
        try:
            if float(value) <= 0:
                failures.append(f"no {check} clock uncertainty")
        except ValueError:
            failures.append(f"no {check} clock uncertainty")

    setup_clean = one(r"^pnr-report check_setup clean ([01])$", report_log, "check_setup")
    print(f"OpenSTA check_setup: {'clean' if setup_clean.group(1) == '1' else 'issues found'}")
    if setup_clean.group(1) != "1":
        failures.append(
            f"OpenSTA check_setup found unclocked, unconstrained or looped timing "
            f"({reports / 'pnr_report_check_setup.rpt'})"
        )
    for direction in ("input", "output"):
        ports = one(
            rf"^pnr-report ports {direction} (\d+) without_delay (\d+)$",
            report_log,
            f"{direction} port delays",
        )
        total, missing = int(ports.group(1)), int(ports.group(2))
        bounds = one(
            rf"^pnr-report ports {direction} {total} without_min (\d+) without_max (\d+)"
            rf" without_environment (\d+)$",
            report_log,
            f"{direction} port minimum and maximum delays, drive and load",
        )
        missing_min, missing_max, bare = (int(value) for value in bounds.groups())
        environment = "driving cell" if direction == "input" else "load"
        print(
            f"{direction} ports: {total}; without a minimum delay {missing_min}, without a maximum"
            f" delay {missing_max}, without a {environment} {bare}"
        )
        if total == 0 or missing or missing_min or missing_max:
            failures.append(f"{direction} ports without a minimum and a maximum delay")
        if bare:
            failures.append(f"{direction} ports without a {environment}")

    nets = one(
        r"^pnr-report nets routed (\d+) unrouted (\d+) design_is_routed (\d)$", report_log, "nets"
    )
    routed, unrouted, is_routed = (int(value) for value in nets.groups())
    print(f"signal nets: {routed} routed, {unrouted} unrouted (design_is_routed {is_routed})")
    if unrouted or is_routed != 1 or routed == 0:
        failures.append("unrouted nets")

    route_log = read(logs / "5_2_route.log")
    if "Complete detail routing" not in route_log:
        raise ReportError(f"{logs / '5_2_route.log'}: detailed routing did not complete")
    counts = re.findall(r"Number of violations = (\d+)", route_log)
    if not counts:
        raise ReportError(f"{logs / '5_2_route.log'}: no violation count")
    drc_entries = len(re.findall(r"^\s*violation type:", read(reports / "5_route_drc.rpt"), re.M))
    print(f"router DRC violations: {counts[-1]} after the last iteration, "
          f"{drc_entries} in 5_route_drc.rpt")
    if int(counts[-1]) or drc_entries:
        failures.append("router DRC violations")

    metrics_path = logs / "6_report.json"
    try:
        metrics = json.loads(read(metrics_path))
        instances = int(metrics["finish__design__instance__count"])
        area = float(metrics["finish__design__instance__area"])
    except (KeyError, ValueError) as error:
        raise ReportError(f"{metrics_path}: {error!r}") from error
    flops = int(one(r"^\s*Sequential cell\s+(\d+)\s", report_log, "sequential cells").group(1))
    print(f"cells: {instances} instances, {area:.0f} um^2 cell area, {flops} flip-flops")

    elapsed = 0.0
    for log in sorted(logs.glob("[1-6]_*.log")):
        for stamp in re.findall(r"^Elapsed time: ([\d:.]+)\[h:\]min:sec", read(log), re.M):
            seconds = 0.0
            for part in stamp.split(":"):
                seconds = seconds * 60 + float(part)
            elapsed += seconds
    print(f"flow run time: {elapsed / 60:.1f} min, summed over the stage logs")


if __name__ == "__main__":
    sys.exit(main(sys.argv))
