#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNER_LINE = re.compile(r"^CORNER_SLACK (slow|fast) (max|min) (-?\d+\.\d+)$")
OPEN_LINE = re.compile(r"^OPEN_NETS (\d+)$")


class ReportError(Exception):
    pass


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return metrics[key]


def read_json(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error


def read_checks(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    slack = {}
    open_nets = None
    for line in path.read_text().splitlines():
        corner = CORNER_LINE.match(line)
        opened = OPEN_LINE.match(line)
        if corner:
            slack[(corner[1], corner[2])] = float(corner[3])
        elif opened:
            open_nets = int(opened[1])
        else:
            raise ReportError(f"{path}: unparsed line {line!r}")
    for corner in ("slow", "fast"):
        for delay in ("max", "min"):
            if (corner, delay) not in slack:
                raise ReportError(f"{path}: no {corner} {delay} slack")
    if open_nets is None:
        raise ReportError(f"{path}: no OPEN_NETS line")
    return slack, open_nets


def unit_figures(flow_root, unit):
    top, _, config = unit.partition(":")
    variant = "gateway" if config == "gateway" else "base"
    logs = flow_root / top / "logs" / PLATFORM / top / variant
    reports = flow_root / top / "reports" / PLATFORM / top / variant

    route_path = logs / "5_2_route.json"
    final_path = logs / "6_report.json"
    route = read_json(route_path)
    final = read_json(final_path)
    slack, open_nets = read_checks(reports / "corner_slack_final.rpt")

    return {
        "unit": top,
        "config": config or "payload",
        "cells": metric(final, "finish__design__instance__count__stdcell", final_path),
        "macros": metric(final, "finish__design__instance__count__macros", final_path),
        "area": metric(final, "finish__design__instance__area", final_path),
        "drc": metric(route, "detailedroute__route__drc_errors", route_path),
        "open": open_nets,
        "slack": slack,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="+", help="TOP or TOP:gateway")
    parser.add_argument("--flow-root", type=Path, default=Path("build/flow"))
    args = parser.parse_args()

    header = ("unit", "config", "cells", "macros", "area um2", "setup slow", "setup fast",
              "hold slow", "hold fast", "DRC", "open nets", "result")
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))
    failed = False
    for unit in args.units:
        try:
            figures = unit_figures(args.flow_root, unit)
        except ReportError as error:
            print(f"| {unit} | error: {error} |")
            failed = True
            continue
        slack = figures["slack"]
        clean = (min(slack.values()) >= 0.0 and figures["drc"] == 0 and figures["open"] == 0)
        failed |= not clean
        row = (figures["unit"], figures["config"], f"{figures['cells']:,}", str(figures["macros"]),
               f"{figures['area']:,.0f}", f"{slack[('slow', 'max')]:+.3f}",
               f"{slack[('fast', 'max')]:+.3f}", f"{slack[('slow', 'min')]:+.3f}",
               f"{slack[('fast', 'min')]:+.3f}", str(figures["drc"]), str(figures["open"]),
               "pass" if clean else "FAIL")
        print("| " + " | ".join(row) + " |")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
