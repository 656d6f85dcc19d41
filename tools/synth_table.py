#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

RESULT = re.compile(r"Note: \[FLOW-040\] (\d+) cells, \d+ of them registers, area ([0-9.]+); (.*)")
MET = re.compile(r"is met with (-?[0-9.]+) ns to spare")
PLAIN = re.compile(r"^worst slack (\S+)$", re.M)


def recorded_parameters(folder):
    """The parameters that synth.tcl recorded, or None where the run predates the record."""
    record = folder / "parameters.txt"
    if not record.is_file():
        return None
    return sorted(line.strip() for line in record.read_text().splitlines() if line.strip())


def unit_row(folder, name, parameters):
    log = folder / name / "synth.log"
    results = folder / name / "results.rpt"
    if not log.is_file() or not results.is_file():
        return None, f"{name}: no synthesis log or results.rpt"
    # A run without the record was made before synth.tcl took parameters, so of the default configuration.
    recorded = recorded_parameters(folder / name)
    if (recorded if recorded is not None else []) != parameters:
        return None, f"{name}: synthesized with {recorded}, not {parameters}"
    found = [RESULT.match(line) for line in log.read_text().splitlines()]
    found = [m for m in found if m]
    plain = PLAIN.search(results.read_text())
    if len(found) != 1 or not plain:
        return None, f"{name}: no FLOW-040 result or plain worst slack in its reports"
    cells, area, timing = found[0].groups()
    met = MET.search(timing)
    estimate = f"{float(met.group(1)):+.2f}" if met else "missed"
    problem = None if met else f"{name}: {timing}"
    return (name, int(cells), float(area), estimate, float(plain.group(1))), problem


def in_context(folder, top):
    out = {}
    report = folder / top / "units.rpt"
    if report.is_file():
        for line in report.read_text().splitlines()[1:]:
            fields = line.split()
            if len(fields) >= 3:
                out[fields[0]] = fields[2]
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", type=pathlib.Path, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--param", action="append", default=[], metavar="NAME=VALUE",
                        help="a parameter of the configuration, whose runs lie in <top>.<NAME><VALUE>..")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    parameters = sorted(args.param)
    suffix = "".join("." + parameter.replace("=", "") for parameter in parameters)
    problems = []
    context = in_context(args.dir, args.top + suffix)
    if not context:
        problems.append(f"{args.top + suffix}: no per-unit report (units.rpt)")
    print(f"configuration: {' '.join(parameters) if parameters else 'default'}")
    width = max(12, *(len(name + suffix) for name in args.units + [args.top]))
    print(f"{'unit':{width}s} {'cells':>10s} {'area um^2':>14s} {'estimate':>9s} {'plain':>8s} {'plain in ' + args.top:>16s}")
    for name in args.units + [args.top]:
        row, problem = unit_row(args.dir, name + suffix, parameters)
        if problem:
            problems.append(problem)
        if row is None:
            continue
        instance = "u_" + name.removeprefix("cel_")
        here = context.get(instance, "-") if name != args.top else str(row[4])
        here = f"{float(here):+.2f}" if re.fullmatch(r"-?[0-9.]+", here) else here
        if name != args.top and instance not in context:
            problems.append(f"{args.top + suffix}: no row for {instance} in units.rpt")
        print(f"{row[0]:{width}s} {row[1]:10,d} {row[2]:14,.0f} {row[3]:>9s} {row[4]:+8.2f} {here:>16s}")
    for problem in problems:
        print(f"synth: FAIL: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
