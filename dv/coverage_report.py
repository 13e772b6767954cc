#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

COVER_FILE = "rtl/assert/gxa_cover_points.sv"


def flatten(list_file):
    for line in Path(list_file).read_text().splitlines():
        line = line.strip()
        if line.startswith("-f "):
            yield from flatten(line[3:])
        elif line:
            yield line


def read_table(path, columns):
    rows = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split("\t", columns - 1)
        if not line.strip() or line.startswith("#") or fields[0] == "file":
            continue
        if len(fields) != columns or not fields[-1].strip() or not Path(fields[0]).is_file():
            sys.exit(f"COVERAGE FAILED: {path} row {number} needs {columns} fields, "
                     f"an existing file and a reason: {line}")
        rows.append(fields)
    return rows


def read_info(path, problems):
    source = None
    for line in Path(path).read_text().splitlines():
        if line.startswith("SF:"):
            source = line[3:]
        elif re.fullmatch(r"DA:\d+,\d+", line):
            yield source, "DA", line[3:].split(",")
        elif re.fullmatch(r"BRDA:\d+,\d+,[^,]+,(\d+|-)", line):
            yield source, "BRDA", line[5:].split(",")
        elif not re.fullmatch(r"(TN:.*|LF:\d+|LH:\d+|BRF:\d+|BRH:\d+|end_of_record)", line):
            problems.append(f"unparsed line in {path}: {line}")


def percent(hit, total):
    return f"{100 * hit / total:5.1f}% {hit:6d}/{total:<6d}" if total else f"{'-':>6} {'':13}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", help="coverage folder with lines.info, branches.info and points.info")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.tsv")
    parser.add_argument("--no-points", default="dv/coverage_no_points.tsv")
    parser.add_argument("--design", default="rtl/gxa.f")
    args = parser.parse_args()
    out = Path(args.out)
    problems = []

    # EXCLUSIONS
    excluded = defaultdict(set)
    for file, lines, _ in read_table(args.exclusions, 3):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
        if not match:
            sys.exit(f"COVERAGE FAILED: {args.exclusions} has a bad line range {lines} for {file}")
        first = int(match[1])
        excluded[file].update(range(first, int(match[2] or first) + 1))
    no_points = {row[0] for row in read_table(args.no_points, 2)}

    # LINES AND BRANCHES
    # A line is hit when any instance hit it, and a branch is one arm at its
    # line. Only the design is measured, not the bound checkers.
    lines = defaultdict(int)
    branches = defaultdict(int)
    for report, kind in (("lines.info", "DA"), ("branches.info", "BRDA")):
        for file, record, fields in read_info(out / report, problems):
            if record != kind or not file.startswith("rtl/") or file.startswith("rtl/assert/"):
                continue
            if kind == "DA":
                lines[file, int(fields[0])] += int(fields[1])
            else:
                branches[file, int(fields[0]), fields[1], fields[2]] += 0 if fields[3] == "-" else int(fields[3])

    totals = defaultdict(lambda: [0, 0, 0, 0])
    uncovered = []
    reached = []
    excluded_count = [0, 0]
    for column, points in ((0, lines), (2, branches)):
        for key, count in sorted(points.items()):
            file, line = key[0], key[1]
            if line in excluded[file]:
                excluded_count[column // 2] += 1
                if count:
                    reached.append(f"{file}:{line}")
                continue
            totals[file][column] += count > 0
            totals[file][column + 1] += 1
            if not count:
                uncovered.append(f"{file}:{line} {'line' if column == 0 else 'branch ' + key[3]}")
    (out / "uncovered.txt").write_text("".join(f"{row}\n" for row in uncovered))

    table = [f"{'file':<40} {'lines':<21} {'branches':<21}"]
    below = []
    for file, (line_hit, line_total, branch_hit, branch_total) in sorted(totals.items()):
        row = f"{file:<40} {percent(line_hit, line_total)} {percent(branch_hit, branch_total)}"
        table.append(row)
        if 100 * line_hit < args.target * line_total or 100 * branch_hit < args.target * branch_total:
            below.append(row)
    line_hit, line_total, branch_hit, branch_total = (sum(t[i] for t in totals.values()) for i in range(4))
    total_row = f"{'total':<40} {percent(line_hit, line_total)} {percent(branch_hit, branch_total)}"
    table.append(total_row)
    (out / "table.txt").write_text("\n".join(table) + "\n")
    if not line_total or not branch_total:
        problems.append("no line or branch of rtl/ was counted")
    elif 100 * line_hit < args.target * line_total or 100 * branch_hit < args.target * branch_total:
        problems.append(f"total below {args.target:g}%")
    if reached:
        problems.append(f"excluded lines or branches were reached: {' '.join(sorted(set(reached)))}")

    # DESIGN FILES
    # A file that holds only instances and wires has no point to count, so it
    # must have been read by a built model instead.
    read = set()
    for model in out.glob("*/model"):
        read.update(flatten(model.parent / "files.f"))
    for file in sorted(set(flatten(args.design))):
        if not file.startswith("rtl/") or not re.search(r"^\s*module\s", Path(file).read_text(), re.M):
            continue
        if file in totals:
            if file in no_points:
                problems.append(f"{file} is in {args.no_points} but has coverage points")
        elif file not in no_points:
            problems.append(f"no data for {file}: no test elaborated it")
        elif file not in read:
            problems.append(f"no data for {file}: no built model read it")

    # COVER POINTS
    # Each instance of a user point is a record named after it, repeated on
    # every line that the point spans, so only its first line is counted.
    # Hits are summed over every instance and every test. A point with a
    # single instance has no named record, so its count goes to the label above.
    labels = [(number, match[1]) for number, text in enumerate(Path(COVER_FILE).read_text().splitlines(), 1)
              if (match := re.match(r"\s*(cp_\w+)\s*:", text))]
    if not labels:
        problems.append(f"no cover point found in {COVER_FILE}")
    named = defaultdict(lambda: defaultdict(int))
    single = {}
    for file, record, fields in read_info(out / "points.info", problems):
        if file != COVER_FILE:
            continue
        if record == "BRDA":
            named[fields[2]][int(fields[0])] += 0 if fields[3] == "-" else int(fields[3])
        else:
            single[int(fields[0])] = int(fields[1])
    hits = {name: counts[min(counts)] for name, counts in named.items()}
    named_lines = {line for counts in named.values() for line in counts}
    for line, count in sorted(single.items()):
        owner = [name for number, name in labels if number <= line]
        if line in named_lines or not owner or owner[-1] in hits:
            continue
        hits[owner[-1]] = count
    points = []
    for _, name in labels:
        if name not in hits:
            points.append(f"  {name:<32} UNMET, not elaborated by any test")
        elif not hits[name]:
            points.append(f"  {name:<32} UNMET, 0 hits")
        else:
            points.append(f"  {name:<32} {hits[name]}")
    (out / "cover_points.txt").write_text("\n".join(points) + "\n")
    unmet = [row for row in points if "UNMET" in row]
    if unmet:
        problems.append(f"{len(unmet)} cover points unmet")

    # SUMMARY
    print(f"per file: {out / 'table.txt'}, missed lines and branches: {out / 'uncovered.txt'}")
    print(f"excluded by {args.exclusions}: {excluded_count[0]} lines, {excluded_count[1]} branches")
    if below:
        print(f"files below {args.target:g}%:")
        print("\n".join(below))
    print("\n".join(unmet + [total_row]))
    print(f"cover points: {len(labels) - len(unmet)} of {len(labels)} hit")
    if problems:
        print("\n".join(problems))
        print(f"COVERAGE FAILED: {len(problems)} problems above")
        return 1
    print("COVERAGE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
