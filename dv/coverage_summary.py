#!/usr/bin/env python3
"""Merge coverage data, report line and branch coverage per unit and the cover points.

The runs are merged by verilator_coverage. Points of the same source statement
seen in different builds, hierarchies or parameterizations are then folded into
one point, so a line counts once whichever testbench reached it. The per-file,
per-unit and total figures are verilator_coverage's own summaries of the folded
data. Covergroup bins are read from the same merged data.
"""
import argparse
import fnmatch
import pathlib
import re
import subprocess
import sys

SEP_KEY, SEP_VAL = "\x01", "\x02"
TARGET = 90.0
UNITS = ("shake", "sample", "arith", "mat", "tree", "pack", "seq", "jobq", "dma", "keys", "csr")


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
    """Line exclusions and cover holes of the waiver file.

    A line exclusion is 'rtl/FILE.sv:LINE[-LINE] reason', followed by 'first: TEXT' and, for more
    than one line, 'last: TEXT', the text of its first and last line. An exclusion whose lines no
    longer hold that text ends the run, so an edit above it cannot move it onto other logic.
    A cover hole is 'cover GROUP.POINT.BIN reason'.
    """
    waivers, holes = [], []
    if not path.exists():
        sys.exit(f"{path} is missing")
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        m = re.match(r"(first|last):\s*(\S.*)$", line)
        if m:
            if current is None or m.group(1) in current["text"]:
                sys.exit(f"{path}:{number}: '{m.group(1)}:' belongs once under a line exclusion")
            current["text"][m.group(1)] = m.group(2).strip()
            continue
        current = None
        m = re.match(r"cover\s+(\S+)\s+(\S.*)$", line)
        if m:
            holes.append([m.group(1), m.group(2), 0])
            continue
        m = re.match(r"(rtl/\S+\.sv):(\d+)(?:-(\d+))?\s+(\S.*)$", line)
        if not m or not (root / m.group(1)).exists():
            sys.exit(f"{path}:{number}: expected 'rtl/FILE.sv:LINE[-LINE] reason' naming an existing file, "
                     "'first: TEXT', 'last: TEXT', or 'cover GROUP.POINT.BIN reason'")
        first = int(m.group(2))
        current = {"at": f"{path.name}:{number}", "file": m.group(1), "first": first,
                   "last": int(m.group(3) or first), "reason": m.group(4), "text": {}}
        if current["last"] < first:
            sys.exit(f"{path}:{number}: range {first}-{current['last']} runs backwards")
        waivers.append(current)
    stale = [msg for msg in (check_text(w, root) for w in waivers) if msg]
    if stale:
        sys.exit("\n".join(stale) + f"\n{len(stale)} of {len(waivers)} line exclusions of {path.name} "
                 "no longer hold their text")
    return waivers, holes


def check_text(waiver, root):
    """None if the exclusion's first and last lines hold its recorded text, else the message."""
    name = f"{waiver['at']}: exclusion {waiver['file']}:{waiver['first']}-{waiver['last']} ({waiver['reason']})"
    ends = ("first",) if waiver["first"] == waiver["last"] else ("first", "last")
    if sorted(waiver["text"]) != sorted(ends):
        need = "'first: TEXT' and 'last: TEXT'" if len(ends) == 2 else "'first: TEXT' alone"
        return f"{name}: record the text of its first and last line as {need}"
    source = [line.strip() for line in (root / waiver["file"]).read_text(errors="replace").splitlines()]
    wrong = []
    for end in ends:
        number = waiver[end]
        found = source[number - 1] if number <= len(source) else None
        if found != waiver["text"][end]:
            shown = "nothing, past the end of the file" if found is None else repr(found)
            wrong.append(f"  line {number} should hold {waiver['text'][end]!r} and holds {shown}")
    if not wrong:
        return None

    # where the recorded text lies now
    span = waiver["last"] - waiver["first"]
    first_text = waiver["text"]["first"]
    last_text = waiver["text"].get("last", first_text)
    starts = [i + 1 for i, line in enumerate(source) if line == first_text]
    moved = [i for i in starts if i + span <= len(source) and source[i + span - 1] == last_text]
    if moved:
        where = "  the recorded text now lies at " + ", ".join(f"{waiver['file']}:{i}-{i + span}" for i in moved)
    elif starts:
        places = []
        for i in starts:
            end = next((j + 1 for j in range(i, len(source)) if source[j] == last_text), None)
            places.append(f"line {i}" + (f" (the last line's text next at line {end})" if end and span else ""))
        where = "  the first line's text now lies at " + ", ".join(places)
    else:
        where = f"  the first line's text is nowhere in {waiver['file']}"
    return "\n".join([name] + wrong + [where])


def point_lines(fields):
    """The source lines a point stands for: its line list (S), else its own line."""
    spans = fields.get("S", "")
    if not spans:
        return [int(fields.get("l", "0"))]
    lines = []
    for span in spans.split(","):
        m = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
        if not m:
            sys.exit(f"unparsed line list {spans!r} of point {fields}")
        lines.extend(range(int(m.group(1)), int(m.group(2) or m.group(1)) + 1))
    return lines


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
    parser.add_argument("--out", type=pathlib.Path)
    parser.add_argument("--waivers", type=pathlib.Path, required=True)
    parser.add_argument("--check-waivers", action="store_true",
                        help="check the line exclusions against the RTL and stop, with no coverage data")
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("dats", nargs="*")
    args = parser.parse_args()
    root = args.root.resolve()
    waivers, holes = load_waivers(args.waivers, root)
    if args.check_waivers:
        print(f"{len(waivers)} line exclusions of {args.waivers.name} hold their recorded text")
        return 0
    if args.out is None or not args.dats:
        parser.error("--out and the coverage data are needed unless --check-waivers is given")
    out = args.out
    (out / "files").mkdir(parents=True, exist_ok=True)

    # merge the runs; a run that left no data is a failure, the rest still count
    missing = [d for d in args.dats if not pathlib.Path(d).exists()]
    dats = [d for d in args.dats if d not in missing]
    if not dats:
        sys.exit("no coverage data from any run")
    merged = out / "merged.dat"
    run = subprocess.run([args.tool, "--write", str(merged)] + dats, capture_output=True, text=True)
    if run.returncode != 0:
        sys.exit(f"{args.tool} could not merge the runs:\n{run.stdout}{run.stderr}")

    # fold points onto source statements of rtl/; a point is excluded when
    # every line it stands for lies in one exclusion's range
    folded, waived, bins = {}, {}, {}
    for line in merged.read_text(errors="replace").splitlines():
        if line.startswith("#") or not line.strip():
            continue
        parsed = parse_point(line)
        if parsed is None:
            sys.exit(f"unparsed line in {merged}: {line!r}")
        fields, count = parsed
        if fields.get("page", "").startswith("v_covergroup"):
            name = fields.get("h", "")
            if not name:
                sys.exit(f"covergroup point without a name in {merged}: {line!r}")
            bins[name] = bins.get(name, 0) + count
            continue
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
        covered = point_lines(fields)
        index = next((i for i, w in enumerate(waivers)
                      if w["file"] == rel and all(w["first"] <= n <= w["last"] for n in covered)), None)
        if index is not None:
            waived.setdefault(index, set()).add((fields.get("l"), fields.get("n"), fields.get("o")))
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

    # units: rtl/cel_<unit>*.sv; the primitives, the top and the packages count in the total only
    units = {}
    for rel, fig in rows.items():
        name = pathlib.Path(rel).stem
        unit = "prim" if rel.startswith("rtl/prim/") else name.split("_")[1] if name.count("_") else name
        agg = units.setdefault(unit, {"line": [0, 0], "branch": [0, 0]})
        for kind in ("line", "branch"):
            agg[kind][0] += fig[kind][0]
            agg[kind][1] += fig[kind][1]

    def row(label, line, branch, width):
        return (f"{label:{width}s} {pct(*line):6.1f}% {line[0]:5d}/{line[1]:<5d} "
                f"{pct(*branch):6.1f}% {branch[0]:5d}/{branch[1]:<5d}")

    rtl_files = sorted(p.relative_to(root).as_posix() for p in (root / "rtl").rglob("*.sv"))
    unseen = [f for f in rtl_files if f not in rows]
    failures = []
    lines = []
    lines.append(f"Line and branch coverage of the RTL, target {TARGET:.0f}% each for every unit")
    lines.append("Lines are verilator_coverage's line points (statement blocks and case items),")
    lines.append("branches its if/else and ?: arms. Tests and models are not counted.")
    lines.append("")
    lines.append(f"{'unit':12s} {'lines':>17s} {'branches':>17s}")
    for unit in UNITS:
        agg = units.get(unit)
        if agg is None or agg["line"][1] == 0:
            lines.append(f"{unit:12s} no coverage points")
            failures.append(f"unit {unit} has no coverage points")
            continue
        verdict = ""
        if pct(*agg["line"]) < TARGET or pct(*agg["branch"]) < TARGET:
            verdict = "  below target"
            failures.append(f"unit {unit} below {TARGET:.0f}%")
        lines.append(row(unit, agg["line"], agg["branch"], 12) + verdict)
    for unit, agg in sorted(units.items()):
        if unit not in UNITS:
            lines.append(row(unit, agg["line"], agg["branch"], 12) + "  (total only)")
    lines.append("")
    lines.append(f"{'file':32s} {'lines':>17s} {'branches':>17s}")
    for rel, fig in rows.items():
        lines.append(row(rel, fig["line"], fig["branch"], 32))
    for rel in unseen:
        lines.append(f"{rel:32s} no coverage points (no statements, or not built by any run)")
    lines.append("")
    lines.append(row("total", total["line"], total["branch"], 32))
    lines.append("")
    if waivers:
        lines.append("Excluded points:")
        for index, w in enumerate(waivers):
            count = len(waived.get(index, ()))
            lines.append(f"  {w['file']}:{w['first']}-{w['last']} ({count} points) {w['reason']}")
    else:
        lines.append("Excluded points: none")

    # covergroup bins: every bin hit, or a hole listed with its reason
    cover = []
    if not bins:
        failures.append("no covergroup points in the merged data")
    groups = {}
    for name in sorted(bins):
        groups.setdefault(".".join(name.split(".")[:2]), []).append(name)
    unlisted = []
    for group, names in groups.items():
        hit = sum(1 for n in names if bins[n] > 0)
        cover.append(f"{group}: {hit} of {len(names)} bins hit")
        for n in names:
            if bins[n] > 0:
                cover.append(f"  hit   {n} ({bins[n]})")
                continue
            listed = next((h for h in holes if fnmatch.fnmatchcase(n, h[0])), None)
            if listed:
                listed[2] += 1
                cover.append(f"  hole  {n}: {listed[1]}")
            else:
                cover.append(f"  HOLE  {n}: not listed")
                unlisted.append(n)
    for pattern, reason, used in holes:
        if not used:
            failures.append(f"listed hole {pattern} matches no hole, remove it from the list")
    if unlisted:
        failures.append(f"{len(unlisted)} covergroup holes neither hit nor listed")
    (out / "cover.txt").write_text("\n".join(cover) + "\n")

    lines.append(f"Runs merged ({len(dats)}):")
    lines.extend(f"  {pathlib.Path(d).name}" for d in dats)
    for d in missing:
        lines.append(f"  {pathlib.Path(d).name} MISSING")
        failures.append(f"run {pathlib.Path(d).stem} left no coverage data (see its log)")
    lines.append("")
    lines.append("Cover points (every bin in cover.txt):")
    lines.extend(c for c in cover if not c.startswith("  hit"))
    lines.append("")
    lines.extend(f"FAIL: {f}" for f in failures)
    l_pct, b_pct = pct(*total["line"]), pct(*total["branch"])
    lines.append(f"RESULT {'FAIL' if failures else 'PASS'}: total lines {l_pct:.1f}%, branches {b_pct:.1f}%, "
                 f"every unit at {TARGET:.0f}% or more: {'no' if any('unit' in f for f in failures) else 'yes'}, "
                 f"cover holes not listed: {len(unlisted)}")
    text = "\n".join(lines) + "\n"
    (out / "summary.txt").write_text(text)
    print(text, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
