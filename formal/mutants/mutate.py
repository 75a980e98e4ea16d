#!/usr/bin/env python3
"""Write a mutated copy of one RTL file from a row of the mutant table."""
import argparse
import csv
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants.tsv"


def table_row(mutant):
    with open(TABLE, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    for row in csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE):
        if row["id"] == mutant:
            return row
    sys.exit(f"mutate: {mutant} is not in {TABLE}")


def replace_once(text, old, new, where):
    count = text.count(old)
    if count != 1:
        sys.exit(f"mutate: '{old.strip()}' occurs {count} times in {where}, expected once")
    return text.replace(old, new)


def replace_row(text, row):
    """The row's edit on the line that holds its old text, the one nearest its line number as the
    mutant runner picks it, because a reset value can also appear as a later clear."""
    lines = text.splitlines(keepends=True)
    hits = [i for i, line in enumerate(lines) if line.split("//")[0].strip() == row["old"]]
    if not hits:
        sys.exit(f"mutate: no line of {row['file']} reads '{row['old']}'")
    index = min(hits, key=lambda i: abs(i + 1 - int(row["line"])))
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    return "".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--id", help="mutant id in the table")
    parser.add_argument("--file", help="RTL file, when no id is given")
    parser.add_argument("--edit", nargs=2, action="append", default=[], metavar=("OLD", "NEW"),
                        help="further one-line edit, for the non-equivalent controls")
    parser.add_argument("--rename", nargs=2, metavar=("MODULE", "NEW"), help="rename the module")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    row = table_row(args.id) if args.id else None
    path = row["file"] if row else args.file
    edits = [tuple(edit) for edit in args.edit]
    if not path or not (row or edits):
        sys.exit("mutate: give --id, or --file with at least one --edit")

    text = (ROOT / path).read_text()
    if row:
        text = replace_row(text, row)
    for old, new in edits:
        text = replace_once(text, old, new, path)
    if args.rename:
        text = replace_once(text, f"module {args.rename[0]} (", f"module {args.rename[1]} (", path)

    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(text)


if __name__ == "__main__":
    main()
