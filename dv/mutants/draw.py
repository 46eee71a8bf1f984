#!/usr/bin/env python3
# =============================================================================
# draw.py : draw the one-line RTL mutants
# =============================================================================
"""Draw the mutant table once.

The candidate lines of every unit are shuffled by shuf with a committed random
source, and the shuffled order is walked until each unit and each class has its
quota. The table is never redrawn: with --add N the same walk appends N rows
from lines not yet in it, with as many control rows as bring the block back to
half control.
"""
import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
RTL = ROOT / "rtl"
TABLE = HERE / "mutants.tsv"
REMOVED = HERE / "removed.tsv"
RANDOM_SOURCE = HERE / "random_source"
SEED = b"pjt mutants draw 1"
RANDOM_BYTES = 1 << 16

TOTAL = 30
EXCLUDED = {"pjt_pkg.sv", "pjt_top.sv", "pjt_bdt_pkg.sv", "pjt_bdt_top.sv", "pjt_bdt_mass_table.sv",
            "pjt_pf_pkg.sv", "pjt_pf_top.sv", "pjt_pf_recip_table.sv"}

# Files of the classifier and the correlator; every other file belongs to the
# jet processor. The shared register and input modules are built by every block
# that uses them, but their lines count toward the correlator alone, whose
# register and error tests already exercise them. This keeps one row per line
# and leaves the other blocks' units as they were drawn.
CLASSIFIER_PREFIX = "pjt_bdt_"
CORRELATOR_PREFIX = "pjt_pf_"
CORRELATOR_SHARED = {"pjt_apb_port.sv", "pjt_counter.sv", "pjt_error_log.sv", "pjt_input_timer.sv"}
COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "target", "module"]

# -----------------------------------------------------------------------------
# Units and the test that should catch a fault in each file
# -----------------------------------------------------------------------------
UNIT_PREFIXES = [
    ("pjt_pf_input", "pf_input"),
    ("pjt_pf_vertex", "pf_vertex"),
    ("pjt_pf_link", "pf_link"),
    ("pjt_pf_puppi", "pf_puppi"),
    ("pjt_pf_sort", "pf_sort"),
    ("pjt_pf_out", "pf_out"),
    ("pjt_pf_regs", "pf_regs"),
    ("pjt_apb_port", "pf_regs"),
    ("pjt_counter", "pf_regs"),
    ("pjt_error_log", "pf_regs"),
    ("pjt_input_timer", "pf_input"),
    ("pjt_bdt_input", "bdt_input"),
    ("pjt_bdt_merge", "bdt_merge"),
    ("pjt_bdt_feature", "bdt_feature"),
    ("pjt_bdt_engine", "bdt_engine"),
    ("pjt_bdt_score", "bdt_score"),
    ("pjt_bdt_out", "bdt_out"),
    ("pjt_bdt_regs", "bdt_regs"),
    ("pjt_link", "link"),
    ("pjt_regs", "regs"),
    ("pjt_pileup", "pileup"),
    ("pjt_window", "window"),
    ("pjt_seed", "seed"),
    ("pjt_sort", "sort"),
    ("pjt_out", "out"),
    ("pjt_map", "map"),
    ("pjt_tag", "tag"),
    ("pjt_ram", "common"),
    ("pjt_reset_sync", "common"),
]

# The common storage and reset wrappers are no unit of their own, so they take
# no minimum share.
NO_MINIMUM = {"common"}

UNIT_TEST = {
    "link": ("test-unit-link", "test_link"),
    "sort": ("test-unit-sort", "test_sort"),
    "map": ("test-unit-tag", "test_tag"),
    "tag": ("test-unit-tag", "test_tag"),
    "regs": ("sim", "test_top_config"),
    "pileup": ("sim", "test_top_corners"),
    "window": ("sim", "test_top_corners"),
    "seed": ("sim", "test_top_corners"),
    "out": ("sim", "test_top_corners"),
    "bdt_input": ("bdt-top-errors-default", "test_bdt_errors"),
    "bdt_merge": ("bdt-top-random-default", "test_bdt_random"),
    "bdt_feature": ("bdt-top-random-default", "test_bdt_random"),
    "bdt_engine": ("bdt-unit-engine", "test_engine"),
    "bdt_score": ("bdt-top-random-default", "test_bdt_random"),
    "bdt_out": ("bdt-top-random-default", "test_bdt_random"),
    "bdt_regs": ("bdt-top-registers-default", "test_bdt_registers"),
    "pf_input": ("pf-top-errors-default", "test_pf_errors"),
    "pf_vertex": ("pf-top-random-default", "test_pf_random"),
    "pf_link": ("pf-unit-link", "test_link"),
    "pf_puppi": ("pf-top-random-default", "test_pf_random"),
    "pf_sort": ("pf-top-random-default", "test_pf_random"),
    "pf_out": ("pf-top-random-default", "test_pf_random"),
    "pf_regs": ("pf-top-registers-default", "test_pf_registers"),
}

FILE_TEST = {
    "pjt_regs_counters.sv": ("sim", "test_top_links"),
    "pjt_ram.sv": ("test-unit-link", "test_link"),
    "pjt_reset_sync.sv": ("sim", "test_top_config"),
}


def unit_of(name: str) -> str:
    for prefix, unit in UNIT_PREFIXES:
        if name.startswith(prefix):
            return unit
    raise ValueError(f"{name}: no unit")


def test_of(name: str) -> tuple[str, str]:
    return FILE_TEST.get(name) or UNIT_TEST[unit_of(name)]


def block_of(name: str) -> str:
    if name.startswith(CLASSIFIER_PREFIX):
        return "classifier"
    if name.startswith(CORRELATOR_PREFIX) or name in CORRELATOR_SHARED:
        return "correlator"
    return "jet"


# -----------------------------------------------------------------------------
# Lines that hold logic
# -----------------------------------------------------------------------------
DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|input|output|inout|"
    r"module|endmodule|function|endfunction|task|endtask|import|package|endpackage|genvar|"
    r"always_ff|always_comb|always_latch|always|initial|enum|struct|"
    r"[a-z_]+_t\b|[a-z_]+_e\b|\}|\)|#\(|\.[A-Za-z_]|pjt_\w+\s|`)"
)
SKIP_ANYWHERE = re.compile(r"\$error|\$fatal|\$display|\$clog2|begin\s*:|\bfor\s*\(|unused")
CASE_ITEM = re.compile(r"^\s*[A-Za-z_][\w.]*(\s*,\s*[A-Za-z_][\w.]*)*\s*:\s*(begin\b|[^:=]*=)")
LOGIC_START = re.compile(r"^\s*(assign\b|if\s*\(|end\s+else\s+if\s*\(|else\s+if\s*\(|return\b|case\s*\(|unique\s+case)")
ASSIGNMENT = re.compile(r"^\s*[A-Za-z_][\w.\[\]+:\-\s']*?(<=|=)(?!=)")

CONTROL_WORDS = re.compile(
    r"valid|state|count|enable|_en\b|\ben_|rst|reset|first|last|ready|lock|marker|ctl|start|"
    r"done|busy|hold|apply|clear|psel|penable|pready|slverr|error|sync|drain|pending|word_|"
    r"slot|addr|decode|write|load|epoch|restart|skip|sticky|stall|flag|phase|ptr|_op\b|fetch|"
    r"lost|mismatch|incomplete|complete|access|lane|hold|ring_q|ring_d|continue|accept|due\b"
)


def strip_comment(text: str) -> str:
    return text.split("//", 1)[0].rstrip()


def logic_lines(path: Path) -> list[tuple[int, str, str]]:
    """Return (line number, code, class) for every line holding logic."""
    lines = []
    statement_open = False
    statement_skip = False
    statement_class = "data"
    declaration_open = False
    in_function = False
    labels = []
    text = [strip_comment(raw) for raw in path.read_text().splitlines()]
    for number, code in enumerate(text, start=1):
        stripped = code.strip()
        inside_unused = any("unused" in label for label in labels)
        for match in re.finditer(r"\b(begin(\s*:\s*\w+)?|end)\b", code):
            if match.group(0) == "end":
                if labels:
                    labels.pop()
            else:
                labels.append(match.group(2) or "")
        if not stripped:
            continue
        if re.match(r"^\s*function\b", code):
            in_function = True
        elif stripped.startswith("endfunction"):
            in_function = False
        is_declaration = bool(DECLARATION.match(code))
        if declaration_open or (is_declaration and not statement_open):
            declaration_open = not stripped.endswith((";", "begin", "end", ",", "(", ")")) or (
                declaration_open and not stripped.endswith(";")
            )
            if stripped.startswith(("always", "function", "module", "endmodule")):
                declaration_open = False
            continue
        continuation = statement_open
        starts_statement = bool(LOGIC_START.match(code) or ASSIGNMENT.match(code))
        holds_logic = continuation or starts_statement or bool(CASE_ITEM.match(code))
        if stripped in ("begin", "end", "endcase", "else", "end else", "end else begin") or stripped.startswith(
            ("default", "endcase", "case", "unique case")
        ):
            holds_logic = False
        skip = bool(SKIP_ANYWHERE.search(code)) or (continuation and statement_skip) or inside_unused
        skip = skip or overwritten_default(stripped, text[number:number + 4])
        if continuation:
            line_class = statement_class
        elif CASE_ITEM.match(code) or re.match(r"^(end\s+)?(else\s+)?if\s*\(", stripped):
            line_class = "control"
        elif in_function:
            line_class = "data"
        else:
            line_class = classify(stripped)
        if holds_logic and not skip:
            lines.append((number, stripped, line_class))
        if starts_statement and not continuation:
            statement_skip = skip
            statement_class = line_class
        if continuation or starts_statement:
            statement_open = not stripped.endswith((";", "begin", "end"))
    return lines


def overwritten_default(code: str, following: list[str]) -> bool:
    """A blocking fill default that the next lines overwrite part by part."""
    match = re.match(r"^([A-Za-z_]\w*)\s*=\s*('0|'1|\d+'[bdh]0+);$", code)
    if not match:
        return False
    part = re.compile(rf"\b{match.group(1)}\s*(\[[^\]]*\]|\.\w+)\s*=(?!=)")
    return any(part.search(line) for line in following)


def classify(code: str) -> str:
    """Control when the target names control state."""
    match = re.match(r"^(assign\s+)?([A-Za-z_][\w.\[\]]*)\s*(<=|=)(?!=)", code)
    words = match.group(2) if match else code
    return "control" if CONTROL_WORDS.search(words) else "data"


# -----------------------------------------------------------------------------
# Fault operators, tried in this order from a drawn start
# -----------------------------------------------------------------------------
def split_target(code: str) -> tuple[str, str]:
    """Split an assignment into its target and the expression it takes."""
    match = re.match(r"^((assign\s+)?[A-Za-z_][\w.\[\]+:\-\s']*?(<=|=)(?!=))", code)
    if match and not code.startswith(("if", "else", "end", "return")):
        return match.group(1), code[match.end():]
    match = re.match(r"^([A-Za-z_][\w.]*(\s*,\s*[A-Za-z_][\w.]*)*\s*:\s*(begin\b)?\s*)", code)
    if CASE_ITEM.match(code) and match:
        head, tail = split_target(code[match.end():]) if code[match.end():] else ("", "")
        return code[:match.end()] + head, tail
    return "", code


def depth_map(text: str) -> list[int]:
    depth, depths = 0, []
    for char in text:
        if char in "([{":
            depth += 1
        depths.append(depth)
        if char in ")]}":
            depth -= 1
    return depths


def bracket_depth_map(text: str) -> list[int]:
    depth, depths = 0, []
    for char in text:
        if char == "[":
            depth += 1
        depths.append(depth)
        if char == "]":
            depth -= 1
    return depths


def op_eq_ne(expr: str):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", expr)
    if not match:
        return None
    swap = "!=" if match.group(1) == "==" else "=="
    return expr[:match.start()] + swap + expr[match.end():], f"swap {match.group(1)} and {swap}"


def op_relational(expr: str):
    for match in re.finditer(r"(?<![<>=!\-])(<=|>=|<|>)(?![<>=])", expr):
        token = match.group(1)
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[token]
        return expr[:match.start()] + swap + expr[match.end():], f"swap {token} and {swap}"
    return None


def op_add_sub(expr: str):
    brackets = bracket_depth_map(expr)
    for match in re.finditer(r"(?<=[\w)\]'])\s*([+\-])(?![+\-:=])", expr):
        position = match.start(1)
        if brackets[position]:
            continue
        swap = "-" if match.group(1) == "+" else "+"
        return expr[:position] + swap + expr[position + 1:], f"swap {match.group(1)} and {swap}"
    return None


def op_constant(expr: str):
    brackets = bracket_depth_map(expr)
    pattern = r"(?<![\w'])(\d+)?'([bdh])([0-9a-fA-F_]+)|(?<![\w'])'([01])(?![\w'])|(?<![\w'.])(\d+)(?![\w'.])"
    for match in re.finditer(pattern, expr):
        if brackets[match.start()]:
            continue
        if match.group(4) is not None:
            new = "'1" if match.group(4) == "0" else "'0"
        elif match.group(3) is not None:
            base = {"b": 2, "d": 10, "h": 16}[match.group(2)]
            value = int(match.group(3).replace("_", ""), base)
            width = int(match.group(1)) if match.group(1) else 32
            value = value + 1 if value + 1 < (1 << width) else value - 1
            digits = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[base]
            new = f"{match.group(1) or ''}'{match.group(2)}{digits}"
        else:
            new = str(int(match.group(5)) + 1)
        old = match.group(0)
        return expr[:match.start()] + new + expr[match.end():], f"constant {old} to {new}"
    return None


def operand_end(expr: str, start: int) -> int:
    """End of the operand that starts at start, at its own nesting depth."""
    depth = 0
    position = start
    while position < len(expr):
        char = expr[position]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                return position
            depth -= 1
        elif depth == 0 and (expr.startswith("&&", position) or expr.startswith("||", position)
                             or char in ";?:,"):
            return position
        position += 1
    return position


def op_drop_term(expr: str):
    match = re.search(r"\s*(&&|\|\|)\s*", expr)
    if not match:
        return None
    end = operand_end(expr, match.end())
    dropped = expr[match.end():end].strip()
    if not dropped:
        return None
    return expr[:match.start()] + expr[end:], f"drop term {dropped} of {match.group(1)}"


def op_swap_arms(expr: str):
    depths = depth_map(expr)
    question = expr.find("?")
    if question < 0:
        return None
    level = depths[question]
    colon = next((i for i in range(question + 1, len(expr))
                  if expr[i] == ":" and depths[i] == level and bracket_depth_map(expr)[i] == bracket_depth_map(expr)[question]), None)
    if colon is None:
        return None
    end = colon + 1
    while end < len(expr) and not (depths[end] < level or (depths[end] == level and expr[end] in ";,)")):
        if expr[end] == ")" and depths[end] == level:
            break
        end += 1
    first = expr[question + 1:colon].strip()
    second = expr[colon + 1:end].strip()
    if not first or not second or first == second:
        return None
    new = expr[:question + 1] + " " + second + " : " + first + expr[end:]
    return new, "swap the arms of ?:"


def op_bit_index(expr: str):
    match = re.search(r"\[(\d+)\]", expr)
    if not match:
        return None
    value = int(match.group(1))
    new = value - 1 if value > 0 else value + 1
    return expr[:match.start()] + f"[{new}]" + expr[match.end():], f"bit index {value} to {new}"


def condition_of(expr: str):
    match = re.match(r"^((end\s+)?(else\s+)?if\s*)\(", expr)
    if not match:
        return None
    start = match.end() - 1
    depths = depth_map(expr)
    end = next((i for i in range(start + 1, len(expr)) if expr[i] == ")" and depths[i] == depths[start]), None)
    if end is None:
        return None
    return start, end


def op_invert(expr: str):
    span = condition_of(expr)
    if span:
        start, end = span
        return expr[:start + 1] + "!(" + expr[start + 1:end] + ")" + expr[end:], "invert the condition"
    return None


def op_stick(expr: str):
    span = condition_of(expr)
    if span:
        start, end = span
        return expr[:start + 1] + "1'b1" + expr[end:], "stick the condition at 1"
    return None


def op_bitwise(expr: str):
    match = re.search(r"(?<=[\w)\]'\s])(?<![&|^~])\s([&|])\s(?![&|])", expr)
    if not match:
        return None
    swap = "|" if match.group(1) == "&" else "&"
    return expr[:match.start(1)] + swap + expr[match.end(1):], f"swap {match.group(1)} and {swap}"


OPERATORS = [op_invert, op_eq_ne, op_relational, op_add_sub, op_constant, op_drop_term,
             op_swap_arms, op_bit_index, op_stick, op_bitwise]


def mutate(code: str, start: int):
    """The first operator from start that changes the line."""
    head, expr = split_target(code)
    for step in range(len(OPERATORS)):
        operator = OPERATORS[(start + step) % len(OPERATORS)]
        result = operator(expr)
        if result and head + result[0] != code:
            return head + result[0], result[1]
    return None


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
def make_random_source() -> None:
    if RANDOM_SOURCE.is_file():
        return
    blocks = bytearray()
    counter = 0
    while len(blocks) < RANDOM_BYTES:
        blocks += hashlib.sha256(SEED + counter.to_bytes(8, "big")).digest()
        counter += 1
    RANDOM_SOURCE.write_bytes(bytes(blocks[:RANDOM_BYTES]))


def shuf(items: list[str]) -> list[str]:
    result = subprocess.run(["shuf", f"--random-source={RANDOM_SOURCE}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def shuf_starts(count: int) -> list[int]:
    result = subprocess.run(["shuf", f"--random-source={RANDOM_SOURCE}", "-r", "-n", str(count),
                             "-i", f"0-{len(OPERATORS) - 1}"], capture_output=True, text=True, check=True)
    return [int(value) for value in result.stdout.split()]


def candidates(block: str) -> dict[str, dict]:
    pool = {}
    for path in sorted(RTL.glob("pjt_*.sv")):
        if path.name in EXCLUDED:
            continue
        if block_of(path.name) != block:
            continue
        for number, code, line_class in logic_lines(path):
            key = f"{path.name}:{number}"
            pool[key] = {"file": f"rtl/{path.name}", "line": number, "old": code,
                         "unit": unit_of(path.name), "class": line_class}
    return pool


def quotas(pool: dict[str, dict], total: int) -> dict[str, int]:
    """Share by lines of logic, at least one for every unit."""
    sizes = {}
    for entry in pool.values():
        sizes[entry["unit"]] = sizes.get(entry["unit"], 0) + 1
    share = {unit: (0 if unit in NO_MINIMUM else 1) for unit in sizes}
    left = total - sum(share.values())
    lines = sum(sizes.values())
    exact = {unit: total * sizes[unit] / lines for unit in sizes}
    while left > 0:
        unit = max(sizes, key=lambda name: (exact[name] - share[name], name))
        share[unit] += 1
        left -= 1
    return share


def read_table(path: Path = TABLE) -> list[dict]:
    """Rows of a table whose first line names its columns."""
    if not path.is_file():
        return []
    rows = path.read_text().splitlines()
    return [dict(zip(rows[0].split("\t"), row.split("\t"))) for row in rows[1:] if row.strip()]


def write_table(rows: list[dict]) -> None:
    text = "\t".join(COLUMNS) + "\n"
    for row in rows:
        text += "\t".join(str(row[column]) for column in COLUMNS) + "\n"
    TABLE.write_text(text)


def still_stands(row: dict) -> bool:
    """A removed row keeps its line only while the line holds its old text.

    A row whose line is gone after a rewrite leaves its number free, because
    another line may stand there now.
    """
    if "old" not in row:
        return True
    path = ROOT / row["file"]
    if not path.is_file():
        return False
    lines = path.read_text().splitlines()
    number = int(row["line"])
    return number <= len(lines) and strip_comment(lines[number - 1]).strip() == row["old"]


def class_quotas(existing: list[dict], block: str, count: int) -> dict[str, int]:
    """Control rows that bring the block's live rows back to half, data the rest."""
    live = [row for row in existing if block_of(Path(row["file"]).name) == block]
    if not live:
        return {"control": count // 2, "data": count - count // 2}
    control = sum(row["class"] == "control" for row in live)
    wanted = (len(live) + count) // 2 - control
    control_left = min(max(wanted, 0), count)
    return {"control": control_left, "data": count - control_left}


def walk(pool, order, starts, unit_left, class_left, taken):
    rows = []
    for index, key in enumerate(order):
        entry = pool[key]
        if key in taken:
            continue
        if unit_left is not None and unit_left.get(entry["unit"], 0) <= 0:
            continue
        if class_left[entry["class"]] <= 0:
            continue
        mutation = mutate(entry["old"], starts[index])
        if mutation is None:
            continue
        rows.append(dict(entry, new=mutation[0], note=mutation[1]))
        taken.add(key)
        if unit_left is not None:
            unit_left[entry["unit"]] -= 1
        class_left[entry["class"]] -= 1
        if sum(class_left.values()) == 0:
            break
    return rows


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--add", type=int, default=0, help="append this many rows to the table")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--block", choices=("jet", "classifier", "correlator"), default="jet",
                        help="draw from the lines of this block; the rows of later blocks take unit quotas")
    arguments = parser.parse_args()

    make_random_source()
    pool = candidates(arguments.block)
    if arguments.list:
        for key, entry in pool.items():
            print(f"{key}\t{entry['unit']}\t{entry['class']}\t{entry['old']}")
        return 0

    existing = read_table()
    if existing and not arguments.add:
        print(f"{TABLE.name} exists with {len(existing)} rows; it is never redrawn (use --add N)")
        return 1

    order = shuf(list(pool))
    starts = shuf_starts(len(order))
    removed = read_table(REMOVED)
    taken = {f"{Path(row['file']).name}:{row['line']}" for row in existing + removed if still_stands(row)}
    count = arguments.add or TOTAL
    class_left = class_quotas(existing, arguments.block, count)
    unit_left = None if arguments.add and arguments.block == "jet" else quotas(pool, count)
    rows = walk(pool, order, starts, unit_left, class_left, taken)
    if len(rows) != count:
        print(f"drew {len(rows)} of {count} rows; quotas left {unit_left} {class_left}")
        return 1

    first_id = 1 + max((int(row["id"][1:]) for row in existing + removed), default=0)
    for offset, row in enumerate(sorted(rows, key=lambda item: (item["file"], item["line"]))):
        row["id"] = f"m{first_id + offset:02d}"
        row["target"], row["module"] = test_of(Path(row["file"]).name)
    rows.sort(key=lambda item: int(item["id"][1:]))
    write_table(existing + rows)
    for row in rows:
        print(f"{row['id']}  {row['file']}:{row['line']}  {row['class']:7}  {row['note']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
