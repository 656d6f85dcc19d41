#!/usr/bin/env python3
import argparse
import hashlib
import json
import pathlib
import re
import sys

MODULE = re.compile(r"^module\s+([^\s(]+)\s*\(")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(-?\d+):(-?\d+)\]\s+)?([^\s;]+)\s*;")


def module_ports(path):
    """Direction and range of every port of every module in a netlist of gatesyn."""
    modules = {}
    current = None
    for line in path.read_text(errors="replace").splitlines():
        match = MODULE.match(line)
        if match:
            current = modules.setdefault(match.group(1), {})
            continue
        if line.startswith("endmodule"):
            current = None
            continue
        match = PORT.match(line)
        if match and current is not None:
            bits = (int(match.group(2)), int(match.group(3))) if match.group(2) else None
            current[match.group(4)] = (match.group(1), bits)
    return modules


def proof_problem(result, netlist, newest):
    """Why a proof in result.json does not cover this netlist of the present sources, or nothing."""
    if not result.is_file():
        return f"missing {result}"
    if not netlist.is_file():
        return f"missing {netlist}"
    if netlist.stat().st_mtime < newest:
        return f"{netlist} is older than the sources"
    record = json.loads(result.read_text())
    if record.get("exit") != 0 or record.get("verdict") != "EQUIVALENT":
        return f"{result} holds exit {record.get('exit')} and verdict {record.get('verdict')}"
    if record.get("netlist_sha256") != hashlib.sha256(netlist.read_bytes()).hexdigest():
        return f"{result} proved another netlist than {netlist}"
    return ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--boxes", type=pathlib.Path, required=True, help="ref.v.boxes of the glue proof")
    parser.add_argument("--synth-dir", type=pathlib.Path, required=True, help="folder of <unit>/<unit>.v")
    parser.add_argument("--equiv-dir", type=pathlib.Path, required=True, help="folder of <name>/result.json")
    parser.add_argument("--glue", default="glue", help="name of the glue proof under --equiv-dir")
    parser.add_argument("--glue-netlist", type=pathlib.Path, required=True)
    parser.add_argument("--rtl", nargs="*", type=pathlib.Path, default=[], help="sources no netlist may be older than")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    if not args.boxes.is_file():
        print(f"FAIL, missing {args.boxes}; run make equiv-glue first")
        return 1
    boxes = module_ports(args.boxes)
    newest = max((path.stat().st_mtime for path in args.rtl), default=0)
    glue = proof_problem(args.equiv_dir / args.glue / "result.json", args.glue_netlist, newest)
    failed = bool(glue)
    print(f"glue: FAIL, {glue}" if glue else "glue: PASS, proved equivalent")
    for unit in args.units:
        named = [box for box in boxes if box.split("__", 1)[0] == unit]
        netlist = args.synth_dir / unit / f"{unit}.v"
        if len(named) != 1:
            problem = f"{len(named)} boxes in {args.boxes.name}"
        elif not netlist.is_file():
            problem = f"missing {netlist}"
        else:
            ports = module_ports(netlist).get(unit)
            box = boxes[named[0]]
            if ports is None:
                problem = f"no module {unit} in {netlist}"
            elif not box:
                problem = f"no pins of {named[0]} read"
            elif ports != box:
                unlike = sorted(name for name in set(ports) | set(box) if ports.get(name) != box.get(name))
                problem = "unlike pins " + " ".join(unlike[:8])
            else:
                problem = proof_problem(args.equiv_dir / unit / "result.json", netlist, newest)
        failed |= bool(problem)
        word = f"FAIL, {problem}" if problem else f"PASS, {len(boxes[named[0]])} pins alike, this netlist proved"
        print(f"{unit}: {word}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
