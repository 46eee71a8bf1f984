#!/usr/bin/env python3
# ==============================================================================
# coverage_summary.py : line and branch coverage per file and per unit
# ==============================================================================
import fnmatch
import sys
from collections import defaultdict
from pathlib import Path

UNITS = ("link", "regs", "pileup", "window", "seed", "sort", "out", "map", "tag")


class Counts:
    def __init__(self):
        self.lines = 0
        self.lines_hit = 0
        self.branches = 0
        self.branches_hit = 0

    def add(self, other):
        self.lines += other.lines
        self.lines_hit += other.lines_hit
        self.branches += other.branches
        self.branches_hit += other.branches_hit

    @staticmethod
    def ratio(hit, total):
        return f"{hit} / {total} ({100.0 * hit / total:.1f} %)" if total else "0 / 0"

    def line_text(self):
        return self.ratio(self.lines_hit, self.lines)

    def branch_text(self):
        return self.ratio(self.branches_hit, self.branches)


# ------------------------------------------------------------------------------
# Inputs
# ------------------------------------------------------------------------------
def read_points(path):
    """Hit count of every line and branch point, summed over instances and builds.

    A point is keyed by its source position and kind only, so a unit seen both
    in its own testbench and under the top level is counted once.
    """
    points = defaultdict(int)
    with open(path, encoding="latin-1") as stream:
        for text in stream:
            if not text.startswith("C '"):
                continue
            key, hits = text[3:].rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
            if fields.get("t") in ("line", "branch"):
                position = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
                points[position] += int(hits)
    return points


def read_exclusions(path):
    """Each entry is a path pattern, an optional line range and point kind, and a reason."""
    entries = []
    if not Path(path).is_file():
        return entries
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        if len(fields) < 2:
            raise SystemExit(f"{path}:{number}: an exclusion needs a reason")
        target, reason = fields
        pattern, _, span = target.partition(":")
        span, _, kind = span.partition(":")
        first, last = 0, 1 << 30
        if span:
            first, _, last = span.partition("-")
            first = int(first)
            last = int(last) if last else first
        entries.append((pattern, first, last, kind, reason))
    return entries


def excluded(entries, source, line, kind):
    for pattern, first, last, only, _ in entries:
        if fnmatch.fnmatch(source, pattern) and first <= line <= last and only in ("", kind):
            return True
    return False


def check_exclusions(entries, points):
    """Warnings for line exclusions that match no point or a point that was hit.

    Either one means that the file has moved under its line numbers.
    """
    warnings = []
    for pattern, first, last, only, _ in entries:
        if first == 0:
            continue
        matched = [hits for (source, line, _, _, kind), hits in points.items()
                   if fnmatch.fnmatch(source, pattern) and first <= line <= last and only in ("", kind)]
        span = f"{pattern}:{first}-{last}" + (f":{only}" if only else "")
        if not matched:
            warnings.append(f"exclusion {span} matches no coverage point")
        elif any(matched):
            warnings.append(f"exclusion {span} covers a point that was hit")
    return warnings


def unit_of(source):
    name = Path(source).stem
    if name.startswith("pjt_"):
        name = name[4:]
    head = name.split("_")[0]
    return head if head in UNITS else "common"


def count(points, entries):
    """Counts per source file, leaving out excluded points."""
    files = defaultdict(Counts)
    for (source, line, _, kind, comment), hits in points.items():
        if excluded(entries, source, line, comment):
            continue
        counts = files[source]
        if kind == "line":
            counts.lines += 1
            counts.lines_hit += hits > 0
        else:
            counts.branches += 1
            counts.branches_hit += hits > 0
    return files


# ------------------------------------------------------------------------------
# Report
# ------------------------------------------------------------------------------
def table(title, rows):
    out = [f"| {title} | Lines hit / lines | Branches hit / branches |", "|---|---|---|"]
    for name, counts in rows:
        out.append(f"| {name} | {counts.line_text()} | {counts.branch_text()} |")
    return out


def run_rows(root, entries):
    rows = []
    for data in sorted((root / "run").glob("*/coverage.dat")):
        total = Counts()
        for counts in count(read_points(data), entries).values():
            total.add(counts)
        seconds = data.parent / "seconds"
        elapsed = seconds.read_text().strip() if seconds.is_file() else "?"
        rows.append((data.parent.name, total, elapsed))
    return rows


def main() -> int:
    root = Path(sys.argv[1])
    entries = read_exclusions(sys.argv[2])
    points = read_points(root / "merged.dat")
    files = count(points, entries)
    warnings = check_exclusions(entries, points)

    units = defaultdict(Counts)
    total = Counts()
    for source, counts in files.items():
        units[unit_of(source)].add(counts)
        total.add(counts)

    unit_order = [unit for unit in UNITS + ("common",) if unit in units]
    out = ["# Line and branch coverage", ""]
    out += ["Every test module runs on its own build with line coverage, and the coverage",
            "files are merged. A line is one of the line coverage points of Verilator, a",
            "block of statements, and a branch is one arm of an if, case or conditional",
            "operator. A point that is seen in several builds or instances is counted once",
            "and is hit when any of them hit it.", ""]
    out += ["## 1. Totals", ""]
    out += ["The design totals leave out the entries listed in section 5.", ""]
    out += table("Design", [("Total", total)]) + [""]
    out += ["## 2. Per unit", ""]
    out += ["Each file is counted in the unit that its name gives.", ""]
    out += table("Unit", [(unit, units[unit]) for unit in unit_order]) + [""]
    out += ["## 3. Per file", ""]
    out += ["Files are listed by unit, then by name.", ""]
    ordered = sorted(files, key=lambda source: (unit_order.index(unit_of(source)), source))
    out += table("File", [(source, files[source]) for source in ordered]) + [""]

    out += ["## 4. Per run", ""]
    out += ["Each run has its own coverage file, counted alone.", ""]
    out += ["| Run | Lines hit / lines | Branches hit / branches | Seconds |", "|---|---|---|---|"]
    for name, counts, elapsed in run_rows(root, entries):
        out.append(f"| {name} | {counts.line_text()} | {counts.branch_text()} | {elapsed} |")
    out += [""]

    out += ["## 5. Exclusions", ""]
    if entries:
        out += ["The following entries are left out of every count.", ""]
        out += ["| Entry | Reason |", "|---|---|"]
        for pattern, first, last, only, reason in entries:
            span = "" if first == 0 else f":{first}" + (f"-{last}" if last != first else "")
            span += f":{only}" if only else ""
            out.append(f"| {pattern}{span} | {reason} |")
    else:
        out += ["Nothing is left out."]
    out += [""]
    if warnings:
        out += ["The following exclusions no longer fit the sources.", ""]
        out += [f"- {warning}" for warning in warnings] + [""]
    (root / "summary.md").write_text("\n".join(out))

    width = max(len(unit) for unit in unit_order)
    for unit in unit_order:
        counts = units[unit]
        print(f"  {unit:<{width}}  lines {counts.line_text():<24} branches {counts.branch_text()}")
    for warning in warnings:
        print(f"warning: {warning}")
    print(f"coverage total: lines {total.line_text()}, branches {total.branch_text()}")
    print(f"summary in {root / 'summary.md'}, annotated sources in {root / 'annotated'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
