#!/usr/bin/env python3
# ==============================================================================
# sv_result.py : results file for a plain SystemVerilog testbench run
# ==============================================================================
import sys
from pathlib import Path
from xml.sax.saxutils import escape


def main() -> int:
    name, status, log, results = sys.argv[1], int(sys.argv[2]), Path(sys.argv[3]), Path(sys.argv[4])
    text = log.read_text(errors="replace") if log.is_file() else ""
    case = f'<testcase classname="{escape(results.parent.name)}" name="{escape(name)}">'
    if status != 0:
        tail = escape("\n".join(text.splitlines()[-30:]))
        case += f'<failure message="exit {status}">{tail}</failure>'
        print("\n".join(text.splitlines()[-30:]))
    case += "</testcase>"
    results.write_text(f'<?xml version="1.0"?>\n<testsuites><testsuite name="{escape(name)}">'
                       f"{case}</testsuite></testsuites>\n")
    print(f"{results.parent.name}: {int(status == 0)} passed, {int(status != 0)} failed")
    return 1 if status else 0


if __name__ == "__main__":
    sys.exit(main())
