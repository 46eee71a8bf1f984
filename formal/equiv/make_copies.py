#!/usr/bin/env python3
# =============================================================================
# make_copies.py : renamed mutant copies for equivalence proofs
# =============================================================================
"""Write a mutated copy of the RTL with every module renamed.

The copy of each file in --files takes the mutant of the given row of the
mutant table, and every module declared in those files gets the suffix
_mutant, so both designs elaborate side by side in one proof.
"""
import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SUFFIX = "_mutant"


def row_of(mutant: str) -> dict:
    lines = [line for line in TABLE.read_text().splitlines() if line.strip()]
    header = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(header, line.split("\t")))
        if row["id"] == mutant:
            return row
    sys.exit(f"{mutant}: not in the mutant table")


def main() -> None:
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("--out", required=True)
    parser.add_argument("--files", nargs="+", required=True)
    args = parser.parse_args()

    row = row_of(args.mutant)
    sources = {name: (ROOT / name).read_text() for name in args.files}
    if row["file"] not in sources:
        sys.exit(f"{args.mutant}: {row['file']} is not among the copied files")

    # Mutate
    lines = sources[row["file"]].splitlines(keepends=True)
    number = int(row["line"])
    current = lines[number - 1]
    if current.split("//", 1)[0].strip() != row["old"]:
        sys.exit(f"{args.mutant}: line {number} now reads: {current.strip()}")
    indent = current[:len(current) - len(current.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    sources[row["file"]] = "".join(lines)

    # Rename every module of the copied files
    modules = set()
    for text in sources.values():
        modules.update(re.findall(r"^\s*module\s+(\w+)", text, flags=re.M))
    pattern = re.compile(r"\b(" + "|".join(sorted(modules)) + r")\b")

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for name, text in sources.items():
        target = out / Path(name).name
        target.write_text(pattern.sub(lambda match: match.group(1) + SUFFIX, text))
        print(target)


if __name__ == "__main__":
    main()
