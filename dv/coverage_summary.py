#!/usr/bin/env python3
"""Merge coverage data and report line and branch coverage of every RTL file.

The runs are merged by verilator_coverage. Points of the same source statement
seen in different builds, hierarchies or parameterizations are then folded into
one point, so a line counts once whichever testbench reached it. The per-file
and total figures are verilator_coverage's own summaries of the folded data.
"""
import argparse
import pathlib
import re
import subprocess
import sys

SEP_KEY, SEP_VAL = "\x01", "\x02"
TARGET = 90.0


def parse_point(line):
    m = re.match(r"C '(.*)' (\d+)$", line)
    if not m:
        return None
    fields = {}
    for item in m.group(1).split(SEP_KEY):
        if item:
            key, _, value = item.partition(SEP_VAL)
            fields[key] = value
    return fields, int(m.group(2))


def key_of(fields):
    return "".join(f"{SEP_KEY}{k}{SEP_VAL}{v}" for k, v in fields.items())


def load_waivers(path, root):
    waivers = []
    if not path.exists():
        return waivers
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        m = re.match(r"(rtl/\S+\.sv):(\d+)(?:-(\d+))?\s+(\S.*)$", line)
        if not m or not (root / m.group(1)).exists():
            sys.exit(f"{path}:{number}: expected 'rtl/FILE.sv:LINE[-LINE] reason' naming an existing file")
        first = int(m.group(2))
        waivers.append((m.group(1), first, int(m.group(3) or first), m.group(4)))
    return waivers


def summary(tool, dat):
    out = subprocess.run([tool, dat], capture_output=True, text=True)
    figures = {}
    for kind in ("line", "branch"):
        m = re.search(rf"^\s*{kind}\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)", out.stdout, re.M)
        if out.returncode != 0 or not m:
            sys.exit(f"no {kind} summary from {tool} {dat}:\n{out.stdout}{out.stderr}")
        figures[kind] = (int(m.group(2)), int(m.group(3)))
    return figures


def pct(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=pathlib.Path, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--waivers", type=pathlib.Path, required=True)
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("dats", nargs="+")
    args = parser.parse_args()
    root = args.root.resolve()
    out = args.out
    (out / "files").mkdir(parents=True, exist_ok=True)

    # merge the runs
    merged = out / "merged.dat"
    run = subprocess.run([args.tool, "--write", str(merged)] + args.dats, capture_output=True, text=True)
    if run.returncode != 0:
        sys.exit(f"{args.tool} could not merge the runs:\n{run.stdout}{run.stderr}")

    # fold points onto source statements of rtl/
    waivers = load_waivers(args.waivers, root)
    folded, waived = {}, {}
    for line in merged.read_text(errors="replace").splitlines():
        if line.startswith("#") or not line.strip():
            continue
        parsed = parse_point(line)
        if parsed is None:
            sys.exit(f"unparsed line in {merged}: {line!r}")
        fields, count = parsed
        path = pathlib.Path(fields.get("f", ""))
        try:
            rel = (path if path.is_absolute() else root / path).resolve().relative_to(root)
        except ValueError:
            continue
        rel = rel.as_posix()
        if not rel.startswith("rtl/"):
            continue
        fields["f"] = rel
        fields.pop("h", None)
        fields["page"] = fields.get("page", "").split("/")[0]
        lineno = int(fields.get("l", "0"))
        reason = next((w for w in waivers if w[0] == rel and w[1] <= lineno <= w[2]), None)
        if reason:
            waived.setdefault(rel, set()).add((lineno, fields.get("n"), fields.get("o")))
            continue
        key = key_of(fields)
        folded[key] = folded.get(key, 0) + count

    by_file = {}
    for key, count in folded.items():
        rel = key.split(f"{SEP_KEY}f{SEP_VAL}", 1)[1].split(SEP_KEY, 1)[0]
        by_file.setdefault(rel, []).append(f"C '{key}' {count}")
    header = "# SystemC::Coverage-3"
    total_dat = out / "rtl.dat"
    total_dat.write_text("\n".join([header] + [f"C '{k}' {c}" for k, c in folded.items()]) + "\n")

    rows = {}
    for rel, points in sorted(by_file.items()):
        dat = out / "files" / (rel.replace("/", "_") + ".dat")
        dat.write_text("\n".join([header] + points) + "\n")
        rows[rel] = summary(args.tool, str(dat))
    total = summary(args.tool, str(total_dat))

    # annotated sources, for closure
    annotate = subprocess.run([args.tool, "--annotate", str(out / "annotated"), "--annotate-points", str(total_dat)],
                              capture_output=True, text=True, cwd=root)
    if annotate.returncode != 0:
        sys.exit(f"annotation failed:\n{annotate.stdout}{annotate.stderr}")

    # units: cel_<unit>*.sv, and the primitives together
    units = {}
    for rel, fig in rows.items():
        name = pathlib.Path(rel).stem
        unit = "prim" if rel.startswith("rtl/prim/") else name.split("_")[1] if name.count("_") else name
        agg = units.setdefault(unit, {"line": [0, 0], "branch": [0, 0]})
        for kind in ("line", "branch"):
            agg[kind][0] += fig[kind][0]
            agg[kind][1] += fig[kind][1]

    rtl_files = sorted(p.relative_to(root).as_posix() for p in (root / "rtl").rglob("*.sv"))
    unseen = [f for f in rtl_files if f not in rows]
    lines = []
    lines.append(f"Line and branch coverage of the RTL, target {TARGET:.0f}% each")
    lines.append("Lines are verilator_coverage's line points (statement blocks and case items),")
    lines.append("branches its if/else and ?: arms. Tests and models are not counted.")
    lines.append("")
    lines.append(f"{'unit':12s} {'lines':>16s} {'branches':>16s}")
    for unit, agg in sorted(units.items()):
        l_hit, l_all = agg["line"]
        b_hit, b_all = agg["branch"]
        lines.append(f"{unit:12s} {pct(l_hit, l_all):6.1f}% {l_hit:4d}/{l_all:<5d} {pct(b_hit, b_all):6.1f}% {b_hit:4d}/{b_all:<5d}")
    lines.append("")
    lines.append(f"{'file':32s} {'lines':>16s} {'branches':>16s}")
    for rel, fig in rows.items():
        l_hit, l_all = fig["line"]
        b_hit, b_all = fig["branch"]
        lines.append(f"{rel:32s} {pct(l_hit, l_all):6.1f}% {l_hit:4d}/{l_all:<5d} {pct(b_hit, b_all):6.1f}% {b_hit:4d}/{b_all:<5d}")
    for rel in unseen:
        lines.append(f"{rel:32s} no coverage points (no statements, or not built by any run)")
    l_hit, l_all = total["line"]
    b_hit, b_all = total["branch"]
    line_pct, branch_pct = pct(l_hit, l_all), pct(b_hit, b_all)
    lines.append("")
    lines.append(f"{'total':32s} {line_pct:6.1f}% {l_hit:4d}/{l_all:<5d} {branch_pct:6.1f}% {b_hit:4d}/{b_all:<5d}")
    lines.append("")
    if waivers:
        lines.append("Waived points:")
        for rel, first, last, reason in waivers:
            count = sum(1 for p in waived.get(rel, ()) if first <= p[0] <= last)
            lines.append(f"  {rel}:{first}-{last} ({count} points) {reason}")
    else:
        lines.append("Waived points: none")
    lines.append("Runs merged:")
    lines.extend(f"  {pathlib.Path(d).name}" for d in args.dats)
    passed = line_pct >= TARGET and branch_pct >= TARGET
    lines.append("")
    lines.append(f"RESULT {'PASS' if passed else 'FAIL'}: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, target {TARGET:.0f}%")
    text = "\n".join(lines) + "\n"
    (out / "summary.txt").write_text(text)
    print(text, end="")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
