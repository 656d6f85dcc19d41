#!/usr/bin/env python3
import argparse
import hashlib
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

VERDICT = re.compile(r"Verdict: (\S+) \(exit (\d+)\)(.*)")
FINDING_KINDS = ("x", "z", "undriven", "init", "latch", "async", "full_case", "parallel_case",
                 "case_equality", "timing", "checks", "library", "warning", "stop")


def run(command, log, cwd, timeout=None):
    with open(log, "w") as out:
        try:
            return subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nkilled after {timeout} s\n")
            return None


def quoted(path):
    return "'" + str(path).replace("'", "''") + "'"


INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
PIN = re.compile(r"^\s*\.(\\\S+|[\w$]+)\s*\(")
BOX_MODULE = re.compile(r"^module\s+(\S+)\s*\((.*)\);")


def box_ports(path):
    """Module name and port names of each black box that the reference declares."""
    boxes = {}
    for line in path.read_text().splitlines():
        match = BOX_MODULE.match(line)
        if match:
            boxes[match.group(1)] = {port.strip() for port in match.group(2).split(",") if port.strip()}
    return boxes


def box_instances(path, boxes):
    """Instances of the boxes in a netlist, as (box, instance) with the set of pins connected."""
    found = []
    current = None
    for line in path.read_text(errors="replace").splitlines():
        match = INSTANCE.match(line)
        if match and match.group(1) in boxes:
            current = (match.group(1), match.group(2), set())
            found.append(current)
            continue
        if current is not None:
            pin = PIN.match(line)
            if pin:
                current[2].add(pin.group(1))
            if line.strip().startswith(");"):
                current = None
    return found


def check_boxes(units, boxes, designs):
    """Problems with the black boxes: each unit has exactly one box and each design one instance of it."""
    problems = []
    named = {}
    for box in boxes:
        unit = box.split("__", 1)[0]
        if unit not in units:
            problems.append(f"box {box} is not one of the units named")
        named.setdefault(unit, []).append(box)
    for unit in units:
        if len(named.get(unit, [])) != 1:
            problems.append(f"unit {unit} has {len(named.get(unit, []))} boxes in the reference, not 1")
    for design, instances in designs.items():
        modules = {}
        for box, instance, pins in instances:
            modules.setdefault(box, []).append(instance)
            if pins != boxes[box]:
                problems.append(f"{design}: {instance} ({box}) connects pins unlike those of the box")
        for box in boxes:
            if len(modules.get(box, [])) != 1:
                problems.append(f"{design}: {len(modules.get(box, []))} instances of {box}, not 1")
    names = [{(box, instance) for box, instance, pins in instances} for instances in designs.values()]
    if names and any(n != names[0] for n in names):
        problems.append("the boxes have unlike instance names in the reference and the netlist")
    return problems


def sha256(path):
    return hashlib.sha256(path.read_bytes()).hexdigest()


def sources_digest(file_list):
    """One checksum over the file list, every file it names and the headers of its include folders."""
    files = [file_list]
    for line in file_list.read_text().splitlines():
        line = os.path.expandvars(line.strip())
        if line.startswith("+incdir+"):
            for folder in line[len("+incdir+"):].split("+"):
                files += sorted(pathlib.Path(folder).glob("*.svh"))
        elif line and not line.startswith(("+", "-", "//")):
            files.append(pathlib.Path(line))
    digest = hashlib.sha256()
    for path in (file.resolve() for file in files):
        digest.update(f"{path}\n{sha256(path)}\n".encode())
    return digest.hexdigest()


def findings_summary(path):
    kinds = {}
    for line in path.read_text().splitlines():
        kind = line.split(" ", 1)[0]
        if kind in FINDING_KINDS:
            kinds[kind] = kinds.get(kind, 0) + 1
    return kinds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list", type=pathlib.Path, help="RTL of the reference")
    parser.add_argument("--golden-netlist", type=pathlib.Path,
                        help="a netlist of cells taken as the reference instead of the RTL")
    parser.add_argument("--netlist", type=pathlib.Path, required=True)
    parser.add_argument("--stages", type=pathlib.Path, help="stage folder of the same synthesis run")
    parser.add_argument("--lib", action="append", default=[], help="Liberty file, standard cells first")
    parser.add_argument("--work", type=pathlib.Path, required=True)
    parser.add_argument("--wall", type=int, required=True, help="budget_wall_s of the proof")
    parser.add_argument("--rss", type=int, help="budget_rss_gb of the proof")
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--mode", choices=("replace", "strict"), default="replace",
                        help="strict pairs the registers one to one, for netlists that keep them")
    parser.add_argument("--gatesyn", default="gatesyn")
    parser.add_argument("--eqcheck", default="eqcheck")
    parser.add_argument("--ignore-cells", action="append", default=[],
                        help="cells without function in a routed netlist, such as fillers")
    parser.add_argument("--blackbox", action="append", default=[],
                        help="a unit kept as a black box, which reference and netlist must each hold once")
    parser.add_argument("--boxes-by-parameters", action="store_true",
                        help="boxes with parameters are named by their values, as synthesis named them")
    parser.add_argument("--parameter", action="append", default=[], metavar="NAME=VALUE",
                        help="a parameter of the top, as the netlist was synthesized with it")
    args = parser.parse_args()
    if (args.file_list is None) == (args.golden_netlist is None):
        parser.error("give exactly one of --file-list and --golden-netlist")
    if args.golden_netlist and (args.stages or args.blackbox):
        parser.error("--stages and --blackbox need the RTL as the reference")
    parameters = sorted(args.parameter)
    names = [parameter.split("=", 1)[0] for parameter in parameters]
    if any(not re.fullmatch(r"[A-Za-z_]\w*=\w+", parameter) for parameter in parameters) or len(set(names)) != len(names):
        parser.error("--parameter takes NAME=VALUE, each name once")

    for path in [args.file_list or args.golden_netlist, args.netlist, *map(pathlib.Path, args.lib)]:
        if not path.is_file():
            print(f"{args.top}: FAIL, missing {path}")
            return 1
    if args.stages and not args.stages.is_dir():
        print(f"{args.top}: FAIL, missing stage folder {args.stages}")
        return 1
    sources = sources_digest(args.file_list) if args.file_list else None

    # Inputs lie one folder below the working folder, on a path without links.
    work = args.work.resolve()
    inputs = work / "in"
    if work.exists():
        shutil.rmtree(work)
    inputs.mkdir(parents=True)
    shutil.copyfile(args.netlist, inputs / "net.v")
    hints = []
    if args.stages:
        shutil.copytree(args.stages, inputs / "stages")
        hints = ["in/stages"]

    # REFERENCE
    # A netlist as the reference is read as cells of the libraries, so no word-level reference is written.
    kinds = {}
    if args.golden_netlist:
        shutil.copyfile(args.golden_netlist, inputs / "gold.v")
    else:
        reference = [args.gatesyn, "ref", "--top", args.top, "-o", str(inputs / "ref.v"),
                     "--findings", str(inputs / "findings.txt"), "--threads", str(args.threads)]
        for lib in args.lib:
            reference += ["--lib", lib]
        for parameter in parameters:
            reference += ["-G", parameter]
        for box in args.blackbox:
            reference += ["--blackbox", box]
        if args.boxes_by_parameters:
            reference.append("--boxes-by-parameters")
        reference += ["-f", str(args.file_list.resolve())]
        status = run(reference, work / "ref.log", work)
        if status != 0 or not (inputs / "ref.v").is_file():
            print(f"{args.top}: FAIL, gatesyn ref exited with {status}, see {work / 'ref.log'}")
            return 1
        kinds = findings_summary(inputs / "findings.txt")
        if "stop" in kinds:
            print(f"{args.top}: FAIL, gatesyn ref wrote no reference")
            return 1

    # BOXES
    # A unit that synthesis built instead of boxing, or a box that one side lacks, fails before the proof.
    boxes = {}
    if args.blackbox:
        boxes = box_ports(inputs / "ref.v.boxes")
        problems = check_boxes(args.blackbox, boxes, {
            "reference": box_instances(inputs / "ref.v", boxes),
            "netlist": box_instances(inputs / "net.v", boxes),
        })
        modules = [line.split()[1].split("(")[0] for line in (inputs / "net.v").read_text(errors="replace").splitlines()
                   if line.startswith("module ")]
        if modules != [args.top]:
            problems.append(f"netlist: modules {' '.join(modules)}, not {args.top} alone")
        if problems:
            (work / "boxes.txt").write_text("\n".join(problems) + "\n")
            print(f"{args.top}: FAIL, black boxes do not match: " + "; ".join(problems[:4]))
            return 1
        (work / "boxes.txt").write_text("\n".join(sorted(boxes)) + "\n")

    # JOB
    if args.golden_netlist:
        job = ["input_paths: ['in/gold.v', 'in/net.v']"]
    else:
        job = [
            "input_paths:",
            "  - ['in/ref.v', 'in/ref.v.boxes']",
            "  - ['in/net.v', 'in/ref.v.boxes']",
        ]
    job += [
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        "liberty_files: [" + ", ".join(quoted(lib) for lib in args.lib) + "]",
        f"mode: {args.mode}",
        "golden_x: free",
        f"coarse_cells: {'false' if args.golden_netlist else 'true'}",
        "clock: ['clk_i']",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.wall}",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
    ]
    if args.rss:
        job.append(f"budget_rss_gb: {args.rss}")
    if hints:
        job.append("hints: [" + ", ".join(quoted(h) for h in hints) + "]")
    if args.ignore_cells:
        job.append("ignored_cells: [" + ", ".join(quoted(c) for c in args.ignore_cells) + "]")
    (work / "job.yaml").write_text("\n".join(job) + "\n")

    # PROOF
    # The tool keeps its own budget, and the margin here only catches a hang past it.
    start = time.monotonic()
    status = run([args.eqcheck, "--config", "job.yaml"], work / "eqcheck.out", work, timeout=args.wall + 600)
    seconds = time.monotonic() - start
    verdicts = [VERDICT.search(line) for line in (work / "eqcheck.out").read_text(errors="replace").splitlines()]
    verdicts = [v for v in verdicts if v]
    verdict = verdicts[-1].group(1) if verdicts else "none"
    result = {
        "top": args.top,
        "netlist": str(args.netlist),
        "netlist_sha256": sha256(inputs / "net.v"),
        "exit": status,
        "verdict": verdict,
        "mode": args.mode,
        "seconds": round(seconds),
        "findings": kinds,
        "hints": bool(hints),
        "claim": verdicts[-1].group(3).strip(" :") if verdicts else "",
        "boxes": sorted(boxes),
        "parameters": parameters,
    }
    if args.golden_netlist:
        result["golden_netlist"] = str(args.golden_netlist)
        result["golden_sha256"] = sha256(inputs / "gold.v")
    else:
        result["sources_sha256"] = sources
    (work / "result.json").write_text(json.dumps(result, indent=1) + "\n")
    (work / "result.txt").write_text(f"{args.top} exit {status} {verdict} {round(seconds)} s\n")

    # Only exit 0 with an EQUIVALENT verdict passes, so an undecided proof or a missing verdict fails.
    passed = status == 0 and verdict == "EQUIVALENT"
    word = "PASS" if passed else "FAIL"
    print(f"{args.top}: {word}, eqcheck exit {status}, verdict {verdict}, {round(seconds)} s")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
