#!/usr/bin/env python3
# ==============================================================================
# synth_report.py : area per unit and slack from synthesis logs
# ==============================================================================
import re
import sys
from pathlib import Path

AREA_RE = re.compile(r"Chip area for module '\\?(\S+)': ([0-9.]+)")
TOTAL_RE = re.compile(r"Chip area for top module '\\?(\S+)': ([0-9.]+)")
MODULE_RE = re.compile(r"^=== (\S+) ===")
SUMMARY_RE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); "
                        r"the clock of (\d+) ps is (met|missed) with (-?\d+) ps")
MISS_RE = re.compile(r"\[FLOW-040\].*clock of (\d+) ps is missed by (\d+) ps")


def read_build(folder: Path) -> dict:
    log = (folder / "synth.log").read_text()
    areas = {}
    for line in (folder / "area.txt").read_text().splitlines():
        match = AREA_RE.search(line)
        if match:
            areas[match.group(1)] = float(match.group(2))
    summary = SUMMARY_RE.search(log)
    missed = MISS_RE.search(log)
    if summary:
        slack = int(summary.group(6)) if summary.group(5) == "met" else -int(summary.group(6))
        cells, area = int(summary.group(1)), float(summary.group(3))
    elif missed:
        slack = -int(missed.group(2))
        cells, area = None, None
    else:
        raise SystemExit(f"{folder}: no area and timing summary in synth.log")
    total = TOTAL_RE.search((folder / "area.txt").read_text())
    if not total:
        raise SystemExit(f"{folder}: no hierarchy total in area.txt")
    return {"areas": areas, "slack": slack, "cells": cells, "total": float(total.group(2))}


def main() -> int:
    root = Path(sys.argv[1])
    units = sys.argv[2].split()
    builds = {name: read_build(root / name) for name in ("cluster", "tag")}
    lines = ["| Unit | Cluster area (um2) | Tag area (um2) |", "|---|---|---|"]
    for unit in units:
        cells = []
        for name in ("cluster", "tag"):
            value = builds[name]["areas"].get(unit)
            cells.append(f"{value:.1f}" if value is not None else "-")
        lines.append(f"| {unit} | {cells[0]} | {cells[1]} |")
    cluster, tag = builds["cluster"]["total"], builds["tag"]["total"]
    lines.append(f"| total | {cluster:.1f} | {tag:.1f} |")
    lines.append("")
    lines.append(f"Tag to cluster area ratio: {tag / cluster:.2f} (limit 2.50)")
    for name in ("cluster", "tag"):
        lines.append(f"Worst setup slack, {name} build: {builds[name]['slack']} ps at 1786 ps")
    text = "\n".join(lines)
    print(text)
    (root / "summary.md").write_text(text + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
