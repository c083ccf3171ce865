#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

PNR_DIR = Path(__file__).resolve().parent

COLUMNS = ["unit", "size", "setup WNS WC (ps)", "setup TNS WC (ps)", "hold WNS BC (ps)",
           "area (um2)", "utilisation (%)", "cells", "macros", "DRC", "power WC (mW)"]


class ReportError(Exception):
    pass


def config_value(config, name):
    match = re.search(rf"^export\s+{name}\s*[:?+]?=\s*(.*)$", config, re.MULTILINE)
    if not match:
        raise ReportError(f"{name} not set")
    return match.group(1).strip()


def metric(metrics, key, source):
    if key not in metrics:
        raise ReportError(f"{key} missing from {source}")
    try:
        return float(metrics[key])
    except (TypeError, ValueError):
        raise ReportError(f"{key} in {source} is not a number: {metrics[key]!r}")


def read_json(path):
    if not path.is_file():
        raise ReportError(f"{path} missing")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} unreadable: {error}")


def corner_figures(path):
    if not path.is_file():
        raise ReportError(f"{path} missing")
    figures = {}
    for line in path.read_text().splitlines():
        slack = re.fullmatch(r"corner (\w+) (max|min) worst (\S+) total (\S+)", line.strip())
        power = re.fullmatch(r"corner (\w+) power (\S+)", line.strip())
        try:
            if slack:
                corner, check, worst, total = slack.groups()
                figures[corner, check] = (float(worst), float(total))
            elif power:
                corner, watts = power.groups()
                figures[corner, "power"] = float(watts)
            else:
                raise ReportError(f"{path}: unparsed line {line!r}")
        except ValueError:
            raise ReportError(f"{path}: unparsed figure in {line!r}")
    for needed in [("WC", "max"), ("BC", "min"), ("WC", "power")]:
        if needed not in figures:
            raise ReportError(f"{path}: no {needed[1]} figure at {needed[0]}")
    return figures


def unit_row(unit, build):
    config_path = PNR_DIR / unit / "config.mk"
    if not config_path.is_file():
        raise ReportError(f"{config_path} missing")
    config = config_path.read_text()
    design = config_value(config, "DESIGN_NAME")
    size = "small" if "RPE_CONFIG_SMALL" in config else "full"

    base = f"asap7/{design}/base"
    logs = build / unit / "logs" / base
    reports = build / unit / "reports" / base
    final = read_json(logs / "6_report.json")
    route = read_json(logs / "5_2_route.json")
    figures = corner_figures(reports / "6_corners.rpt")

    source = logs / "6_report.json"
    return {
        "unit": unit,
        "size": size,
        "setup WNS WC (ps)": figures["WC", "max"][0],
        "setup TNS WC (ps)": figures["WC", "max"][1],
        "hold WNS BC (ps)": figures["BC", "min"][0],
        "area (um2)": metric(final, "finish__design__instance__area", source),
        "utilisation (%)": 100 * metric(final, "finish__design__instance__utilization", source),
        "cells": int(metric(final, "finish__design__instance__count__stdcell", source)),
        "macros": int(metric(final, "finish__design__instance__count__macros", source)),
        "DRC": int(metric(route, "detailedroute__route__drc_errors", logs / "5_2_route.json")),
        "power WC (mW)": 1e3 * figures["WC", "power"],
    }


def cell(value):
    if isinstance(value, float):
        return f"{value:,.1f}"
    if isinstance(value, int):
        return f"{value:,}"
    return value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = []
    problems = []
    for unit in args.units:
        try:
            rows.append(unit_row(unit, args.build))
        except ReportError as error:
            problems.append(f"{unit}: {error}")

    widths = [max([len(name)] + [len(cell(row[name])) for row in rows]) for name in COLUMNS]
    lines = ["  ".join(name.ljust(width) for name, width in zip(COLUMNS, widths))]
    for row in rows:
        lines.append("  ".join(cell(row[name]).rjust(width) for name, width in zip(COLUMNS, widths)))

    misses = []
    for row in rows:
        if row["setup WNS WC (ps)"] < 0:
            misses.append(f"{row['unit']}: setup missed at WC")
        if row["hold WNS BC (ps)"] < 0:
            misses.append(f"{row['unit']}: hold missed at BC")
        if row["DRC"] != 0:
            misses.append(f"{row['unit']}: {row['DRC']} router DRC violations")

    text = "\n".join(lines + [""] + [f"error: {p}" for p in problems] + [f"miss: {m}" for m in misses])
    print(text.rstrip())
    (args.build / "report.txt").write_text(text.rstrip() + "\n")
    return 1 if problems or misses else 0


if __name__ == "__main__":
    sys.exit(main())
