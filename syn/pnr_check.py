#!/usr/bin/env python3
# ==============================================================================
# pnr_check.py : routed figures and pass checks per layout
# ==============================================================================
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
DELAYS = ("max", "min")

SECTION_RE = re.compile(r"^section corner (\w+) (max|min)$")
SLACK_RE = re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$")
POINT_RE = re.compile(r"^(Startpoint|Endpoint): (\S+)")
PATH_LINE_RES = [
    re.compile(r"^$"),
    re.compile(r"^\s+\(.*\)$"),
    re.compile(r"^(Path Group|Path Type|Corner|Scene): \S+$"),
    re.compile(r"^\s*Delay\s+Time\s+Description$"),
    re.compile(r"^-+$"),
    re.compile(r"^\s*-?\d+\.\d+(\s+-?\d+\.\d+)?\s+\S.*$"),
]
NETS_RE = re.compile(r"^(routed|unrouted) nets (\d+)$")


class CheckError(Exception):
    pass


def read_corners(path: Path) -> dict:
    if not path.is_file():
        raise CheckError(f"missing {path}")
    paths = {}
    nets = {}
    section = None
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = SECTION_RE.match(line)
        if match:
            section = (match.group(1), match.group(2))
            paths[section] = []
            continue
        if line == "section nets":
            section = "nets"
            continue
        if section is None:
            raise CheckError(f"{path}:{number}: line before any section: {line!r}")
        if section == "nets":
            match = NETS_RE.match(line)
            if not match:
                raise CheckError(f"{path}:{number}: unparsed line: {line!r}")
            nets[match.group(1)] = int(match.group(2))
            continue
        match = POINT_RE.match(line)
        if match:
            if match.group(1) == "Startpoint":
                current = {"start": match.group(2)}
                paths[section].append(current)
            else:
                current["end"] = match.group(2)
            continue
        match = SLACK_RE.match(line)
        if match:
            current["slack"] = float(match.group(1))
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
        if line.startswith("violation type"):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise CheckError(f"{path}:{number}: unparsed line: {line!r}")
    return count


def check_layout(root: Path, name: str) -> dict:
    folder = root / name
    layout = (folder / "layout.txt").read_text().split()
    unit, parameters = layout[0], " ".join(layout[1:]) or "defaults"
    base = ("asap7", unit, "base")
    reports = folder.joinpath("reports", *base)
    results = folder.joinpath("results", *base)
    metrics_path = folder.joinpath("logs", *base, "6_report.json")
    for needed in (results / "6_final.v", metrics_path, folder / "end_seconds.txt"):
        if not needed.is_file():
            raise CheckError(f"missing {needed}")
    metrics = json.loads(metrics_path.read_text())
    corners = read_corners(reports / "6_corners.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")
    seconds = int((folder / "end_seconds.txt").read_text()) - int((folder / "start_seconds.txt").read_text())
    worst = {}
    for key, found in corners["paths"].items():
        worst[key] = min(found, key=lambda item: item["slack"])
    failures = []
    if corners["nets"]["unrouted"]:
        failures.append(f"{corners['nets']['unrouted']} unrouted nets")
    if drc:
        failures.append(f"{drc} DRC violations")
    for (corner, delay), item in sorted(worst.items()):
        if item["slack"] < 0:
            kind = "setup" if delay == "max" else "hold"
            failures.append(f"{kind} {corner} {item['slack']:.1f} ps from {item['start']} to {item['end']}")
    return {
        "name": name,
        "unit": unit,
        "parameters": parameters,
        "cells": int(metrics["finish__design__instance__count__stdcell"]),
        "area": float(metrics["finish__design__instance__area__stdcell"]),
        "worst": worst,
        "drc": drc,
        "routed": corners["nets"]["unrouted"] == 0,
        "seconds": seconds,
        "failures": failures,
    }


def main() -> int:
    root = Path(sys.argv[1])
    names = sys.argv[2:]
    if not names:
        print("no layouts named")
        return 1
    header = ("| Layout | Unit | Parameters | Cells | Area (um2) | Setup WC | Setup BC | Hold WC | Hold BC "
              "| DRC | Routed | Wall (s) | Result |")
    lines = [header, "|" + "---|" * 13]
    problems = []
    for name in names:
        try:
            row = check_layout(root, name)
        except (CheckError, OSError, KeyError, ValueError, IndexError) as error:
            problems.append(f"{name}: {error}")
            lines.append(f"| {name} | | | | | | | | | | | | not checked |")
            continue
        slack = {key: f"{item['slack']:.1f}" for key, item in row["worst"].items()}
        result = "pass" if not row["failures"] else "fail"
        lines.append(f"| {name} | {row['unit']} | {row['parameters']} | {row['cells']} | {row['area']:.1f} "
                     f"| {slack['WC', 'max']} | {slack['BC', 'max']} | {slack['WC', 'min']} | {slack['BC', 'min']} "
                     f"| {row['drc']} | {'yes' if row['routed'] else 'no'} | {row['seconds']} | {result} |")
        problems.extend(f"{name}: {failure}" for failure in row["failures"])
    lines.append("")
    lines.extend(problems or ["Every layout routed with no DRC violation and no negative slack."])
    text = "\n".join(lines)
    print(text)
    (root / "summary.md").write_text(text + "\n")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
