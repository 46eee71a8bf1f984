#!/usr/bin/env python3
# ==============================================================================
# coverage_summary.py : coverage summary and gate over lines and cover points
# ==============================================================================
import argparse
import fnmatch
import glob
import hashlib
import os
import re
import sys
from collections import defaultdict
from pathlib import Path

UNITS = ("link", "regs", "pileup", "window", "seed", "sort", "out", "map", "tag")
ANCHOR_LENGTH = 12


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
    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    @staticmethod
    def ratio(hit, total):
        return f"{hit} / {total} ({Counts.percent(hit, total):.1f} %)" if total else "0 / 0"

    def line_percent(self):
        return self.percent(self.lines_hit, self.lines)

    def branch_percent(self):
        return self.percent(self.branches_hit, self.branches)

    def line_text(self):
        return self.ratio(self.lines_hit, self.lines)

    def branch_text(self):
        return self.ratio(self.branches_hit, self.branches)


def source_name(path):
    """Repository-relative form of a path as the builds recorded it."""
    path = os.path.normpath(path)
    if os.path.isabs(path):
        try:
            path = os.path.relpath(path)
        except ValueError:
            pass
    return path


def outside(source):
    """A source outside the repository, such as the simulator's own library."""
    return os.path.isabs(source) or source.split(os.sep)[0] == ".."


# ------------------------------------------------------------------------------
# Coverage data
# ------------------------------------------------------------------------------
def read_data(path):
    """Line and branch points, and cover points, summed over instances and builds.

    A line or branch point is keyed by its source position and kind only, so a
    unit seen both in its own testbench and under the top level is counted
    once. A cover point is keyed by its file and name: a cover property by its
    label, a covergroup bin by covergroup, coverpoint and bin.
    """
    points = defaultdict(int)
    covers = defaultdict(int)
    foreign = set()
    with open(path, encoding="latin-1") as stream:
        for number, text in enumerate(stream, 1):
            if not text.startswith("C '"):
                continue
            try:
                key, hits = text[3:].rstrip().rsplit("' ", 1)
                fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
                kind = fields["t"]
                source = source_name(fields["f"])
                if kind in ("line", "branch") and outside(source):
                    foreign.add(source)
                elif kind in ("line", "branch"):
                    position = (source, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
                    points[position] += int(hits)
                elif kind == "user":
                    covers[(source, fields["o"])] += int(hits)
                elif kind == "covergroup":
                    covers[(source, fields["h"])] += int(hits)
            except (KeyError, ValueError) as error:
                raise SystemExit(f"{path}:{number}: unreadable coverage point ({error})")
    return points, covers, foreign


def braced(text, start):
    """Text between the brace at start and its match."""
    depth = 0
    for index in range(start, len(text)):
        depth += {"{": 1, "}": -1}.get(text[index], 0)
        if depth == 0:
            return text[start + 1:index]
    raise SystemExit("unbalanced braces in a covergroup")


def declared_covers(patterns):
    """Cover properties and covergroup bins written in the checker sources."""
    label = re.compile(r"^\s*(cov_\w+)\s*:\s*(cover\s+property\b.*)?$")
    declared = {}
    files = sorted({name for pattern in patterns for name in glob.glob(pattern)})
    if not files:
        raise SystemExit(f"no checker sources match {' '.join(patterns)}")
    for name in files:
        lines = Path(name).read_text().splitlines()
        for index, text in enumerate(lines):
            match = label.match(text)
            if not match:
                continue
            following = lines[index + 1] if index + 1 < len(lines) else ""
            if match.group(2) or re.match(r"^\s*cover\s+property\b", following):
                declared[(source_name(name), match.group(1))] = index + 1
        text = "\n".join(lines)
        for group in re.finditer(r"\bcovergroup\s+(\w+)\b(.*?)\bendgroup\b", text, re.S):
            line = text[:group.start()].count("\n") + 1
            for point in re.finditer(r"\b(\w+)\s*:\s*coverpoint\b[^{;]*\{", group.group(2)):
                body = braced(group.group(2), point.end() - 1)
                for bin_name in re.findall(r"\bbins\s+(\w+)\s*=", body):
                    declared[(source_name(name), f"{group.group(1)}.{point.group(1)}.{bin_name}")] = line
    return declared


# ------------------------------------------------------------------------------
# Test plan
# ------------------------------------------------------------------------------
def read_plan(path):
    """Rows of the plan's simple tables that name cover points.

    Each row gives its feature, test and cover point. A plan entry naming a
    covergroup stands for all of its bins.
    """
    rows = {}
    lines = Path(path).read_text().splitlines()
    border = re.compile(r"^=+( +=+)+$")
    index = 0
    while index < len(lines):
        if not border.match(lines[index]):
            index += 1
            continue
        spans = [match.span() for match in re.finditer(r"=+", lines[index])]
        end = index + 1
        while end < len(lines) and not border.match(lines[end]):
            end += 1
        body_start = end + 1
        body_end = body_start
        while body_end < len(lines) and not border.match(lines[body_end]):
            body_end += 1
        cells = []
        for text in lines[body_start:body_end]:
            if not text.strip():
                continue
            values = [text[start:(spans[number + 1][0] if number + 1 < len(spans) else None)].strip()
                      for number, (start, _) in enumerate(spans)]
            if values[0] or not cells:
                cells.append(values)
            else:
                cells[-1] = [" ".join(filter(None, (old, new))) for old, new in zip(cells[-1], values)]
        for values in cells:
            names = re.findall(r"\b(?:cov|cg)_[\w.]+", values[-1])
            for name in names:
                rows[name.rstrip(".")] = (values[0], values[1] if len(values) > 2 else "")
        index = body_end + 1
    if not rows:
        raise SystemExit(f"{path}: no cover points found in its tables")
    return rows


def plan_row(plan, name):
    if name in plan:
        return plan[name]
    for entry, row in plan.items():
        if name.startswith(entry + "."):
            return row
    return None


# ------------------------------------------------------------------------------
# Exclusions
# ------------------------------------------------------------------------------
class Exclusion:
    def __init__(self, pattern, first, last, kind, anchor, reason):
        self.pattern = pattern
        self.first = first
        self.last = last
        self.kind = kind
        self.anchor = anchor
        self.reason = reason

    def span(self):
        text = "" if self.first == 0 else f":{self.first}" + (f"-{self.last}" if self.last != self.first else "")
        return self.pattern + text + (f":{self.kind}" if self.kind else "")


def span_anchor(lines):
    """Hash of the excluded lines with surrounding blanks removed."""
    text = "\n".join(line.strip() for line in lines)
    return hashlib.sha1(text.encode()).hexdigest()[:ANCHOR_LENGTH]


def read_exclusions(path):
    """Each entry is a path pattern, an optional line range and point kind, and a reason.

    An entry with a line range also carries the anchor @HASH of the lines it
    excludes, so that an entry left behind by an edit of its file is found.
    """
    entries = []
    if not Path(path).is_file():
        raise SystemExit(f"{path}: exclusion list not found")
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        if len(fields) < 2:
            raise SystemExit(f"{path}:{number}: an exclusion needs a reason")
        target, rest = fields
        anchor = ""
        if rest.startswith("@"):
            anchor, _, rest = rest.partition(" ")
            anchor = anchor[1:]
            rest = rest.strip()
        if not rest:
            raise SystemExit(f"{path}:{number}: an exclusion needs a reason")
        pattern, _, span = target.partition(":")
        span, _, kind = span.partition(":")
        first, last = 0, 1 << 30
        if span:
            first, _, last = span.partition("-")
            first = int(first)
            last = int(last) if last else first
        entries.append(Exclusion(pattern, first, last, kind, anchor, rest))
    return entries


def excluded(entries, source, line, kind):
    for entry in entries:
        if fnmatch.fnmatch(source, entry.pattern) and entry.first <= line <= entry.last \
                and entry.kind in ("", kind):
            return True
    return False


def check_exclusions(entries, points):
    """Faults of exclusions that no longer fit their sources.

    A line range must lie in its file and match its anchor, and it must match
    at least one point and no point that was hit. A pattern must match a point.
    """
    faults = []
    for entry in entries:
        matched = [hits for (source, line, _, _, kind), hits in points.items()
                   if fnmatch.fnmatch(source, entry.pattern) and entry.first <= line <= entry.last
                   and entry.kind in ("", kind)]
        if entry.first == 0:
            if not matched:
                faults.append(f"exclusion {entry.span()} matches no coverage point")
            continue
        files = [name for name in glob.glob(entry.pattern) if Path(name).is_file()]
        if len(files) != 1:
            faults.append(f"exclusion {entry.span()} names {len(files)} files, not one")
            continue
        lines = Path(files[0]).read_text().splitlines()
        if entry.first < 1 or entry.last > len(lines) or entry.first > entry.last:
            faults.append(f"exclusion {entry.span()} lies outside the {len(lines)} lines of its file")
            continue
        anchor = span_anchor(lines[entry.first - 1:entry.last])
        if entry.anchor != anchor:
            faults.append(f"exclusion {entry.span()} has anchor @{entry.anchor or 'none'}, its lines "
                          f"give @{anchor} (first line now: {lines[entry.first - 1].strip()})")
        if not matched:
            faults.append(f"exclusion {entry.span()} matches no coverage point")
        elif any(matched):
            faults.append(f"exclusion {entry.span()} covers a point that was hit")
    return faults


# ------------------------------------------------------------------------------
# Counting
# ------------------------------------------------------------------------------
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


def cover_table(declared, recorded):
    """Count of every cover point, declared or recorded, with its checker file."""
    table = {}
    for (source, name), hits in recorded.items():
        table[(source, name)] = hits
    for key in declared:
        table.setdefault(key, None)
    return table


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
        points, _, _ = read_data(data)
        for counts in count(points, entries).values():
            total.add(counts)
        seconds = data.parent / "seconds"
        elapsed = seconds.read_text().strip() if seconds.is_file() else "?"
        rows.append((data.parent.name, total, elapsed))
    return rows


def main() -> int:
    parser = argparse.ArgumentParser(description="Coverage summary and gate")
    parser.add_argument("root", type=Path)
    parser.add_argument("exclusions")
    parser.add_argument("--plan", required=True)
    parser.add_argument("--checkers", action="append", required=True)
    parser.add_argument("--line-min", type=float, required=True)
    parser.add_argument("--branch-min", type=float, required=True)
    args = parser.parse_args()

    root = args.root
    entries = read_exclusions(args.exclusions)
    points, recorded, foreign = read_data(root / "merged.dat")
    files = count(points, entries)
    faults = check_exclusions(entries, points)
    declared = declared_covers(args.checkers)
    plan = read_plan(args.plan)
    covers = cover_table(declared, recorded)

    units = defaultdict(Counts)
    total = Counts()
    for source, counts in files.items():
        units[unit_of(source)].add(counts)
        total.add(counts)

    # Gate
    failures = []
    if total.line_percent() < args.line_min:
        failures.append(f"line coverage {total.line_percent():.1f} % is below {args.line_min:.0f} %")
    if total.branch_percent() < args.branch_min:
        failures.append(f"branch coverage {total.branch_percent():.1f} % is below {args.branch_min:.0f} %")
    unhit = sorted(key for key, hits in covers.items() if not hits)
    if unhit:
        failures.append(f"{len(unhit)} of {len(covers)} cover points unhit")
    unplanned = sorted(name for _, name in covers if plan_row(plan, name) is None)
    if unplanned:
        failures.append(f"{len(unplanned)} cover points missing from the test plan")
    stale = sorted(name for name in plan
                   if not any(point == name or point.startswith(name + ".") for _, point in covers))
    if stale:
        failures.append(f"{len(stale)} test plan entries name no cover point")
    if faults:
        failures.append(f"{len(faults)} exclusions no longer fit their sources")

    unit_order = [unit for unit in UNITS + ("common",) if unit in units]
    out = ["# Coverage summary", ""]
    out += ["Every test module runs on its own build with line and user coverage, and",
            "the coverage files are merged. A line is one of the line coverage points of",
            "Verilator, a block of statements, and a branch is one arm of an if, case or",
            "conditional operator. A point that is seen in several builds or instances is",
            "counted once and is hit when any of them hit it. A cover point is a cover",
            "property or covergroup bin of a bound checker, and its count is summed over",
            "every instance and build.", ""]
    out += ["## 1. Totals", ""]
    if foreign:
        out += ["Lines and branches of files outside the repository are not counted: "
                + ", ".join(f"`{source}`" for source in sorted(foreign)) + ".", ""]
    out += [f"The design totals leave out the entries listed in section 7. The gate asks for "
            f"{args.line_min:.0f} % of lines, {args.branch_min:.0f} % of branches and every cover point hit.", ""]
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

    out += ["## 5. Cover points", ""]
    out += ["Every cover point of the checkers is listed with its count. A point that no",
            "build recorded counts as zero.", ""]
    out += ["| Checker | Cover point | Count | Feature |", "|---|---|---|---|"]
    for (source, name), hits in sorted(covers.items()):
        row = plan_row(plan, name)
        shown = "not recorded" if hits is None else str(hits)
        out.append(f"| {Path(source).stem} | {name} | {shown} | {row[0] if row else 'not in the test plan'} |")
    out += [""]

    out += ["## 6. Unhit cover points", ""]
    if unhit:
        out += ["The following cover points were not hit, each with its feature and test.", ""]
        out += ["| Cover point | Feature | Test |", "|---|---|---|"]
        for source, name in unhit:
            row = plan_row(plan, name) or ("not in the test plan", "")
            out.append(f"| {name} | {row[0]} | {row[1]} |")
    else:
        out += ["Every cover point was hit."]
    out += [""]

    out += ["## 7. Exclusions", ""]
    if entries:
        out += ["The following entries are left out of the line and branch counts.", ""]
        out += ["| Entry | Anchor | Reason |", "|---|---|---|"]
        for entry in entries:
            out.append(f"| {entry.span()} | {entry.anchor} | {entry.reason} |")
    else:
        out += ["Nothing is left out."]
    out += [""]
    if faults:
        out += ["The following exclusions no longer fit the sources.", ""]
        out += [f"- {fault}" for fault in faults] + [""]

    out += ["## 8. Gate", ""]
    if failures:
        out += ["The gate fails for the following reasons.", ""]
        out += [f"- {failure}" for failure in failures]
    else:
        out += ["The gate passes."]
    out += [""]
    (root / "summary.md").write_text("\n".join(out))

    width = max(len(unit) for unit in unit_order)
    for unit in unit_order:
        counts = units[unit]
        print(f"  {unit:<{width}}  lines {counts.line_text():<24} branches {counts.branch_text()}")
    hit_count = sum(1 for hits in covers.values() if hits)
    print(f"coverage total: lines {total.line_text()}, branches {total.branch_text()}, "
          f"cover points {hit_count} / {len(covers)}")
    for source, name in unhit:
        row = plan_row(plan, name)
        print(f"unhit: {name} ({row[0] if row else 'not in the test plan'})")
    for name in unplanned:
        print(f"error: cover point {name} is missing from {args.plan}")
    for name in stale:
        print(f"error: {args.plan} names {name}, which no checker holds")
    for fault in faults:
        print(f"error: {fault}")
    print(f"summary in {root / 'summary.md'}, annotated sources in {root / 'annotated'}")
    if failures:
        print("coverage gate failed: " + "; ".join(failures))
        return 1
    print("coverage gate passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
