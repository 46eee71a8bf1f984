#!/usr/bin/env python3
# ==============================================================================
# check_results.py : judge cocotb results against the known failures
# ==============================================================================
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

KNOWN_FAILURES = Path(__file__).resolve().parents[1] / "tests" / "known_failures.txt"


def known_failures() -> set[str]:
    names = set()
    if KNOWN_FAILURES.is_file():
        for line in KNOWN_FAILURES.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                names.add(line.split()[0])
    return names


def judge(results: Path) -> tuple[int, list[str], list[str]]:
    """Return the pass count, unexpected failures and known failures."""
    if not results.is_file():
        return 0, [f"{results}: no results file, the run did not complete"], []
    known = known_failures()
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    if not cases:
        return 0, [f"{results}: no test ran"], []
    passed, failed, expected = 0, [], []
    for case in cases:
        name = f"{case.get('classname')}.{case.get('name')}"
        bad = any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
        if not bad:
            passed += 1
        elif name in known:
            expected.append(name)
        else:
            failed.append(name)
    return passed, failed, expected


def main() -> int:
    passed, failed, expected = judge(Path(sys.argv[1]))
    for name in expected:
        print(f"  known failure: {name}")
    for name in failed:
        print(f"  FAILED: {name}")
    if failed and len(sys.argv) > 2 and Path(sys.argv[2]).is_file():
        print("\n".join(Path(sys.argv[2]).read_text(errors="replace").splitlines()[-30:]))
    print(f"{Path(sys.argv[1]).parent.name}: {passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
