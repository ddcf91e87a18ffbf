"""Mutant table and operators shared by draw.py and run.py."""

import csv
import re
from pathlib import Path

COLUMNS = ["id", "file", "line", "old", "new", "operator", "test", "status"]

HEADER = """\
# Deliberate test bugs: one-line RTL faults for mutation testing.
# Each row is applied only to a copy of rtl/ under build/mutants/<id>/ and run
# against its named test; the product never carries them. Rows are added by
# scripts/mutants/draw.py and never rewritten. A row leaves the table only if
# its mutant does not build or its line is gone.
# Columns: id, file, line, old text, new text, operator, catching test, status.
"""

OPERATORS = [
    "invert_condition",
    "swap_eq_ne",
    "swap_lt_le",
    "swap_add_sub",
    "drop_term",
    "constant_by_one",
    "stick_bit",
]

IDENT = r"[A-Za-z_][\w$]*(?:\.[A-Za-z_][\w$]*)*(?:\[[^\[\]]*\])*"
ASSIGN_RE = re.compile(r"^(\s*(?:assign\s+)?" + IDENT + r"\s*)(<=|=)(?!=)(\s*)(.*?);\s*$")
IF_RE = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$")
NUMBER_RE = re.compile(r"(\d+'[dh])([0-9a-fA-F_]+)|(?<![\w'$.])(\d+)(?![\w'.])")


def read_table(path):
    rows = []
    with open(path, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    reader = csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE)
    if reader.fieldnames != COLUMNS:
        raise ValueError(f"{path}: columns are {reader.fieldnames}, expected {COLUMNS}")
    for row in reader:
        rows.append(row)
    return rows


def write_table(path, rows, create):
    mode = "x" if create else "a"
    with open(path, mode, newline="") as handle:
        if create:
            handle.write(HEADER)
            handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            for column in COLUMNS:
                if "\t" in str(row[column]) or "\n" in str(row[column]):
                    raise ValueError(f"row {row['id']}: {column} holds a tab or newline")
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def split_rhs(line):
    """Return (prefix, rhs, suffix) of an assignment, rhs without the semicolon."""
    match = ASSIGN_RE.match(line)
    if not match:
        return None
    prefix = match.group(1) + match.group(2) + match.group(3)
    return prefix, match.group(4), ";"


def condition_part(line):
    """Return (before, text, after) where text is the part an operator may change."""
    match = IF_RE.match(line)
    if match:
        head = match.group(1) + "("
        tail = ")" + (match.group(3) or "")
        return head, match.group(2), tail
    parts = split_rhs(line)
    if parts:
        return parts
    return None


def inside_brackets(text, position):
    return text.count("[", 0, position) > text.count("]", 0, position)


def apply_operator(operator, text):
    """Apply an operator to one stripped RTL line. Return the new line or None."""
    parts = condition_part(text)
    if parts is None:
        return None
    before, body, after = parts
    new_body = None
    if operator == "invert_condition":
        if IF_RE.match(text):
            new_body = f"!({body})"
    elif operator == "swap_eq_ne":
        match = re.search(r"==|!=", body)
        if match:
            swap = "!=" if match.group(0) == "==" else "=="
            new_body = body[: match.start()] + swap + body[match.end():]
    elif operator == "swap_lt_le":
        match = re.search(r"(?<![<>=!])(<=|<|>=|>)(?![<>=])", body)
        if match:
            swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(0)]
            new_body = body[: match.start()] + swap + body[match.end():]
    elif operator == "swap_add_sub":
        match = re.search(r"(?<![+\-\w'])\s([+-])\s(?![+\-:])", body)
        if match:
            swap = "-" if match.group(1) == "+" else "+"
            new_body = body[: match.start(1)] + swap + body[match.end(1):]
    elif operator == "drop_term":
        match = re.search(r"\s(&&|\|\||&|\|)\s+(!?" + IDENT + r")(?=\s*(?:\)|$|&&|\|\|))", body)
        if match:
            new_body = body[: match.start()] + body[match.end():]
    elif operator == "constant_by_one":
        match = next((found for found in NUMBER_RE.finditer(body) if not inside_brackets(body, found.start())),
                     None)
        if match:
            if match.group(1):
                base = 16 if match.group(1).endswith("h") else 10
                value = int(match.group(2).replace("_", ""), base) + 1
                digits = format(value, "x" if base == 16 else "d")
                new_body = body[: match.start()] + match.group(1) + digits + body[match.end():]
            else:
                value = int(match.group(3)) + 1
                new_body = body[: match.start()] + str(value) + body[match.end():]
    elif operator == "stick_bit":
        # Named constants are left alone, because an enum takes no plain literal
        constant = re.fullmatch(r"[A-Z][A-Za-z0-9_]*(::[A-Za-z0-9_]+)?", body.strip())
        if split_rhs(text) and not constant and body.strip() not in ("'0", "'1"):
            new_body = "'1" if body.strip() in ("1'b0", "'0") else "'0"
    if new_body is None or new_body == body:
        return None
    return before + new_body + after


def applicable(text):
    return [operator for operator in OPERATORS if apply_operator(operator, text) is not None]


def unit_files(root):
    """RTL files of the units: no packages, interfaces, primitives, top or checkers."""
    skipped = {"pkg", "if", "common", "top", "chk"}
    files = []
    for path in sorted(Path(root, "rtl").glob("*/*.sv")):
        if path.parent.name in skipped or path.stem.endswith(("_chk", "_pkg")):
            continue
        files.append(path)
    return files
