#!/usr/bin/env python3
"""Draw mutant lines across the units' RTL."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import common  # noqa: E402

SKIP_RE = re.compile(
    r"^\s*(//|/\*|\*|`|(logic|wire|reg|bit|int|localparam|parameter|typedef|input|output|"
    r"module|endmodule|import|function|task|return|genvar|for|case|unique|priority)\b)"
)
ASSERT_RE = re.compile(r"\b(assert|assume|cover|property|sequence)\b")
RESET_RE = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(\s*!?\s*rst\s*\)")
CONTROL_LHS_RE = re.compile(r"(state|valid|ready|count|cnt|ptr|pointer|credit|busy|pending|full|empty)", re.I)


def block_lines(path):
    """Yield (number, text, in_process) for each line of one file."""
    depth = 0
    in_process = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.split("//", 1)[0]
        if re.search(r"\balways_(ff|comb)\b", code):
            in_process = True
            depth = 0
        yield number, text, in_process
        if in_process:
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            if depth <= 0 and re.search(r"\bend\b|;", code):
                in_process = False


def is_control(text, in_process):
    if not in_process:
        return False
    stripped = text.strip()
    if common.IF_RE.match(stripped):
        return True
    parts = common.split_rhs(stripped)
    if parts:
        lhs = parts[0]
        return bool(CONTROL_LHS_RE.search(lhs))
    return False


def candidates(root, taken):
    control, data = [], []
    for path in common.unit_files(root):
        relative = path.relative_to(root).as_posix()
        for number, text, in_process in block_lines(path):
            stripped = text.strip()
            if not stripped or SKIP_RE.match(stripped) or ASSERT_RE.search(stripped) or RESET_RE.match(stripped):
                continue
            if (relative, stripped) in taken or not common.applicable(stripped):
                continue
            entry = f"{relative}\t{number}"
            (control if is_control(text, in_process) else data).append(entry)
    return control, data


def shuf(entries, count):
    if not entries:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count)],
        input="\n".join(entries) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def pick_operator(operators):
    """Draw among the operators that fit, sticking a bit only where nothing else does."""
    preferred = [operator for operator in operators if operator != "stick_bit"]
    return shuf(preferred or operators, 1)[0]


def test_for(relative, tests, overrides):
    unit = Path(relative).parent.name
    if unit in overrides:
        return overrides[unit]
    short = unit.removeprefix("mz_")
    for name in tests:
        if name.startswith(short + "_") or name.startswith(unit + "_"):
            return name
    return "-"


def read_test_names(path):
    names = []
    if not Path(path).exists():
        return names
    for raw in Path(path).read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if line:
            names.append(line.split()[0])
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--table", default="scripts/mutants/table.tsv")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--count", type=int, default=30, help="lines to draw, half in control logic")
    parser.add_argument("--add", action="store_true", help="append to an existing table")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST",
                        help="catching test for a unit folder")
    args = parser.parse_args()

    root = Path(args.root)
    table = Path(args.table)
    if table.exists() and not args.add:
        print(f"error: {table} exists; rows are never redrawn (use --add to append)", file=sys.stderr)
        return 1
    if args.add and not table.exists():
        print(f"error: {table} does not exist, so there is nothing to add to", file=sys.stderr)
        return 1

    rows = common.read_table(table) if table.exists() else []
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)

    control, data = candidates(root, taken)
    print(f"draw: {len(control)} control lines and {len(data)} other lines to draw from")
    control_count = args.count // 2
    drawn = shuf(control, control_count)
    if len(drawn) < control_count:
        print(f"draw: warning: only {len(drawn)} control lines, {control_count} wanted")
    drawn += shuf(data, args.count - len(drawn))
    if len(drawn) < args.count:
        print(f"error: only {len(drawn)} lines could be drawn, {args.count} wanted", file=sys.stderr)
        return 1

    overrides = dict(item.split("=", 1) for item in args.test)
    tests = read_test_names(args.list)
    new_rows = []
    for entry in drawn:
        relative, number = entry.split("\t")
        text = (root / relative).read_text().splitlines()[int(number) - 1].strip()
        operator = pick_operator(common.applicable(text))
        new_text = common.apply_operator(operator, text)
        row = {
            "id": f"m{next_id:03d}",
            "file": relative,
            "line": number,
            "old": text,
            "new": new_text,
            "operator": operator,
            "test": test_for(relative, tests, overrides),
            "status": "open",
        }
        kind = "control" if entry in control else "other"
        print(f"draw: {row['id']} {relative}:{number} {kind} {operator} -> {row['test']}")
        new_rows.append(row)
        next_id += 1

    common.write_table(table, new_rows, create=not args.add)
    print(f"draw: wrote {len(new_rows)} rows to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
