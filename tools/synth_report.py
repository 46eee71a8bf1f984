#!/usr/bin/env python3
# ==============================================================================
# synth_report.py : area per unit and slack from synthesis logs
# ==============================================================================
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "syn"))
from clock_period import PERIOD_TOLERANCE, SDC_PATH, period_text, read_period  # noqa: E402

AREA_RE = re.compile(r"Chip area for module '\\?(\S+)': ([0-9.]+)")
TOTAL_RE = re.compile(r"Chip area for top module '\\?(\S+)': ([0-9.]+)")
MODULE_RE = re.compile(r"^=== (\S+) ===")
SUMMARY_RE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); "
                        r"the clock of (\d+(?:\.\d+)?) ps is (met|missed) with (-?\d+) ps")
MISS_RE = re.compile(r"\[FLOW-040\].*clock of (\d+(?:\.\d+)?) ps is missed by (\d+) ps")

# Tag build cell area against the cluster build's, at most
AREA_RATIO_LIMIT = 2.5


# ------------------------------------------------------------------------------
# Clock period
# ------------------------------------------------------------------------------
def check_period(stated: str, sdc_period: float, source: Path) -> None:
    # FLOW-040 rounds the period to whole ps (1786 for 1785.714), so a stated
    # figure may differ from the SDC's by half of its last digit. The three
    # decimals of estimate.txt keep the classifier check to 0.001 ps.
    decimals = len(stated.partition(".")[2])
    if abs(float(stated) - sdc_period) > max(PERIOD_TOLERANCE, 0.5 * 10 ** -decimals):
        raise SystemExit(f"{source}: clock of {stated} ps, not the {period_text(sdc_period)} ps "
                         f"of {SDC_PATH.name}")


# ------------------------------------------------------------------------------
# Build figures
# ------------------------------------------------------------------------------
def read_build(folder: Path, sdc_period: float) -> dict:
    log = (folder / "synth.log").read_text()
    areas = {}
    for line in (folder / "area.txt").read_text().splitlines():
        match = AREA_RE.search(line)
        if match:
            areas[match.group(1)] = float(match.group(2))
    summaries = log.count("[FLOW-040]")
    if summaries != 1:
        raise SystemExit(f"{folder}: {summaries} FLOW-040 lines in synth.log, not one")
    summary = SUMMARY_RE.search(log)
    missed = MISS_RE.search(log)
    if summary:
        slack = int(summary.group(6)) if summary.group(5) == "met" else -int(summary.group(6))
        cells, area = int(summary.group(1)), float(summary.group(3))
        stated = summary.group(4)
    elif missed:
        slack = -int(missed.group(2))
        cells, area = None, None
        stated = missed.group(1)
    else:
        raise SystemExit(f"{folder}: no area and timing summary in synth.log")
    check_period(stated, sdc_period, folder / "synth.log")
    total = TOTAL_RE.search((folder / "area.txt").read_text())
    if not total:
        raise SystemExit(f"{folder}: no hierarchy total in area.txt")
    return {"areas": areas, "slack": slack, "cells": cells, "total": float(total.group(2))}


# ------------------------------------------------------------------------------
# Classifier builds
# ------------------------------------------------------------------------------
CELLS_RE = re.compile(r"^\s+(\d+)\s+([0-9.]+) cells$")
AIM_RE = re.compile(r"^Module (\S+): period ([0-9.]+), of which the aim leaves ([0-9.]+) unused")
PATH_RE = re.compile(r"^Path from (\S+) to (\S+): starts at (-?[0-9.]+), arrives at (-?[0-9.]+), "
                     r"is needed at (-?[0-9.]+), slack (-?[0-9.]+)")
REGISTER_SUFFIX_RE = re.compile(r"\$_[A-Z0-9_]+_(/[A-Z]+)?$")
PIN_RE = re.compile(r"/(CLK|D|Q|QN)$")


def point_name(point: str) -> str:
    return PIN_RE.sub("", REGISTER_SUFFIX_RE.sub("", point))


def is_port(point: str) -> bool:
    return "/" not in point


def path_kind(start: str, end: str) -> str:
    return f"{'input' if is_port(start) else 'register'} to {'output' if is_port(end) else 'register'}"


def read_units(folder: Path, units: list) -> dict:
    """Area and cells of each kept unit, its variants added up."""
    text = (folder / "area.txt").read_text()
    found = {}
    module = None
    for line in text.splitlines():
        if line.startswith("==="):
            header = MODULE_RE.match(line)
            module = header.group(1) if header else None
            continue
        cells = CELLS_RE.match(line)
        if cells and module:
            found.setdefault(module, {})["cells"] = int(cells.group(1))
        area = AREA_RE.search(line)
        if area:
            found.setdefault(area.group(1), {})["area"] = float(area.group(2))
    result = {}
    for unit in units:
        variants = [name for name in found
                    if name == unit or name.startswith(unit + "__") or name.startswith(unit + "$")]
        if not variants or any("area" not in found[name] or "cells" not in found[name]
                               for name in variants):
            raise SystemExit(f"{folder}: no area or cell count of {unit} in area.txt")
        result[unit] = {"area": sum(found[name]["area"] for name in variants),
                        "cells": sum(found[name]["cells"] for name in variants),
                        "copies": len(variants)}
    return result


def read_classifier(folder: Path, top: str, units: list, sdc_period: float) -> dict:
    build = read_build(folder, sdc_period)
    blocks = read_units(folder, units + [top])
    build["cells"] = sum(entry["cells"] for entry in blocks.values())
    kept = sum(entry["area"] for entry in blocks.values())
    if abs(kept - build["total"]) > 0.01 * build["total"]:
        raise SystemExit(f"{folder}: unit areas add up to {kept:.1f}, not {build['total']:.1f}")

    registers = re.search(r"^registers (\d+)$", (folder / "results.txt").read_text(), re.M)
    if not registers:
        raise SystemExit(f"{folder}: no register count in results.txt")

    estimate = (folder / "estimate.txt").read_text().splitlines()
    aim = next((AIM_RE.match(line) for line in estimate if AIM_RE.match(line)), None)
    if not aim:
        raise SystemExit(f"{folder}: no period line in estimate.txt")
    check_period(aim.group(2), sdc_period, folder / "estimate.txt")
    spare = float(aim.group(3))
    paths = []
    for line in estimate:
        match = PATH_RE.match(line)
        if match:
            paths.append({"kind": path_kind(match.group(1), match.group(2)),
                          "start": point_name(match.group(1)), "end": point_name(match.group(2)),
                          "slack": float(match.group(6)) + spare})
    if not any(path["kind"] == "register to register" for path in paths):
        raise SystemExit(f"{folder}: no register to register path in estimate.txt")

    # The summary line and the paths must be the same analysis
    latest = min(path["slack"] for path in paths)
    if abs(latest - build["slack"]) > 1:
        raise SystemExit(f"{folder}: latest path in estimate.txt has {latest:+.0f} ps, "
                         f"synth.log {build['slack']:+d} ps")

    return {"build": build, "units": blocks, "registers": int(registers.group(1)),
            "period": float(aim.group(2)), "spare": spare, "paths": paths}


def classifier_main(args: list, sdc_period: float) -> int:
    root, top, margin = Path(args[0]), args[1], int(args[2])
    sizes = [entry.split(":") for entry in args[3].split()]
    units = args[4].split()
    summary = args[5] if len(args) > 5 else "bdt_summary.md"
    title = args[6] if len(args) > 6 else "Classifier synthesis"
    builds = {name: read_classifier(root / folder, top, units, sdc_period) for name, folder in sizes}
    names = [name for name, _ in sizes]
    period = builds[names[0]]["period"]

    lines = [f"# {title}", "",
             f"Slow corner, clock of {period_text(period)} ps, of which synthesis keeps {margin} ps "
             "free for routing. Slacks are estimates of the routed layout (wires, clock tree and "
             "port buffers) and count against the full clock.", ""]
    lines.append("| Unit | " + " | ".join(f"{name} area (um2) | {name} cells" for name in names) + " |")
    lines.append("|---|" + "---|---|" * len(names))
    for unit in units + [top]:
        cells = []
        for name in names:
            entry = builds[name]["units"][unit]
            cells.append(f"{entry['area']:.1f} | {entry['cells']}")
        label = f"{unit} (top level)" if unit == top else unit
        copies = {builds[name]["units"][unit]["copies"] for name in names}
        if unit != top and copies != {1}:
            label = f"{unit} (" + ", ".join(f"{builds[name]['units'][unit]['copies']} in {name}"
                                            for name in names) + ")"
        lines.append(f"| {label} | " + " | ".join(cells) + " |")
    lines.append("| total | " + " | ".join(f"{builds[name]['build']['total']:.1f} | "
                                          f"{builds[name]['build']['cells']}" for name in names) + " |")
    lines.append("")
    for name in names:
        build = builds[name]
        lines.append(f"Registers, {name} build: {build['registers']}")
    for name in names:
        lines.append(f"Worst setup slack, {name} build: {builds[name]['build']['slack']:+d} ps "
                     f"at {period_text(period)} ps")
    for name in names:
        build = builds[name]
        lines += ["", f"## Latest paths, {name} build", "",
                  "The latest paths of each kind by the same estimate are listed below.", "",
                  "| Kind | Start | End | Slack (ps) |", "|---|---|---|---|"]
        for path in build["paths"]:
            lines.append(f"| {path['kind']} | {path['start']} | {path['end']} | {path['slack']:+.0f} |")

    text = "\n".join(lines)
    print(text)
    (root / summary).write_text(text + "\n")
    failed = [name for name in names if builds[name]["build"]["slack"] < 0]
    if failed:
        print(f"clock missed in: {', '.join(failed)}")
        return 1
    return 0


# ------------------------------------------------------------------------------
# Jet processor builds
# ------------------------------------------------------------------------------
def jet_main(args: list, sdc_period: float) -> int:
    root = Path(args[0])
    units = args[1].split()
    builds = {name: read_build(root / name, sdc_period) for name in ("cluster", "tag")}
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
    lines.append(f"Tag to cluster area ratio: {tag / cluster:.2f} (limit {AREA_RATIO_LIMIT:.2f})")
    for name in ("cluster", "tag"):
        lines.append(f"Worst setup slack, {name} build: {builds[name]['slack']} ps "
                     f"at {period_text(sdc_period)} ps")
    text = "\n".join(lines)
    print(text)
    (root / "summary.md").write_text(text + "\n")

    failures = [f"{name} build misses the clock" for name in ("cluster", "tag")
                if builds[name]["slack"] < 0]
    failures += [f"no area for {unit} in the tag build" for unit in units
                 if unit not in builds["tag"]["areas"]]
    if tag > AREA_RATIO_LIMIT * cluster:
        failures.append(f"tag to cluster area ratio {tag / cluster:.2f} is above {AREA_RATIO_LIMIT:.2f}")
    for failure in failures:
        print(failure)
    return 1 if failures else 0


def main() -> int:
    name = Path(sys.argv[0]).name
    classifier = sys.argv[1:2] == ["--classifier"]
    args = sys.argv[2:] if classifier else sys.argv[1:]
    if len(args) < (5 if classifier else 2):
        print(f"{name}: too few arguments", file=sys.stderr)
        return 1
    try:
        sdc_period = read_period(SDC_PATH)
        if classifier:
            return classifier_main(args, sdc_period)
        return jet_main(args, sdc_period)
    except (OSError, ValueError, IndexError, KeyError) as error:
        print(f"{name}: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
