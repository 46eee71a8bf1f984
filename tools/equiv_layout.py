#!/usr/bin/env python3
# ==============================================================================
# equiv_layout.py : eqcheck of one routed netlist against its RTL
# ==============================================================================
import argparse
import fnmatch
import json
import re
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path
from string import Template

# eqcheck exit codes
VERDICTS = {0: "pass", 1: "not equivalent", 2: "no answer", 3: "netlist refused", 4: "job refused",
            5: "could not run"}

# Findings of the reference under which an x of the RTL may take any value
X_FINDINGS = ("x", "undriven", "full_case", "parallel_case")

INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(?:#\s*\([^;]*?\)\s*)?(\\\S+|[A-Za-z_][\w$]*)\s*\(",
                      re.S)
NAME = r"(\\\S+\s|[\w$.\[\]]+)"
CLOCK_PIN = re.compile(r"\.CLK\(\s*" + NAME + r"\s*\)")
ALIAS = re.compile(r"^\s*assign\s+" + NAME + r"\s*=\s*" + NAME + r"\s*;", re.M)


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--params", default="")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--layout-input", default="")
    parser.add_argument("--work", required=True)
    parser.add_argument("--job", required=True)
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--dont-use", action="append", default=[])
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--clock", action="append", default=[])
    parser.add_argument("--physical", action="append", default=[])
    parser.add_argument("--budget", type=int, default=900)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--synth", default="gatesyn")
    parser.add_argument("--checker", default="eqcheck")
    return parser.parse_args()


# ------------------------------------------------------------------------------
# Netlist copy without physical-only cells
# ------------------------------------------------------------------------------
def strip_physical(source, target, patterns):
    """Copy the netlist, dropping instances of cells that carry no logic."""
    removed = {}
    kept = []
    for statement in source.read_text().split(";"):
        match = INSTANCE.match(statement)
        if match and any(fnmatch.fnmatchcase(match.group(1), pattern) for pattern in patterns):
            removed[match.group(1)] = removed.get(match.group(1), 0) + 1
            continue
        kept.append(statement)
    target.write_text(";".join(kept))
    return removed


# ------------------------------------------------------------------------------
# Reference checks
# ------------------------------------------------------------------------------
def reference_clocks(reference):
    """Nets at the clock pins of the reference's registers, followed through plain assigns."""
    text = reference.read_text()
    alias = {match.group(1).strip(): match.group(2).strip() for match in ALIAS.finditer(text)}
    clocks = set()
    for match in CLOCK_PIN.finditer(text):
        net = match.group(1).strip()
        seen = set()
        while net in alias and net not in seen:
            seen.add(net)
            net = alias[net]
        clocks.add(net)
    return clocks


def finding_kinds(findings):
    kinds = {}
    if findings.is_file():
        for line in findings.read_text().splitlines():
            words = line.split(None, 1)
            if words:
                kinds.setdefault(words[0], []).append(line)
    return kinds


# ------------------------------------------------------------------------------
# Steps
# ------------------------------------------------------------------------------
def run(command, log, cwd=None, timeout=None):
    with open(log, "w") as out:
        out.write("$ " + shlex.join(command) + "\n")
        out.flush()
        return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, cwd=cwd,
                              timeout=timeout).returncode


def prove(args):
    work = Path(args.work).resolve()
    inputs = work / "in"
    if work.exists():
        shutil.rmtree(work)
    inputs.mkdir(parents=True)
    result = {"layout": args.name, "top": args.top, "params": args.params, "netlist": args.netlist,
              "result": "error", "exit": None, "seconds": 0.0, "notes": []}
    started = time.monotonic()

    def finish(result_text, note=None):
        result["result"] = result_text
        if note:
            result["notes"].append(note)
        result["seconds"] = round(time.monotonic() - started, 1)
        (work / "result.json").write_text(json.dumps(result, indent=2) + "\n")
        print(f"{args.name}: {result['result']} in {result['seconds']} s"
              + (f" ({'; '.join(result['notes'])})" if result["notes"] else ""))
        return 0 if result_text == "pass" else 1

    netlist = Path(args.netlist)
    if not netlist.is_file():
        return finish("no netlist", f"no routed netlist at {netlist}")

    # Netlist copy
    removed = strip_physical(netlist, inputs / "net.v", args.physical)
    if removed:
        result["notes"].append("physical-only cells removed: "
                               + ", ".join(f"{count} {cell}" for cell, count in sorted(removed.items())))

    # Reference and hints from the same RTL
    sources = ["-f", args.filelist]
    params = [word for param in args.params.split() for word in ("-G", param)]
    libs = [word for lib in args.lib for word in ("--lib", lib)]
    status = run([args.synth, "ref", "--top", args.top, *params, *libs, "-o", str(inputs / "ref.v"),
                  "--findings", str(inputs / "ref.findings"), *sources], work / "ref.log")
    if status:
        return finish("error", f"reference not written (exit {status}, see ref.log)")
    dont_use = [word for cell in args.dont_use for word in ("--dont-use", cell)]
    status = run([args.synth, "--top", args.top, *params, *sources, *libs, *dont_use, "--sdc", args.sdc,
                  "--same-polarity", "--threads", str(args.threads), "--stages", str(inputs / "stages"),
                  "-o", str(work / "hints_netlist.v")], work / "hints.log")
    if status:
        return finish("error", f"hint synthesis failed (exit {status}, see hints.log)")

    # Synthesis gives the same netlist for the same text, so a difference from the layout's own
    # input means that the RTL or the constraints changed after the layout was made
    layout_input = Path(args.layout_input) if args.layout_input else None
    if layout_input and layout_input.is_file():
        same = layout_input.read_bytes() == (work / "hints_netlist.v").read_bytes()
        result["notes"].append("hints from the layout's own synthesis netlist" if same else
                               "the layout's synthesis netlist differs from one of the current RTL")

    # Every clock of the reference must be listed
    unlisted = reference_clocks(inputs / "ref.v") - set(args.clock)
    if unlisted:
        return finish("error", f"clocks not listed for the job: {sorted(unlisted)}")

    # An x of the RTL may take any value only where the reference has one
    kinds = finding_kinds(inputs / "ref.findings")
    x_kinds = [kind for kind in X_FINDINGS if kind in kinds]
    golden_x = "dont_care" if x_kinds else "free"
    if x_kinds:
        result["notes"].append("golden_x dont_care for findings " + ", ".join(
            line for kind in x_kinds for line in kinds[kind]))
    if "stop" in kinds or "latch" in kinds:
        return finish("error", "reference findings: " + "; ".join(kinds.get("stop", []) + kinds.get("latch", [])))

    # Job file
    quoted = lambda items: ", ".join(f"'{item}'" for item in items)
    job = Template(Path(args.job).read_text()).substitute(
        top=args.top, libs=quoted(args.lib), clocks=quoted(args.clock), golden_x=golden_x,
        budget=args.budget, threads=args.threads)
    (work / "job.yaml").write_text(job)

    # Proof, in the real folder with the inputs one level below
    proof_start = time.monotonic()
    try:
        status = run([args.checker, "--config", "job.yaml"], work / "run.log", cwd=work,
                     timeout=args.budget + 300)
    except subprocess.TimeoutExpired:
        return finish("no answer", f"checker still running {args.budget + 300} s after start")
    finally:
        result["checker_seconds"] = round(time.monotonic() - proof_start, 1)
    result["exit"] = status
    result["verdict"] = verdict_of(work / "run.log")

    # A control hazard is taken again without the control rule, to tell whether it is the only
    # open point. The layout still fails.
    if status == 2 and "control-hazard" in result["verdict"]:
        diagnostic = job.replace("'report.json'", "'report_control_off.json'")
        diagnostic = diagnostic.replace("'eqcheck.log'", "'eqcheck_control_off.log'") + "control_rule: off\n"
        (work / "job_control_off.yaml").write_text(diagnostic)
        try:
            off = run([args.checker, "--config", "job_control_off.yaml"], work / "run_control_off.log", cwd=work,
                      timeout=args.budget + 300)
        except subprocess.TimeoutExpired:
            off = "none, out of time"
        result["notes"].append(f"without the control rule: exit {off}, "
                               + (verdict_of(work / "run_control_off.log") or "no verdict"))
    return finish(VERDICTS.get(status, "error"), None if status in VERDICTS else f"exit {status}")


def verdict_of(log):
    lines = [line for line in log.read_text(errors="replace").splitlines() if "Verdict:" in line]
    return lines[-1].split("Verdict:", 1)[1].strip() if lines else ""


if __name__ == "__main__":
    sys.exit(prove(parse_args()))
