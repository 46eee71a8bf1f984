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

# Classifier files carry this prefix. Files that both designs use, such as the
# crossing timer, are counted under the jet processor.
BDT_PREFIX = "pjt_bdt_"
BDT_UNITS = ("input", "merge", "feature", "engine", "score", "regs", "out")
BDT_UNIT_ALIASES = {"mass": "feature"}
BDT_RUN_PREFIX = "bdt_"

# Correlator files and runs carry these prefixes. The shared files that it
# builds, such as the crossing timer and the cluster receiver, stay with the
# design that brought them.
PF_PREFIX = "pjt_pf_"
PF_UNITS = ("input", "vertex", "link", "puppi", "sort", "out", "regs")
PF_UNIT_ALIASES = {"recip": "link"}
PF_RUN_PREFIX = "pf_"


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


def classifier_file(source):
    return Path(source).name.startswith(BDT_PREFIX)


def classifier_run(name):
    return name.startswith(BDT_RUN_PREFIX)


def correlator_file(source):
    return Path(source).name.startswith(PF_PREFIX)


def correlator_run(name):
    return name.startswith(PF_RUN_PREFIX)


def design_of(source):
    return "bdt" if classifier_file(source) else "pf" if correlator_file(source) else "jet"


def design_of_run(name):
    return "bdt" if classifier_run(name) else "pf" if correlator_run(name) else "jet"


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
def read_plan(path, sections):
    """Rows of the plan's simple tables that name cover points.

    Each row gives its feature, test and cover point. A plan entry naming a
    covergroup stands for all of its bins. The rows of each top-level section
    whose title holds one of the given texts are returned apart from the
    others, in the order of the texts.
    """
    rows = {}
    section_rows = [{} for _ in sections]
    lines = Path(path).read_text().splitlines()
    border = re.compile(r"^=+( +=+)+$")
    underline = re.compile(r"^=+$")
    title = ""
    index = 0
    while index < len(lines):
        if not border.match(lines[index]):
            following = lines[index + 1] if index + 1 < len(lines) else ""
            if lines[index].strip() and not underline.match(lines[index]) and underline.match(following):
                title = lines[index].strip()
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
        target = next((found for text, found in zip(sections, section_rows) if text and text in title), rows)
        for values in cells:
            names = re.findall(r"\b(?:cov|cg)_[\w.]+", values[-1])
            for name in names:
                target[name.rstrip(".")] = (values[0], values[1] if len(values) > 2 else "")
        index = body_end + 1
    if not rows:
        raise SystemExit(f"{path}: no cover points found in its tables")
    return rows, *section_rows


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
    if name.startswith(BDT_PREFIX):
        head = name[len(BDT_PREFIX):].split("_")[0]
        head = BDT_UNIT_ALIASES.get(head, head)
        return head if head in BDT_UNITS else "common"
    if name.startswith(PF_PREFIX):
        head = name[len(PF_PREFIX):].split("_")[0]
        head = PF_UNIT_ALIASES.get(head, head)
        return head if head in PF_UNITS else "common"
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


def list_checkers(path):
    """Checker sources named in a file list."""
    if not Path(path).is_file():
        raise SystemExit(f"{path}: checker list not found")
    names = []
    for text in Path(path).read_text().splitlines():
        text = text.strip()
        if text and not text.startswith("//") and not text.startswith("-"):
            names.append(text)
    if not names:
        raise SystemExit(f"{path}: no checker sources listed")
    return names


# ------------------------------------------------------------------------------
# Designs
# ------------------------------------------------------------------------------
class Design:
    """Files, runs, cover points and plan rows of one design, with its gate."""

    def __init__(self, name, key, plan, declared, runs, files, faults):
        self.name = name
        self.key = key
        units = {"bdt": BDT_UNITS, "pf": PF_UNITS}.get(key, UNITS)
        self.plan = plan
        self.runs = runs
        self.files = files
        self.faults = faults
        recorded = defaultdict(int)
        for _, _, covers, _ in runs:
            for key, hits in covers.items():
                recorded[key] += hits
        self.covers = cover_table(declared, recorded)
        self.unit_counts = defaultdict(Counts)
        self.total = Counts()
        for source, counts in files.items():
            self.unit_counts[unit_of(source)].add(counts)
            self.total.add(counts)
        self.unit_order = [unit for unit in units + ("common",) if unit in self.unit_counts]
        self.unhit = sorted(key for key, hits in self.covers.items() if not hits)
        self.unplanned = sorted({name for _, name in self.covers if plan_row(plan, name) is None})
        self.stale = sorted(name for name in plan
                            if not any(point == name or point.startswith(name + ".") for _, point in self.covers))

    def gate(self, line_min, branch_min):
        failures = []
        if not self.runs:
            failures.append("no coverage run")
        if self.total.line_percent() < line_min:
            failures.append(f"line coverage {self.total.line_percent():.1f} % is below {line_min:.0f} %")
        if self.total.branch_percent() < branch_min:
            failures.append(f"branch coverage {self.total.branch_percent():.1f} % is below {branch_min:.0f} %")
        if self.unhit:
            failures.append(f"{len(self.unhit)} of {len(self.covers)} cover points unhit")
        if not self.plan:
            failures.append("the test plan has no rows")
        if self.unplanned:
            failures.append(f"{len(self.unplanned)} cover points missing from the test plan")
        if self.stale:
            failures.append(f"{len(self.stale)} test plan entries name no cover point")
        if self.faults:
            failures.append(f"{len(self.faults)} exclusions no longer fit their sources")
        return failures

    def ordered_files(self):
        return sorted(self.files, key=lambda source: (self.unit_order.index(unit_of(source)), source))


def read_runs(root):
    """Line and branch points and cover points of every run, with its time."""
    runs = []
    for data in sorted((root / "run").glob("*/coverage.dat")):
        points, covers, _ = read_data(data)
        seconds = data.parent / "seconds"
        elapsed = seconds.read_text().strip() if seconds.is_file() else "?"
        runs.append((data.parent.name, points, covers, elapsed))
    return runs


# ------------------------------------------------------------------------------
# Report
# ------------------------------------------------------------------------------
def table(title, rows):
    out = [f"| {title} | Lines hit / lines | Branches hit / branches |", "|---|---|---|"]
    for name, counts in rows:
        out.append(f"| {name} | {counts.line_text()} | {counts.branch_text()} |")
    return out


def run_rows(design, entries):
    rows = []
    for name, points, _, elapsed in design.runs:
        total = Counts()
        for source, counts in count(points, entries).items():
            if design_of(source) == design.key:
                total.add(counts)
        rows.append((name, total, elapsed))
    return rows


def main() -> int:
    parser = argparse.ArgumentParser(description="Coverage summary and gate")
    parser.add_argument("root", type=Path)
    parser.add_argument("exclusions")
    parser.add_argument("--plan", required=True)
    parser.add_argument("--checkers", action="append", required=True)
    parser.add_argument("--line-min", type=float, required=True)
    parser.add_argument("--branch-min", type=float, required=True)
    parser.add_argument("--bdt-checkers", default="rtl/checkers_bdt.f",
                        help="file list of the checkers that the classifier builds bind")
    parser.add_argument("--bdt-section", default="Trigger Classifier",
                        help="title of the test plan section of the classifier")
    parser.add_argument("--pf-checkers", default="rtl/checkers_pf.f",
                        help="file list of the checkers that the correlator builds bind")
    parser.add_argument("--pf-section", default="Particle-Flow Correlator",
                        help="title of the test plan section of the correlator")
    args = parser.parse_args()

    root = args.root
    entries = read_exclusions(args.exclusions)
    points, _, foreign = read_data(root / "merged.dat")
    runs = read_runs(root)
    files = count(points, entries)
    declared = declared_covers(args.checkers)
    bdt_declared = declared_covers(list_checkers(args.bdt_checkers))
    pf_declared = declared_covers(list_checkers(args.pf_checkers))
    plan, bdt_plan, pf_plan = read_plan(args.plan, (args.bdt_section, args.pf_section))

    def design(name, key, design_plan, design_declared):
        return Design(name, key, design_plan, design_declared,
                      [run for run in runs if design_of_run(run[0]) == key],
                      {source: counts for source, counts in files.items() if design_of(source) == key},
                      check_exclusions([entry for entry in entries if design_of(entry.pattern) == key], points))

    jet = design("jet processor", "jet", plan,
                 {key: line for key, line in declared.items() if design_of(key[0]) == "jet"})
    bdt = design("classifier", "bdt", bdt_plan, bdt_declared)
    pf = design("correlator", "pf", pf_plan, pf_declared)
    designs = (jet, bdt, pf)
    failures = jet.gate(args.line_min, args.branch_min)
    failures += [f"classifier {failure}" for failure in bdt.gate(args.line_min, args.branch_min)]
    failures += [f"correlator {failure}" for failure in pf.gate(args.line_min, args.branch_min)]

    out = ["# Coverage summary", ""]
    out += ["Every test module runs on its own build with line and user coverage, and",
            "the coverage files are merged. A line is one of the line coverage points of",
            "Verilator, a block of statements, and a branch is one arm of an if, case or",
            "conditional operator. A point that is seen in several builds or instances is",
            "counted once and is hit when any of them hit it. A cover point is a cover",
            "property or covergroup bin of a bound checker, and its count is summed over",
            "every instance and build of its design.", ""]
    out += ["The jet processor, the trigger classifier and the correlator are counted and",
            f"gated apart. A classifier file is one whose name starts with `{BDT_PREFIX}`, a",
            f"correlator file one whose name starts with `{PF_PREFIX}`, and every other file,",
            "the shared register, counter and timer modules included, is counted under the",
            "jet processor, even where only another design builds it.",
            "The cover points of the classifier and the correlator are those of the checkers",
            "that their builds bind, counted over their own runs.", ""]
    out += ["## 1. Totals", ""]
    if foreign:
        out += ["Lines and branches of files outside the repository are not counted: "
                + ", ".join(f"`{source}`" for source in sorted(foreign)) + ".", ""]
    out += [f"The design totals leave out the entries listed in section 7. The gate asks each design "
            f"for {args.line_min:.0f} % of lines, {args.branch_min:.0f} % of branches and every cover point hit.",
            ""]
    out += table("Design", [("Jet processor", jet.total), ("Classifier", bdt.total),
                            ("Correlator", pf.total)]) + [""]
    out += ["## 2. Per unit", ""]
    out += ["Each file is counted in the unit that its name gives. Classifier and correlator "
            "units are listed after those of the jet processor.", ""]
    rows = [(unit, jet.unit_counts[unit]) for unit in jet.unit_order]
    rows += [(f"classifier {unit}", bdt.unit_counts[unit]) for unit in bdt.unit_order]
    rows += [(f"correlator {unit}", pf.unit_counts[unit]) for unit in pf.unit_order]
    out += table("Unit", rows) + [""]
    out += ["## 3. Per file", ""]
    out += ["Files are listed by design, then by unit and name.", ""]
    out += table("File", [(source, design.files[source]) for design in designs
                          for source in design.ordered_files()]) + [""]

    out += ["## 4. Per run", ""]
    out += ["Each run has its own coverage file, counted alone over the files of its design.", ""]
    out += ["| Run | Lines hit / lines | Branches hit / branches | Seconds |", "|---|---|---|---|"]
    for design in designs:
        for name, counts, elapsed in run_rows(design, entries):
            out.append(f"| {name} | {counts.line_text()} | {counts.branch_text()} | {elapsed} |")
    out += [""]

    out += ["## 5. Cover points", ""]
    out += ["Every cover point of the checkers is listed with its count in each design",
            "that binds its checker. A point that no build recorded counts as zero.", ""]
    out += ["| Design | Checker | Cover point | Count | Feature |", "|---|---|---|---|---|"]
    for design in designs:
        for (source, name), hits in sorted(design.covers.items()):
            row = plan_row(design.plan, name)
            shown = "not recorded" if hits is None else str(hits)
            out.append(f"| {design.name} | {Path(source).stem} | {name} | {shown} | "
                       f"{row[0] if row else 'not in the test plan'} |")
    out += [""]

    out += ["## 6. Unhit cover points", ""]
    if any(design.unhit for design in designs):
        out += ["The following cover points were not hit, each with its feature and test.", ""]
        out += ["| Design | Checker | Cover point | Feature | Test |", "|---|---|---|---|---|"]
        for design in designs:
            for source, name in design.unhit:
                row = plan_row(design.plan, name) or ("not in the test plan", "")
                out.append(f"| {design.name} | {Path(source).stem} | {name} | {row[0]} | {row[1]} |")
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
    faults = [fault for design in designs for fault in design.faults]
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

    width = max(len(unit) for design in designs for unit in design.unit_order)
    for design in designs:
        for unit in design.unit_order:
            counts = design.unit_counts[unit]
            print(f"  {unit:<{width}}  lines {counts.line_text():<24} branches {counts.branch_text()}")
        hit_count = sum(1 for hits in design.covers.values() if hits)
        heading = "coverage total" if design is jet else f"{design.name} total"
        print(f"{heading}: lines {design.total.line_text()}, branches {design.total.branch_text()}, "
              f"cover points {hit_count} / {len(design.covers)}")
    for design in designs:
        prefix = "" if design is jet else f"{design.name} "
        for source, name in design.unhit:
            row = plan_row(design.plan, name)
            where = "" if design is jet else f" in {Path(source).stem}"
            print(f"{prefix}unhit: {name}{where} ({row[0] if row else 'not in the test plan'})")
        for name in design.unplanned:
            print(f"error: {prefix}cover point {name} is missing from {args.plan}")
        for name in design.stale:
            holder = "no checker holds" if design is jet else f"no {design.name} checker holds"
            print(f"error: {args.plan} names {name}, which {holder}")
        for fault in design.faults:
            print(f"error: {fault}")
    print(f"summary in {root / 'summary.md'}, annotated sources in {root / 'annotated'}")
    if failures:
        print("coverage gate failed: " + "; ".join(failures))
        return 1
    print("coverage gate passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
