#!/usr/bin/env python3
"""Prove a mutant equivalent to the RTL with the Yosys equivalence passes."""

import argparse
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
PROVEN = "Equivalence successfully proven!"


def read_rows(path):
    rows = {}
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        ident, top, sources, unmatched = line.split("\t")
        rows[ident] = (top, sources.split(","), [name for name in unmatched.split(",") if name])
    return rows


def script(top, gold_sources, gate_sources, blacklist):
    gold = " ".join(str(ROOT / source) for source in gold_sources)
    gate = " ".join(str(source) for source in gate_sources)
    return f"""read_slang {gold} --top {top}
prep -top {top}
rename {top} gold
design -stash gold
read_slang {gate} --top {top}
prep -top {top}
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make -blacklist {blacklist} gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
"""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="mutant id, e.g. m011")
    parser.add_argument("--out", default="build/mutants/equiv", help="work folder")
    parser.add_argument("--yosys", default="yosys")
    args = parser.parse_args()

    rows = read_rows(HERE / "equiv.tsv")
    if args.id not in rows:
        sys.exit(f"equiv: {args.id} has no row in equiv.tsv")
    top, sources, unmatched = rows[args.id]
    work = Path(args.out).resolve() / args.id
    work.mkdir(parents=True, exist_ok=True)

    # Write the mutated file
    mutate = [sys.executable, str(HERE / "mutate.py"), args.id, str(work)]
    if subprocess.run(mutate).returncode != 0:
        sys.exit(f"equiv: {args.id}: the mutated file could not be written")
    mutated = work / Path(sources[-1]).name
    gate_sources = [ROOT / source for source in sources[:-1]] + [mutated]

    # Match every signal by name except the ones the fault changes
    blacklist = work / "unmatched.txt"
    blacklist.write_text("".join(name + "\n" for name in unmatched))
    (work / "equiv.ys").write_text(script(top, sources, gate_sources, blacklist))

    print(f"equiv: {args.id}: {top} against its mutant, unmatched: {', '.join(unmatched) or 'none'}")
    log = work / "equiv.log"
    result = subprocess.run([args.yosys, "-q", "-l", str(log), str(work / "equiv.ys")],
                            stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    text = log.read_text() if log.exists() else ""
    for line in text.splitlines():
        if "$equiv cells" in line or "are proven" in line:
            print(f"equiv: {line.strip()}")
    if result.returncode == 0 and PROVEN in text:
        print(f"equiv: {args.id}: PASS, equivalent")
        return 0
    print(f"equiv: {args.id}: FAIL, not proven (see {log})")
    return 1


if __name__ == "__main__":
    sys.exit(main())
