#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import sys

HEADER = re.compile(r"generated-by: gatesyn \S+")
MESSAGE = re.compile(r"(Note|Warning|Error|ERROR): \[([A-Z]+-\d+)\] (.*)")
LOCATION = re.compile(r"(\S+?):(\d+): (.*)")

# SV-276: a read that can pass the end of an array, x in simulation and any value in the netlist
OUT_OF_RANGE = "SV-276"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--status", type=int, required=True, help="exit status of gatesyn lint")
    parser.add_argument("--root", type=pathlib.Path, required=True)
    parser.add_argument("log", type=pathlib.Path)
    args = parser.parse_args()

    if not args.log.is_file():
        print(f"elab: no log {args.log}")
        return 1
    lines = args.log.read_text(errors="replace").splitlines()
    failures = []
    if args.status != 0:
        failures.append(f"gatesyn lint exited with status {args.status}")
    if not any(HEADER.match(line) for line in lines):
        failures.append("the log has no gatesyn header, so the check did not run")

    by_file = collections.defaultdict(list)
    for number, line in enumerate(lines, start=1):
        if not line.strip() or HEADER.match(line):
            continue
        match = MESSAGE.match(line)
        if not match:
            failures.append(f"line {number} not understood: {line}")
            continue
        kind, code, text = match.groups()
        if kind == "Note":
            continue
        where = LOCATION.match(text)
        source = where.group(1) if where else "(no file)"
        try:
            source = str(pathlib.Path(source).resolve().relative_to(args.root.resolve()))
        except ValueError:
            pass
        by_file[source].append((code, line))
        if kind in ("Error", "ERROR"):
            failures.append(line)

    warnings = sum(len(items) for items in by_file.values())
    for source in sorted(by_file):
        items = by_file[source]
        reads = sum(1 for code, _ in items if code == OUT_OF_RANGE)
        print(f"elab: {source}: {len(items)} findings ({reads} out-of-range reads)")
        for _, text in items:
            print(f"  {text}")
    if warnings:
        failures.append(f"{warnings} findings in {len(by_file)} files")

    for failure in failures:
        print(f"elab: FAIL: {failure}")
    if not failures:
        print(f"elab: PASS ({args.log.name})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
