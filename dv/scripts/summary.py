#!/usr/bin/env python3
# ==============================================================================
# summary.py : closing count over every results file of a run
# ==============================================================================
import sys
from pathlib import Path

from check_results import judge


def main() -> int:
    total_passed, total_failed, total_known = 0, [], []
    for results in sorted(Path(sys.argv[1]).rglob("results*.xml")):
        passed, failed, known = judge(results)
        total_passed += passed
        total_failed += failed
        total_known += known
    for name in total_known:
        print(f"known failure: {name}")
    if len(sys.argv) > 2 and sys.argv[2] != "0":
        total_failed.append("a test target stopped before its results were complete")
    for name in total_failed:
        print(f"FAILED: {name}")
    print(f"Tests: {total_passed} passed, {len(total_failed)} failed")
    return 1 if total_failed or total_passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
