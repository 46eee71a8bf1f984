#!/usr/bin/env python3
# ==============================================================================
# equiv_summary.py : table of the layout equivalence results
# ==============================================================================
import json
import subprocess
import sys
from pathlib import Path


def checker_version(checker):
    try:
        return subprocess.run([checker, "--version"], capture_output=True, text=True).stdout.strip()
    except OSError:
        return f"{checker} not found"


def main() -> int:
    build, checker, layouts = Path(sys.argv[1]), sys.argv[2], sys.argv[3:]
    if not layouts:
        print("pnr-equiv: no layouts listed")
        return 1
    rows = []
    for name in layouts:
        path = build / name / "result.json"
        if not path.is_file():
            rows.append((name, "not run", "-", "-", "the run left no result"))
            continue
        try:
            result = json.loads(path.read_text())
            outcome, seconds = result["result"], float(result["seconds"])
            notes = "; ".join(result.get("notes", []))
            proof = result.get("checker_seconds")
            proof = "-" if proof is None else f"{float(proof):.1f}"
        except (OSError, ValueError, TypeError, KeyError, AttributeError) as error:
            rows.append((name, "unreadable", "-", "-", f"{path}: {error!r}"))
            continue

        # A pass stands only with the checker's own exit 0 behind it.
        if outcome == "pass" and result.get("exit") != 0:
            outcome, notes = "error", f"pass recorded with exit {result.get('exit')}"
        if outcome != "pass" and result.get("verdict"):
            notes = "; ".join(filter(None, [result["verdict"], notes]))
        rows.append((name, outcome, f"{seconds:.1f}", proof, notes))

    lines = [f"Equivalence of each routed layout against its RTL ({checker_version(checker)}).", "",
             "| Layout | Result | Time (s) | Proof (s) | Notes |", "|---|---|---|---|---|"]
    lines += [f"| {name} | {result} | {seconds} | {proof} | {notes} |" for name, result, seconds, proof, notes in rows]
    passed = sum(1 for row in rows if row[1] == "pass")
    lines += ["", f"{passed} passed, {len(rows) - passed} failed"]
    text = "\n".join(lines) + "\n"
    build.mkdir(parents=True, exist_ok=True)
    (build / "summary.md").write_text(text)
    print(text, end="")
    return 0 if passed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
