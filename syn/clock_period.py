# ==============================================================================
# clock_period.py : clock period of the constraint file and a layout
# ==============================================================================
import re
from pathlib import Path

SDC_PATH = Path(__file__).resolve().parent / "pjt_top.sdc"
PERIOD_TOLERANCE = 0.001

SDC_LINE_RE = re.compile(r"^\s*set\s+clock_period\b")
SDC_VALUE_RE = re.compile(r"^\s*set\s+clock_period\s+(\d+(?:\.\d+)?)\s*$")
CLOCK_LINE_RE = re.compile(r"^\s*create_clock\b")
CLOCK_VALUE_RE = re.compile(r"\s-period\s+(\d+(?:\.\d+)?)(?:\s|$)")


def read_period(path: Path, line_re=SDC_LINE_RE, value_re=SDC_VALUE_RE) -> float:
    """The period on the one line of path that line_re finds; ValueError if there is not exactly one."""
    if not path.is_file():
        raise ValueError(f"missing {path}")
    lines = [(number, line) for number, line in enumerate(path.read_text().splitlines(), 1)
             if line_re.match(line)]
    if len(lines) != 1:
        raise ValueError(f"{path}: {len(lines)} lines of the form {line_re.pattern!r}, not one")
    number, line = lines[0]
    match = value_re.search(line)
    if not match:
        raise ValueError(f"{path}:{number}: unparsed line: {line!r}")
    return float(match.group(1))


def read_layout_period(path: Path) -> float:
    return read_period(path, CLOCK_LINE_RE, CLOCK_VALUE_RE)


def period_text(period: float) -> str:
    return f"{period:.4f}".rstrip("0").rstrip(".")
