#!/usr/bin/env python3
# =============================================================================
# run.py : run the mutant table against its tests
# =============================================================================
"""Apply each mutant to a copy of the RTL and run the test that should catch it.

Every test also runs once on an unmutated copy. A mutant counts as killed only
when its test passes unmutated and fails on the mutant after the design has
built. Build errors and wall-clock time-outs are reported, never counted.
A mutant run stops once more of its cases have failed than the module has
known failures, because the later cases cannot change the verdict.

Make runs the rows side by side: --list names them, --run runs one into its own
folder and --report judges them all together.
"""
import argparse
import json
import os
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "mutants.tsv"
WAIVERS = HERE / "waivers.tsv"
PROOFS = HERE / "proofs.tsv"
MAX_WAIVERS = 2

# Unit targets take their file list from this Makefile variable
UNIT_FILES = {
    "test-unit-link": "LINK_FILES",
    "test-unit-sort": "SORT_FILES",
    "test-unit-tag": "TAG_FILES",
}

# Top-level modules and their build
TAG_MODULES = {"test_top_tag"}

KNOWN_FAILURES = ROOT / "dv" / "tests" / "known_failures.txt"


# -----------------------------------------------------------------------------
# Table and waivers
# -----------------------------------------------------------------------------
def read_tsv(path: Path) -> list[dict]:
    if not path.is_file():
        return []
    lines = [line for line in path.read_text().splitlines() if line.strip() and not line.startswith("#")]
    if not lines:
        return []
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:]]


def make_variable(name: str) -> list[str]:
    result = subprocess.run(
        ["make", "-s", "--no-print-directory", "--eval", "mutants-print-%: ; @echo $($*)", f"mutants-print-{name}"],
        cwd=ROOT, capture_output=True, text=True, check=True)
    return result.stdout.split()


# -----------------------------------------------------------------------------
# Copy and mutate
# -----------------------------------------------------------------------------
def copy_rtl(work: Path) -> Path:
    if work.exists():
        shutil.rmtree(work)
    copy = work / "rtl"
    shutil.copytree(ROOT / "rtl", copy)
    prefix = os.path.relpath(copy, ROOT)
    for listing in copy.glob("*.f"):
        lines = []
        for line in listing.read_text().splitlines():
            if line.startswith("rtl/"):
                line = f"{prefix}/{line[4:]}"
            elif line.startswith("-f rtl/"):
                line = f"-f {prefix}/{line[7:]}"
            lines.append(line)
        listing.write_text("\n".join(lines) + "\n")
    return copy


def apply(copy: Path, row: dict) -> str | None:
    """Apply the one-line change; return the reason when it cannot be."""
    path = copy / Path(row["file"]).relative_to("rtl")
    if not path.is_file():
        return f"{row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines):
        return f"{row['file']} has only {len(lines)} lines"
    current = lines[number - 1]
    if current.split("//", 1)[0].strip() != row["old"]:
        return f"line {number} now reads: {current.strip()}"
    indent = current[:len(current) - len(current.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


# -----------------------------------------------------------------------------
# Test commands
# -----------------------------------------------------------------------------
def command(row: dict, copy: Path, work: Path, seed: str) -> list[str]:
    prefix = os.path.relpath(copy, ROOT)
    build = os.path.relpath(work, ROOT)
    target, module = row["target"], row["module"]
    if target in UNIT_FILES:
        variable = UNIT_FILES[target]
        files = [f"{prefix}/{name[4:]}" if name.startswith("rtl/") else name for name in make_variable(variable)]
        return ["make", "--no-print-directory", target, f"{variable}={' '.join(files)}",
                f"TEST_DIR={build}/test", f"SEED={seed}"]
    if target in ("sim", "sim-tag"):
        tag = target == "sim-tag" or module in TAG_MODULES
        listing = "build_tag.f" if tag else "build_cluster.f"
        checkers = "checkers_tag.f" if tag else "checkers.f"
        return ["make", "--no-print-directory", "sim", "SIM_TOP=pjt_top",
                f"SIM_FILES=-f {prefix}/{listing} -f {prefix}/{checkers}", f"SIM_MODULE={module}",
                "SIM_PATH=dv/tests/top", f"SIM_PARAMS=TAG_BUILD={int(tag)}", f"SIM_BUILD={build}/test/sim",
                f"SEED={seed}"]
    if target.startswith("bdt-top-") or target.startswith("bdt-unit-"):
        return ["make", "--no-print-directory", target, f"BDT_F={prefix}/build_bdt.f",
                f"BDT_CHECK_F={prefix}/checkers_bdt.f", f"TEST_DIR={build}/test", f"SEED={seed}"]
    if target.startswith("pf-top-") or target.startswith("pf-unit-"):
        return ["make", "--no-print-directory", target, f"PF_F={prefix}/build_pf.f",
                f"PF_CHECK_F={prefix}/checkers_pf.f", f"TEST_DIR={build}/test", f"SEED={seed}"]
    raise ValueError(f"{row['id']}: unknown target {target}")


def failure_limit(module: str) -> int:
    """Failed cases after which a run of the module has its verdict.

    One more than the module's known failures, so that at least one of them is
    a failure that check_results.py counts.
    """
    names = []
    if KNOWN_FAILURES.is_file():
        names = [line.split()[0] for line in KNOWN_FAILURES.read_text().splitlines()
                 if line.strip() and not line.startswith("#")]
    return 1 + sum(name.startswith(f"{module}.") for name in names)


def built(work: Path) -> bool:
    """The design elaborated when cocotb started or wrote results."""
    for log in work.glob("test/*/sim.log"):
        text = log.read_text(errors="replace")
        if "Running tests" in text or "cocotb.regression" in text:
            return True
    return any(work.glob("test/*/results.xml"))


def first_error(work: Path) -> str:
    for log in work.glob("test/*/sim.log"):
        for line in log.read_text(errors="replace").splitlines():
            if "error" in line.lower():
                return line.strip()[:160]
    return ""


def run_one(row: dict, work: Path, seed: str, timeout: float) -> dict:
    copy = copy_rtl(work)
    if not row["id"].startswith("base_"):
        reason = apply(copy, row)
        if reason:
            return dict(row, result="line gone", seconds=0.0, note=reason)
    argv = command(row, copy, work, seed)
    (work / "command.txt").write_text(" ".join(f"'{arg}'" if " " in arg else arg for arg in argv) + "\n")
    environment = dict(os.environ, COCOTB_MAX_FAILURES=str(failure_limit(row["module"])))
    start = time.monotonic()
    with open(work / "make.log", "w") as log:
        process = subprocess.Popen(argv, cwd=ROOT, env=environment, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    seconds = time.monotonic() - start
    if code is None:
        return dict(row, result="time-out", seconds=seconds, note=f"no verdict in {timeout:.0f} s")
    if code == 0:
        return dict(row, result="survived", seconds=seconds, note="")
    if not built(work):
        return dict(row, result="no build", seconds=seconds, note=first_error(work))
    return dict(row, result="killed", seconds=seconds, note="")


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def write_report(path: Path, results: list[dict], baselines: dict, waivers: dict, proofs: dict,
                 excluded: list[str]) -> int:
    lines = ["# Mutation run", ""]
    lines.append("Each test also ran once unmutated.")
    lines.append("")
    lines.append("| Test | Unmutated | Seconds |")
    lines.append("|------|-----------|---------|")
    for key, base in sorted(baselines.items()):
        verdict = "passes" if base["result"] == "survived" else f"fails ({base['result']})"
        lines.append(f"| {key[0]} {key[1]} | {verdict} | {base['seconds']:.0f} |")
    lines.append("")
    counts = {}
    failing = []
    lines.append("The mutants and their results are listed below.")
    lines.append("")
    lines.append("| Id | Unit | Line | Class | Change | Test | Result | Seconds | Note |")
    lines.append("|----|------|------|-------|--------|------|--------|---------|------|")
    for row in results:
        result = row["result"]
        note = row.get("note", "")
        if result == "survived" and row["id"] in proofs:
            result = "survived, proved equivalent"
            note = proofs[row["id"]]
        elif result == "survived" and row["id"] in waivers:
            result = "survived, waived"
            note = waivers[row["id"]]
        counts[result] = counts.get(result, 0) + 1
        if result not in ("killed", "survived, waived", "survived, proved equivalent"):
            failing.append(row["id"])
        change = f"`{row['old']}` to `{row['new']}`".replace("|", "\\|")
        lines.append(f"| {row['id']} | {row['unit']} | {row['file']}:{row['line']} | {row['class']} | {change} | "
                     f"{row['module']} | {result} | {row['seconds']:.0f} | {note.replace('|', '/')} |")
    lines.append("")
    total = len(results)
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    lines.append(f"Of {total} mutants run: {summary}.")
    if excluded:
        lines.append(f"Rows not run (unit not selected): {', '.join(excluded)}.")
    if failing:
        lines.append(f"Rows that are neither killed, proved equivalent nor waived: {', '.join(failing)}.")
    path.write_text("\n".join(lines) + "\n")
    return 1 if failing else 0


# -----------------------------------------------------------------------------
# Selection
# -----------------------------------------------------------------------------
def base_name(row: dict) -> str:
    """The unmutated run of a row's test.

    The correlator's targets each name one test module at one size, and its
    link testbench shares the module name test_link with the jet processor's,
    so its unmutated runs are named after the target.
    """
    if row["target"].startswith("pf-"):
        return f"base_{row['target']}"
    return f"base_{row['module']}"


def select(units: str, ids: str, first: str) -> tuple[list[dict], list[str], dict]:
    """Return the selected rows, the ids left out and the unmutated runs by id.

    Rows of the tests named in first come first, in that order, each test's
    unmutated run ahead of its mutants.
    """
    rows = read_tsv(TABLE)
    unit_set, id_set = set(units.split()), set(ids.split())
    selected = [row for row in rows if (not unit_set or row["unit"] in unit_set) and (not id_set or row["id"] in id_set)]
    excluded = [row["id"] for row in rows if row not in selected]
    bases = {}
    for row in selected:
        name = base_name(row)
        if name in bases and bases[name]["target"] != row["target"]:
            raise SystemExit(f"{row['module']} runs under two targets, {bases[name]['target']} and {row['target']}")
        bases[name] = {"id": name, "target": row["target"], "module": row["module"]}
    rank = {module: index for index, module in enumerate(first.split())}
    selected.sort(key=lambda row: rank.get(row["module"], len(rank)))
    return selected, excluded, bases


def result_path(build: Path, name: str) -> Path:
    return build / "mutants" / name / "result.json"


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    action = parser.add_mutually_exclusive_group(required=True)
    action.add_argument("--list", action="store_true", help="print the ids of the selected runs, unmutated ones first")
    action.add_argument("--run", metavar="ID", help="run one row, or the unmutated test base_MODULE (base_TARGET for the correlator)")
    action.add_argument("--report", action="store_true", help="judge the results of the selected rows")
    parser.add_argument("--units", default="", help="only the rows of these units (space separated)")
    parser.add_argument("--ids", default="", help="only these rows (space separated)")
    parser.add_argument("--first", default="", help="test modules whose rows are listed first (space separated)")
    parser.add_argument("--build", default="build", help="build folder, relative to the project")
    parser.add_argument("--proofs", default="", help="folder of the equivalence proofs of proofs.tsv")
    parser.add_argument("--timeout", type=float, default=900.0, help="wall-clock limit of one test run, s")
    parser.add_argument("--seed", default="1")
    arguments = parser.parse_args()

    build = ROOT / arguments.build
    if not read_tsv(TABLE):
        print(f"{TABLE} has no rows")
        return 1
    selected, excluded, bases = select(arguments.units, arguments.ids, arguments.first)
    if not selected:
        print("no row selected")
        return 1

    if arguments.list:
        order = []
        for row in selected:
            base = base_name(row)
            order += [name for name in (base, row["id"]) if name not in order]
        print(" ".join(order))
        return 0

    if arguments.run:
        rows = {row["id"]: row for row in selected} | bases
        if arguments.run not in rows:
            print(f"{arguments.run}: not a selected row")
            return 1
        row = rows[arguments.run]
        work = build / "mutants" / row["id"]
        result = run_one(row, work, arguments.seed, arguments.timeout)
        result_path(build, row["id"]).write_text(json.dumps(result) + "\n")
        print(f"mutant run {row['id']}: {result['result']} ({result['seconds']:.0f} s)")
        return 0

    waivers = {row["id"]: row["reason"] for row in read_tsv(WAIVERS)}
    if len(waivers) > MAX_WAIVERS:
        print(f"{WAIVERS.name} holds {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        return 1

    # A survivor counts as proved equivalent only when every task of its proof passed
    proofs = {}
    for row in read_tsv(PROOFS):
        folder = Path(arguments.proofs)
        statuses = list(folder.glob(f"{row['id']}/status")) + list(folder.glob(f"{row['id']}_*/status"))
        if statuses and all(path.read_text().startswith("PASS") for path in statuses):
            proofs[row["id"]] = f"{row['proof']}: {row['reason']}"

    def load(name: str) -> dict | None:
        path = result_path(build, name)
        return json.loads(path.read_text()) if path.is_file() else None

    baselines = {}
    for name, base in sorted(bases.items()):
        baselines[(base["target"], base["module"])] = load(name) or dict(base, result="no result", seconds=0.0)
        passes = baselines[(base["target"], base["module"])]["result"] == "survived"
        print(f"unmutated {base['module']}: {'passes' if passes else 'FAILS'}")
    results = []
    for row in sorted(selected, key=lambda row: row["id"]):
        if baselines[(row["target"], row["module"])]["result"] != "survived":
            result = dict(row, result="test fails unmutated", seconds=0.0, note="")
        else:
            result = load(row["id"]) or dict(row, result="no result", seconds=0.0, note="the run left no verdict")
        print(f"{row['id']}  {row['unit']:7} {row['module']:17} {result['result']}")
        results.append(result)

    report = build / "mutants" / "report.md"
    report.parent.mkdir(parents=True, exist_ok=True)
    status = write_report(report, results, baselines, waivers, proofs, excluded)
    print(f"report: {os.path.relpath(report, ROOT)}")
    return status


if __name__ == "__main__":
    sys.exit(main())
