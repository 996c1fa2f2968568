#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNER_LINE = re.compile(r"^CORNER_SLACK (slow|fast) (max|min) (-?\d+\.\d+)$")
OPEN_LINE = re.compile(r"^OPEN_NETS (\d+)$")
COMMIT_LINE = re.compile(r"^[0-9a-f]{7}\+?$")


class ReportError(Exception):
    pass


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path.name}: no {key}")
    return metrics[key]


def read_json(path):
    if not path.is_file():
        raise ReportError(f"{path.name}: missing")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path.name}: {error}") from error


def read_checks(path, final):
    if not path.is_file():
        raise ReportError(f"{path.name}: missing")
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
            raise ReportError(f"{path.name}: unparsed line {line!r}")
    for corner in ("slow", "fast"):
        for delay in ("max", "min"):
            if (corner, delay) not in slack:
                raise ReportError(f"{path.name}: no {corner} {delay} slack")
    if final and open_nets is None:
        raise ReportError(f"{path.name}: no OPEN_NETS line")
    return slack, open_nets


def read_commit(path):
    if not path.is_file():
        raise ReportError(f"{path.name}: missing")
    lines = path.read_text().splitlines()
    if len(lines) != 1 or not COMMIT_LINE.match(lines[0]):
        raise ReportError(f"{path.name}: unparsed commit {lines!r}")
    return lines[0]


def unit_figures(flow_root, unit, stage):
    top, _, config = unit.partition(":")
    variant = config if config in ("gateway", "demod") else "base"
    logs = flow_root / top / "logs" / PLATFORM / top / variant
    reports = flow_root / top / "reports" / PLATFORM / top / variant
    figures = {"unit": top, "config": config or "payload"}
    if not logs.is_dir():
        raise ReportError("no layout")
    figures["commit"] = read_commit(logs / "commit.txt")

    if stage == "grt":
        grt_path = logs / "5_1_grt.json"
        grt = read_json(grt_path)
        figures["slack"], _ = read_checks(reports / "corner_slack_grt.rpt", final=False)
        for key, name in (("cells", "count__stdcell"), ("macros", "count__macros"),
                          ("area", "area")):
            figures[key] = metric(grt, f"globalroute__design__instance__{name}", grt_path)
        figures["drc"] = figures["open"] = None
        return figures

    route_path = logs / "5_2_route.json"
    final_path = logs / "6_report.json"
    route = read_json(route_path)
    final = read_json(final_path)
    figures["slack"], figures["open"] = read_checks(reports / "corner_slack_final.rpt", final=True)
    for key, name in (("cells", "count__stdcell"), ("macros", "count__macros"), ("area", "area")):
        figures[key] = metric(final, f"finish__design__instance__{name}", final_path)
    figures["drc"] = metric(route, "detailedroute__route__drc_errors", route_path)
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="+", help="TOP, TOP:gateway or TOP:demod")
    parser.add_argument("--flow-root", type=Path, default=Path("build/flow"))
    parser.add_argument("--stage", choices=("final", "grt"), default="final",
                        help="grt reads the reports after global routing, with no DRC count")
    args = parser.parse_args()

    header = ("unit", "config", "commit", "cells", "macros", "area um2", "setup slow", "setup fast",
              "hold slow", "hold fast", "DRC", "open nets", "result")
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))
    failed = False
    for unit in args.units:
        try:
            figures = unit_figures(args.flow_root, unit, args.stage)
        except ReportError as error:
            top, _, config = unit.partition(":")
            blank = ("",) * (len(header) - 3)
            print("| " + " | ".join((top, config or "payload", *blank, f"FAIL ({error})")) + " |")
            failed = True
            continue
        slack = figures["slack"]
        routed = args.stage == "grt" or (figures["drc"] == 0 and figures["open"] == 0)
        # A run on a tree that differs from its commit names no RTL and counts as a failure.
        clean = min(slack.values()) >= 0.0 and routed and not figures["commit"].endswith("+")
        failed |= not clean
        row = (figures["unit"], figures["config"], figures["commit"], f"{figures['cells']:,}",
               str(figures["macros"]), f"{figures['area']:,.0f}", f"{slack[('slow', 'max')]:+.3f}",
               f"{slack[('fast', 'max')]:+.3f}", f"{slack[('slow', 'min')]:+.3f}",
               f"{slack[('fast', 'min')]:+.3f}",
               "-" if figures["drc"] is None else str(figures["drc"]),
               "-" if figures["open"] is None else str(figures["open"]),
               "pass" if clean else "FAIL")
        print("| " + " | ".join(row) + " |")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
