#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
VARIANT = "base"


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report: {path}")
    return path.read_text(errors="replace")


def parse_number(text, where):
    try:
        return float(text)
    except ValueError:
        raise ReportError(f"{where}: cannot parse '{text}'") from None


# FIGURES OF THE FINAL STEP
# 6_figures.rpt holds "name value" lines; "none" stands for a corner with no timed path.
FIGURE_NAMES = ("signal_nets", "unrouted_nets", "power_grid_vdd_faults", "power_grid_vss_faults", "setup_wns_slow", "setup_tns_slow",
                "hold_wns_fast", "hold_tns_fast", "setup_wns_fast", "hold_wns_slow")


def read_figures(path):
    values = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip():
            continue
        match = re.fullmatch(r"(\w+) (\S+)", line.strip())
        if not match or match.group(1) not in FIGURE_NAMES:
            raise ReportError(f"{path}:{number}: line not understood: {line}")
        name, value = match.groups()
        if value == "none":
            raise ReportError(f"{path}:{number}: no timed path for {name}")
        values[name] = parse_number(value, f"{path}:{number}")
        if name.endswith("_nets") or name.endswith("_faults"):
            values[name] = int(values[name])
    missing = [name for name in FIGURE_NAMES if name not in values]
    if missing:
        raise ReportError(f"{path}: no figure for {', '.join(missing)}")
    return values


# DESIGN RULE LIMITS
# The final report of the flow has one line per limit, e.g. "max slew violation count 0".
LIMIT_LINES = {"slew_violations": "max slew violation count",
               "cap_violations": "max cap violation count",
               "fanout_violations": "max fanout violation count"}


def read_limits(path):
    text = read_text(path)
    values = {}
    for name, label in LIMIT_LINES.items():
        found = re.findall(rf"^{label} (\S+)\s*$", text, re.MULTILINE)
        if len(found) != 1:
            raise ReportError(f"{path}: expected one '{label}' line, found {len(found)}")
        values[name] = int(parse_number(found[0], f"{path}: {label}"))
    return values


# ROUTER DRC
# The router's last report lists each violation under a "violation type" line.
def read_drc(path):
    text = read_text(path)
    count = len(re.findall(r"^\s*violation type", text, re.MULTILINE))
    for number, line in enumerate(text.splitlines(), 1):
        stripped = line.strip()
        if not stripped:
            continue
        if not re.match(r"(violation type|srcs|bbox|comment|layer|\S+ ?:)", stripped):
            raise ReportError(f"{path}:{number}: line not understood: {line}")
    return count


def read_route_drc_metric(path):
    metrics = read_json(path)
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return int(metrics[key])


def read_json(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from None


# AREA AND CELLS
# Cell counts leave out fill cells. Utilisation is the share of the core taken by cells and macros.
DESIGN_METRICS = {"cells": "finish__design__instance__count__stdcell",
                  "macros": "finish__design__instance__count__macros",
                  "die_area_um2": "finish__design__die__area",
                  "core_area_um2": "finish__design__core__area",
                  "cell_area_um2": "finish__design__instance__area",
                  "utilisation_pct": "finish__design__instance__utilization"}


def read_design(path):
    metrics = read_json(path)
    values = {}
    for name, key in DESIGN_METRICS.items():
        if key not in metrics:
            raise ReportError(f"{path}: no {key}")
        value = metrics[key]
        if not isinstance(value, (int, float)):
            raise ReportError(f"{path}: cannot parse {key} '{value}'")
        values[name] = value
    values["cells"] = int(values["cells"])
    values["macros"] = int(values["macros"])
    values["utilisation_pct"] = 100.0 * values["utilisation_pct"]
    return values


# POWER GRID WARNINGS
# The grid step warns of a via it could not insert, a rail left with no via, a channel it could not
# repair and rows it removed. The count of each kind is printed; the first three fail the unit.
GRID_WARNINGS = {"missing_vias": r"\[WARNING PDN-0110\]",
                 "rails_without_via": r"\[WARNING PDN-0242\]",
                 "open_channels": r"\[WARNING PDN-0178\]",
                 "row_slivers_removed": r"\[WARNING PDN-0253\]"}


def read_grid_warnings(path):
    text = read_text(path)
    if "[INFO PDN-0001] Inserting grid" not in text:
        raise ReportError(f"{path}: no power grid step in the log")
    values = {name: len(re.findall(pattern, text)) for name, pattern in GRID_WARNINGS.items()}
    values["grid_warnings"] = len(re.findall(r"\[WARNING PDN-\d+\]", text))
    return values


def read_run_time(path):
    match = re.fullmatch(r"run_seconds (\d+)\s*", read_text(path))
    if not match:
        raise ReportError(f"{path}: line not understood")
    return int(match.group(1))


# A run of a parameter configuration lies in <unit>.<config>/, and the flow inside it names the module alone.
def design_name(work):
    return work.name.split(".", 1)[0]


def unit_figures(work):
    unit = design_name(work)
    reports = work / "reports" / PLATFORM / unit / VARIANT
    logs = work / "logs" / PLATFORM / unit / VARIANT
    figures = {"unit": work.name}
    figures.update(read_design(logs / "6_report.json"))
    figures.update(read_figures(reports / "6_figures.rpt"))
    figures.update(read_limits(reports / "6_finish.rpt"))
    figures.update(read_grid_warnings(logs / "2_4_floorplan_pdn.log"))
    drc_listed = read_drc(reports / "5_route_drc.rpt")
    drc_metric = read_route_drc_metric(logs / "5_2_route.json")
    if drc_listed != drc_metric:
        raise ReportError(f"{work.name}: the router reports {drc_metric} DRC violations but lists {drc_listed}")
    figures["drc_violations"] = drc_metric
    figures["run_seconds"] = read_run_time(work / "run_time.txt")
    return figures


GRID_MISSES = ("missing_vias", "rails_without_via", "open_channels")


def grid_figures(work):
    figures = {"unit": work.name}
    figures.update(read_grid_warnings(work / "logs" / PLATFORM / design_name(work) / VARIANT / "2_4_floorplan_pdn.log"))
    return figures


def grid_misses(figures):
    return [f"{figures[name]} {name.replace('_', ' ')}" for name in GRID_MISSES if figures[name] != 0]


def misses(figures):
    found = []
    if figures["unrouted_nets"] != 0:
        found.append(f"{figures['unrouted_nets']} unrouted nets")
    if figures["drc_violations"] != 0:
        found.append(f"{figures['drc_violations']} router DRC violations")
    for name in ("power_grid_vdd_faults", "power_grid_vss_faults"):
        if figures[name] != 0:
            found.append(f"{figures[name]} {name.replace('_', ' ')}")
    found.extend(grid_misses(figures))
    if figures["setup_wns_slow"] < 0:
        found.append(f"setup slack {figures['setup_wns_slow']:.3f} ns at the slow corner")
    if figures["hold_wns_fast"] < 0:
        found.append(f"hold slack {figures['hold_wns_fast']:.3f} ns at the fast corner")
    return found


def format_value(value):
    if isinstance(value, float):
        return f"{value:.3f}" if abs(value) < 1000 else f"{value:.0f}"
    return str(value)


COLUMNS = (("unit", "unit"), ("cells", "cells"), ("macros", "macros"), ("die_area_um2", "die um2"),
           ("utilisation_pct", "util %"), ("setup_wns_slow", "setup WNS"), ("setup_tns_slow", "setup TNS"),
           ("hold_wns_fast", "hold WNS"), ("hold_tns_fast", "hold TNS"), ("drc_violations", "DRC"),
           ("unrouted_nets", "unrouted"), ("power_grid_vdd_faults", "VDD open"),
           ("power_grid_vss_faults", "VSS open"), ("grid_warnings", "grid warn"), ("slew_violations", "slew"), ("cap_violations", "cap"),
           ("fanout_violations", "fanout"), ("run_seconds", "seconds"))
GRID_COLUMNS = (("unit", "unit"), ("missing_vias", "no via"), ("rails_without_via", "bare rail"),
                ("open_channels", "open chan"), ("row_slivers_removed", "slivers"), ("grid_warnings", "grid warn"))


def main():
    parser = argparse.ArgumentParser(
        description="Print the figures of layout runs; exit 1 on a missing or unparsed report or a missed target.")
    parser.add_argument("--grid", action="store_true",
                        help="read only the power grid step of a run that stopped after the floorplan")
    parser.add_argument("work", nargs="+", type=Path, help="work folder of a unit, build/pnr/<unit> or build/pnr/<unit>.<config>")
    args = parser.parse_args()

    failed = False
    rows = []
    for work in args.work:
        try:
            figures = grid_figures(work) if args.grid else unit_figures(work)
        except ReportError as error:
            print(f"{work.name}: {error}")
            failed = True
            rows.append({"unit": work.name})
            continue
        rows.append(figures)
        found = grid_misses(figures) if args.grid else misses(figures)
        figures["result"] = "met" if not found else "missed: " + ", ".join(found)
        failed = failed or bool(found)

    columns = GRID_COLUMNS if args.grid else COLUMNS
    if len(rows) == 1 and "result" in rows[0]:
        for name, value in rows[0].items():
            print(f"{name} {format_value(value)}")
    else:
        print(" ".join(f"{title:>10}" for _, title in columns) + "  result")
        for row in rows:
            cells = [format_value(row[name]) if name in row else "-" for name, _ in columns]
            print(" ".join(f"{cell:>10}" for cell in cells) + "  " + row.get("result", "no figures"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
