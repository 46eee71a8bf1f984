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
        result = json.loads(path.read_text())
        notes = "; ".join(result.get("notes", []))
        if result["result"] != "pass" and result.get("verdict"):
            notes = "; ".join(filter(None, [result["verdict"], notes]))
        proof = result.get("checker_seconds")
        rows.append((name, result["result"], f"{result['seconds']:.1f}",
                     "-" if proof is None else f"{proof:.1f}", notes))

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
