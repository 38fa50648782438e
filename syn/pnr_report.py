#!/usr/bin/env python3

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
CLOCK_PS = 1739.0

SLACK_LINE = re.compile(r"slack (WC|BC) (setup|hold) (-?\d+\.\d) failing (\d+)")
RESET_LINE = re.compile(r"reset timed (yes|no)(?: (-?\d+\.\d))?")
ROUTED_LINE = re.compile(r"routed (yes|no)")
CLOCK_LINE = re.compile(r"clock (\d+\.\d)")
SKEW_LINE = re.compile(r"port skew (\d+\.\d) reference (\S+)")
SDC_SKEW = re.compile(r"^set port_skew (\d+(?:\.\d+)?)$", re.MULTILINE)
SDC_FILE = Path(__file__).resolve().parent / "constraint.sdc"
DRC_LOG_LINE = re.compile(r"Number of violations = (\d+)\.")

METRICS = {
    "cells": "finish__design__instance__count",
    "area": "finish__design__instance__area",
    "utilization": "finish__design__instance__utilization",
    "buffers": "finish__design__instance__count__class:timing_repair_buffer",
}


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def flow_metrics(logs):
    path = logs / "6_report.json"
    try:
        metrics = json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} is not JSON: {error}") from error
    figures = {}
    for name, key in METRICS.items():
        if key not in metrics:
            raise ReportError(f"{path} has no {key}")
        figures[name] = float(metrics[key])
    return figures


def timing(reports):
    path = reports / "tnb_pnr_timing.txt"
    figures = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        if match := SLACK_LINE.fullmatch(line):
            corner, check, slack, failing = match.groups()
            figures[(corner, check)] = (float(slack), int(failing))
        elif match := RESET_LINE.fullmatch(line):
            figures["reset"] = match.group(1) == "yes"
        elif match := ROUTED_LINE.fullmatch(line):
            figures["routed"] = match.group(1) == "yes"
        elif match := CLOCK_LINE.fullmatch(line):
            figures["clock"] = float(match.group(1))
        elif match := SKEW_LINE.fullmatch(line):
            figures["skew"] = float(match.group(1))
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    needed = [(corner, check) for corner in CORNERS for check in CHECKS] + ["reset", "routed", "clock", "skew"]
    for key in needed:
        if key not in figures:
            raise ReportError(f"{path} has no line for {key}")
    return figures


def drc_count(reports, logs):
    # The router's last count in its log and the entries of its report must agree
    log = logs / "5_2_route.log"
    counts = DRC_LOG_LINE.findall(read(log))
    if not counts:
        raise ReportError(f"{log} has no violation count")
    path = reports / "5_route_drc.rpt"
    entries = sum(1 for line in read(path).splitlines() if line.startswith("violation type:"))
    if entries != int(counts[-1]):
        raise ReportError(f"{path} lists {entries} violations and {log} counts {counts[-1]}")
    return entries


def sdc_skew():
    found = SDC_SKEW.findall(read(SDC_FILE))
    if len(found) != 1:
        raise ReportError(f"{SDC_FILE} does not set port_skew once")
    return round(float(found[0]), 1)


def unit_row(run, unit, skew):
    reports = run / "reports/asap7" / unit / "base"
    logs = run / "logs/asap7" / unit / "base"
    row = {"unit": unit}
    row.update(flow_metrics(logs))
    row.update(timing(reports))
    row["drc"] = drc_count(reports, logs)
    problems = []
    if row["clock"] != CLOCK_PS:
        problems.append(f"clock {row['clock']} ps")
    if row["skew"] != skew:
        problems.append("port skew %.1f ps, not that of the SDC" % row["skew"])
    for corner in CORNERS:
        for check in CHECKS:
            slack, failing = row[(corner, check)]
            if failing or slack < 0:
                problems.append(f"{failing} {check} endpoints failing at {corner}")
    if not row["routed"]:
        problems.append("unrouted nets")
    if row["drc"]:
        problems.append(f"{row['drc']} DRC violations")
    if not row["reset"]:
        problems.append("reset not timed")
    row["problems"] = problems
    return row


def main():
    parser = argparse.ArgumentParser(description="Layout figures of each unit from the flow reports")
    parser.add_argument("run", type=Path, help="the flow's run folder (build/syn)")
    parser.add_argument("units", nargs="+")
    arguments = parser.parse_args()

    try:
        skew = sdc_skew()
    except ReportError as error:
        print(f"pnr-report: FAILED, {error}")
        return 1
    width = max(len(unit) for unit in arguments.units + ["unit"])
    header = ("unit", "cells", "buffers", "area/um2", "util/%", "WC setup", "WC hold", "BC setup", "BC hold",
              "reset", "routed", "DRC", "port skew")
    print("%-*s %8s %8s %9s %6s %9s %9s %9s %9s %6s %6s %5s  %s" % (width, *header))
    unreadable = []
    failed = []
    for unit in arguments.units:
        try:
            row = unit_row(arguments.run, unit, skew)
        except ReportError as error:
            print(f"{unit:{width}s} no figures: {error}")
            unreadable.append(unit)
            continue
        slacks = [row[(corner, check)][0] for corner in CORNERS for check in CHECKS]
        print("%-*s %8d %8d %9.1f %6.1f %9.1f %9.1f %9.1f %9.1f %6s %6s %5d  %.1f" % (
            width, unit, row["cells"], row["buffers"], row["area"], 100 * row["utilization"], *slacks,
            "yes" if row["reset"] else "no", "yes" if row["routed"] else "no", row["drc"], row["skew"]))
        if row["problems"]:
            failed.append(f"{unit} ({', '.join(row['problems'])})")
    print("cells without fillers, buffers added by timing repair, slack in ps at the 1739 ps clock with the "
          "parasitics of the finish stage, port skew in ps (the SDC has %.1f)" % skew)
    if unreadable:
        print(f"pnr-report: FAILED, no figures for {' '.join(unreadable)}")
    if failed:
        print(f"pnr-report: FAILED, {'; '.join(failed)}")
    return 1 if unreadable or failed else 0


if __name__ == "__main__":
    sys.exit(main())
