#!/usr/bin/env python3
# ==============================================================================
# pnr_check.py : routed figures and pass checks per layout
# ==============================================================================
import json
import re
import sys
from pathlib import Path

from clock_period import PERIOD_TOLERANCE, SDC_PATH, period_text, read_layout_period, read_period

CORNERS = ("WC", "BC")
DELAYS = ("max", "min")

SECTION_RE = re.compile(r"^section corner (\w+) (max|min)$")
SLACK_RE = re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$")
POINT_RE = re.compile(r"^(Startpoint|Endpoint): (\S+)")
HEADING_RE = re.compile(r"^(Path Type|Corner): (\S+)$")
PATH_LINE_RES = [
    re.compile(r"^$"),
    re.compile(r"^\s+\(.*\)$"),
    re.compile(r"^(Path Group|Path Type|Corner|Scene): \S+$"),
    re.compile(r"^\s*Delay\s+Time\s+Description$"),
    re.compile(r"^-+$"),
    re.compile(r"^\s*-?\d+\.\d+(\s+-?\d+\.\d+)?\s+\S.*$"),
]
NETS_RE = re.compile(r"^(routed|unrouted) nets (\d+)$")

MODULE_RE = re.compile(r"^module\s+(\S+?)\s*\(")
DECLARATION_RE = re.compile(r"^\s*(input|output|inout)\b")
PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([^;]+);\s*$")
DELAY_RE = re.compile(r"(input|output)_delay")
DELAY_LINE_RE = re.compile(r"^\s*set_(input|output)_delay\s")
WORD_RE = re.compile(r"\s*(\[(?:\{[^{}]*\}|\\.|[^\[\]{}\\])*\]|\{[^{}]*\}|(?:\\.|[^\s\[\]{}\\])+)")
OBJECTS_RE = re.compile(r"^\[(get_clocks|get_ports)\s+(.*)\]$")
NAME_RE = re.compile(r"^[A-Za-z_][\w$]*(\[\d+\])?$")
NUMBER_RE = re.compile(r"^-?\d+(\.\d+)?$")

DRC_KEY = "detailedroute__route__drc_errors"
CLOCK = "clk"
LISTED_PORTS = 5


class CheckError(Exception):
    pass


# ------------------------------------------------------------------------------
# Reports
# ------------------------------------------------------------------------------
def read_corners(path: Path) -> dict:
    if not path.is_file():
        raise CheckError(f"missing {path}")
    paths = {}
    nets = {}
    seen = set()
    section = None
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = SECTION_RE.match(line)
        if match or line == "section nets":
            section = (match.group(1), match.group(2)) if match else "nets"
            if section in seen:
                raise CheckError(f"{path}:{number}: repeated section: {line!r}")
            seen.add(section)
            if match:
                paths[section] = []
            current = None
            continue
        if section is None:
            raise CheckError(f"{path}:{number}: line before any section: {line!r}")
        if section == "nets":
            match = NETS_RE.match(line)
            if not match:
                raise CheckError(f"{path}:{number}: unparsed line: {line!r}")
            if match.group(1) in nets:
                raise CheckError(f"{path}:{number}: repeated line: {line!r}")
            nets[match.group(1)] = int(match.group(2))
            continue
        match = POINT_RE.match(line)
        if match:
            if match.group(1) == "Startpoint":
                current = {"start": match.group(2)}
                paths[section].append(current)
            elif current is None:
                raise CheckError(f"{path}:{number}: endpoint before any startpoint")
            else:
                current["end"] = match.group(2)
            continue
        match = HEADING_RE.match(line)
        if match:
            expected = section[1] if match.group(1) == "Path Type" else section[0]
            if match.group(2) != expected:
                raise CheckError(f"{path}:{number}: {line!r} in section corner {section[0]} {section[1]}")
            continue

        # A slack that rounds to -0.0 is still a violation, so the tag counts too.
        if "slack" in line:
            match = SLACK_RE.match(line)
            if not match:
                raise CheckError(f"{path}:{number}: unparsed slack line: {line!r}")
            if current is None or "slack" in current:
                raise CheckError(f"{path}:{number}: slack without a path of its own")
            current["slack"] = float(match.group(1))
            current["violated"] = match.group(2) == "VIOLATED"
            continue
        if not any(pattern.match(line) for pattern in PATH_LINE_RES):
            raise CheckError(f"{path}:{number}: unparsed line: {line!r}")
    for corner in CORNERS:
        for delay in DELAYS:
            found = paths.get((corner, delay))
            if not found:
                raise CheckError(f"{path}: no paths for corner {corner} {delay}")
            for item in found:
                if "slack" not in item or "end" not in item:
                    raise CheckError(f"{path}: path without slack in corner {corner} {delay}")
    if set(nets) != {"routed", "unrouted"}:
        raise CheckError(f"{path}: no net section")
    return {"paths": paths, "nets": nets}


def count_drc(path: Path) -> int:
    if not path.is_file():
        raise CheckError(f"missing {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if "violation type" in line:
            count += 1
        elif line.strip() and not line[0].isspace():
            raise CheckError(f"{path}:{number}: unparsed line: {line!r}")
    return count


def read_metrics(path: Path) -> dict:
    if not path.is_file():
        raise CheckError(f"missing {path}")
    try:
        metrics = json.loads(path.read_text())
    except ValueError as error:
        raise CheckError(f"{path}: unparsed JSON: {error}") from None
    if not isinstance(metrics, dict):
        raise CheckError(f"{path}: no metrics object")
    return metrics


def metric(metrics: dict, key: str, path: Path) -> float:
    if key not in metrics:
        raise CheckError(f"{path}: no {key}")
    value = metrics[key]
    if isinstance(value, bool) or not isinstance(value, (int, float)):
        raise CheckError(f"{path}: unparsed {key}: {value!r}")
    return value


def router_drc(path: Path) -> int:
    value = metric(read_metrics(path), DRC_KEY, path)
    if not isinstance(value, int) or value < 0:
        raise CheckError(f"{path}: unparsed {DRC_KEY}: {value!r}")
    return value


# ------------------------------------------------------------------------------
# Ports and port delays
# ------------------------------------------------------------------------------
def read_ports(path: Path, top: str) -> dict:
    if not path.is_file():
        raise CheckError(f"missing {path}")
    ports = {}
    inside = False
    with path.open() as netlist:
        for number, line in enumerate(netlist, 1):
            if not inside:
                match = MODULE_RE.match(line)
                inside = bool(match) and match.group(1) == top
                continue
            if line.startswith("endmodule"):
                break
            if not DECLARATION_RE.match(line):
                continue
            match = PORT_RE.match(line)
            if not match:
                raise CheckError(f"{path}:{number}: unparsed line: {line.rstrip()!r}")
            direction, high, low, names = match.groups()
            for name in names.split(","):
                name = name.strip().lstrip("\\")
                if high is None:
                    ports[name] = direction
                    continue
                for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                    ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise CheckError(f"{path}: no module {top} with ports")
    return ports


def sdc_lines(path: Path):
    first, pending = 0, ""
    for number, line in enumerate(path.read_text().splitlines(), 1):
        first = first or number
        if line.endswith("\\"):
            pending += line[:-1] + " "
            continue
        yield first, pending + line
        first, pending = 0, ""
    if pending:
        yield first, pending


def split_words(text: str, error: CheckError) -> list:
    words = []
    text = text.strip()
    position = 0
    while position < len(text):
        match = WORD_RE.match(text, position)
        if not match:
            raise error
        words.append(match.group(1))
        position = match.end()
    return words


def object_names(word: str, command: str, error: CheckError) -> list:
    if word.startswith("["):
        match = OBJECTS_RE.match(word)
        if not match or match.group(1) != command:
            raise error
        word = match.group(2)
    items = split_words(word, error)
    if len(items) != 1:
        raise error
    names = items[0][1:-1].split() if items[0].startswith("{") else items
    names = [re.sub(r"\\(.)", r"\1", name) for name in names]
    if not all(NAME_RE.match(name) for name in names):
        raise error
    return names


def read_delays(path: Path) -> dict:
    if not path.is_file():
        raise CheckError(f"missing {path}")
    delays = {(kind, delay): set() for kind in ("input", "output") for delay in DELAYS}
    for number, line in sdc_lines(path):
        if line.lstrip().startswith("#") or not DELAY_RE.search(line):
            continue
        error = CheckError(f"{path}:{number}: unparsed line: {line!r}")
        match = DELAY_LINE_RE.match(line)
        if not match:
            raise error
        kind = match.group(1)
        bounds, clocks, values, targets = set(), [], [], []
        words = iter(split_words(line[match.end():], error))
        for word in words:
            if word in ("-max", "-min"):
                bounds.add(word[1:])
            elif word == "-add_delay":
                continue
            elif word == "-clock":
                clocks.extend(object_names(next(words, ""), "get_clocks", error))
            elif NUMBER_RE.match(word):
                values.append(word)
            elif word.startswith("-"):
                raise error
            else:
                targets.append(object_names(word, "get_ports", error))
        if len(values) != 1 or len(targets) != 1 or len(clocks) != 1:
            raise error
        if clocks[0] != CLOCK:
            raise CheckError(f"{path}:{number}: delay relative to clock {clocks[0]}, not {CLOCK}")

        # A delay with neither -min nor -max sets both.
        for delay in bounds or DELAYS:
            delays[kind, delay].update(targets[0])
    return delays


def listing(names: list) -> str:
    return ", ".join(names[:LISTED_PORTS]) + ("..." if len(names) > LISTED_PORTS else "")


def delay_failures(ports: dict, delays: dict) -> list:
    failures = []
    for (kind, delay), named in sorted(delays.items()):
        allowed = {port for port, direction in ports.items() if direction in (kind, "inout")}
        stray = sorted(named - allowed)
        missing = sorted(allowed - named - {CLOCK})
        if stray:
            failures.append(f"{len(stray)} {delay} {kind} delays on no {kind} port: {listing(stray)}")
        if missing:
            failures.append(f"{len(missing)} ports without a {delay} {kind} delay: {listing(missing)}")
    return failures


# ------------------------------------------------------------------------------
# Layouts
# ------------------------------------------------------------------------------
def check_layout(root: Path, name: str, period: float) -> dict:
    folder = root / name
    layout = (folder / "layout.txt").read_text().split()
    unit, parameters = layout[0], " ".join(layout[1:]) or "defaults"
    base = ("asap7", unit, "base")
    reports = folder.joinpath("reports", *base)
    results = folder.joinpath("results", *base)
    metrics_path = folder.joinpath("logs", *base, "6_report.json")
    route_path = folder.joinpath("logs", *base, "5_2_route.json")
    for needed in (results / "6_final.v", metrics_path, folder / "start_seconds.txt",
                   folder / "end_seconds.txt"):
        if not needed.is_file():
            raise CheckError(f"missing {needed}")
    metrics = read_metrics(metrics_path)
    cells = metric(metrics, "finish__design__instance__count__stdcell", metrics_path)
    area = metric(metrics, "finish__design__instance__area__stdcell", metrics_path)
    corners = read_corners(reports / "6_corners.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")
    routed_drc = router_drc(route_path)
    layout_period = read_layout_period(results / "6_final.sdc")
    ports = read_ports(results / "6_final.v", unit)
    delays = read_delays(results / "6_final.sdc")
    seconds = int((folder / "end_seconds.txt").read_text()) - int((folder / "start_seconds.txt").read_text())
    worst = {}
    for key, found in corners["paths"].items():
        worst[key] = min(found, key=lambda item: (item["slack"], not item["violated"]))
    failures = []
    if corners["nets"]["unrouted"]:
        failures.append(f"{corners['nets']['unrouted']} unrouted nets")
    if drc:
        failures.append(f"{drc} DRC violations")
    if routed_drc != drc:
        failures.append(f"router counts {routed_drc} DRC violations, 5_route_drc.rpt lists {drc}")
    if abs(layout_period - period) > PERIOD_TOLERANCE:
        failures.append(f"clock of {period_text(layout_period)} ps, not the "
                        f"{period_text(period)} ps of {SDC_PATH.name}")
    for (corner, delay), item in sorted(worst.items()):
        if item["slack"] < 0 or item["violated"]:
            kind = "setup" if delay == "max" else "hold"
            failures.append(f"{kind} {corner} {item['slack']:.1f} ps from {item['start']} to {item['end']}")
    failures.extend(delay_failures(ports, delays))
    return {
        "name": name,
        "unit": unit,
        "parameters": parameters,
        "cells": int(cells),
        "area": float(area),
        "period": layout_period,
        "worst": worst,
        "drc": drc,
        "routed": corners["nets"]["unrouted"] == 0,
        "seconds": seconds,
        "failures": failures,
    }


def main() -> int:
    if len(sys.argv) < 3:
        print("no layouts named")
        return 1
    root = Path(sys.argv[1])
    names = sys.argv[2:]
    try:
        period = read_period(SDC_PATH)
    except (CheckError, OSError, ValueError) as error:
        print(error)
        return 1

    header = ("| Layout | Unit | Parameters | Cells | Area (um2) | Clock (ps) | Setup WC | Setup BC "
              "| Hold WC | Hold BC | DRC | Routed | Wall (s) | Result |")
    lines = [header, "|" + "---|" * 14]
    problems = []
    for name in names:
        try:
            row = check_layout(root, name, period)
        except (CheckError, OSError, KeyError, ValueError, IndexError, TypeError) as error:
            problems.append(f"{name}: {error}")
            lines.append(f"| {name} | | | | | | | | | | | | | not checked |")
            continue
        slack = {key: f"{item['slack']:.1f}" for key, item in row["worst"].items()}
        result = "pass" if not row["failures"] else "fail"
        lines.append(f"| {name} | {row['unit']} | {row['parameters']} | {row['cells']} | {row['area']:.1f} "
                     f"| {period_text(row['period'])} "
                     f"| {slack['WC', 'max']} | {slack['BC', 'max']} | {slack['WC', 'min']} | {slack['BC', 'min']} "
                     f"| {row['drc']} | {'yes' if row['routed'] else 'no'} | {row['seconds']} | {result} |")
        problems.extend(f"{name}: {failure}" for failure in row["failures"])
    lines.append("")
    lines.extend(problems or [f"Every layout routed at the {period_text(period)} ps clock with min and max "
                              "delays on every port, no DRC violation and no negative slack."])
    text = "\n".join(lines)
    print(text)
    try:
        (root / "summary.md").write_text(text + "\n")
    except OSError as error:
        print(error)
        return 1
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
