#!/usr/bin/env python3
"""Write the mutated copy of one RTL file of the mutant table."""

import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="mutant id, e.g. m011")
    parser.add_argument("out", help="folder for the mutated file, under build/")
    parser.add_argument("--table", default=str(ROOT / "scripts" / "mutants" / "table.tsv"))
    args = parser.parse_args()

    # Find the row
    row = None
    for line in Path(args.table).read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if fields[0] == args.id:
            row = fields
    if row is None:
        sys.exit(f"mutate: {args.id} is not in {args.table}")
    path, number, old, new = row[1], int(row[2]), row[3], row[4]

    # Take the numbered line, or else the one line that holds the old text
    lines = (ROOT / path).read_text().splitlines(keepends=True)
    hits = [number - 1]
    if number > len(lines) or lines[number - 1].strip() != old:
        hits = [index for index, text in enumerate(lines) if text.strip() == old]
    if len(hits) != 1:
        sys.exit(f"mutate: {args.id}: the line is found {len(hits)} times in {path}")
    text = lines[hits[0]]
    indent = text[: len(text) - len(text.lstrip())]
    lines[hits[0]] = indent + new + "\n"

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    target = out / Path(path).name
    target.write_text("".join(lines))
    print(f"mutate: {args.id} written to {target}")


if __name__ == "__main__":
    main()
