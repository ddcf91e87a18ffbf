#!/usr/bin/env python3
"""Run the mutants of the mutant table."""

import argparse
import os
import shlex
import shutil
import subprocess
import sys
import threading
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent.parent / "dv" / "scripts"))
import common  # noqa: E402
import run_tests  # noqa: E402

PRINT_LOCK = threading.Lock()
KILLED = "killed"
SURVIVED = "survived"
WAIVED_PREFIXES = ("waived:", "equivalent:")


def prepare(root, row, out_dir):
    """Copy rtl/ for one mutant, link the rest, and apply the fault."""
    work = out_dir / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for entry in root.iterdir():
        if entry.name in ("rtl", "build", ".git"):
            continue
        (work / entry.name).symlink_to(entry.resolve())
    shutil.copytree(root / "rtl", work / "rtl")

    target = work / row["file"]
    if not target.exists():
        return work, "line gone: file missing"
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    # Compare with white space folded, because the formatter realigns columns
    old_text = " ".join(row["old"].split())
    if index >= len(lines) or " ".join(lines[index].split()) != old_text:
        matches = [number for number, text in enumerate(lines) if " ".join(text.split()) == old_text]
        if len(matches) != 1:
            return work, "line gone: text not found once"
        index = matches[0]
    original = lines[index]
    indent = original[: len(original) - len(original.lstrip())]
    ending = "\n" if original.endswith("\n") else ""
    lines[index] = indent + row["new"] + ending
    target.write_text("".join(lines))
    return work, ""


def compile_check(work, test, compile_template, log_path):
    command = shlex.split(compile_template.format(filelist=test.filelist, top=test.top))
    with open(log_path, "w") as log:
        log.write("# " + " ".join(command) + "\n")
        log.flush()
        result = subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, timeout=600)
    return result.returncode == 0


def run_test(work, test, settings, out_dir):
    settings = run_tests.argparse.Namespace(**vars(settings))
    settings.root = str(work)
    (out_dir / "logs").mkdir(parents=True, exist_ok=True)
    return run_tests.run_one(test, settings, out_dir, PRINT_LOCK)


def judge(row, root, tests_by_name, settings, compile_template, out_dir, baseline):
    if row["test"] not in tests_by_name:
        return "no test", f"test {row['test']!r} is not in the test list"
    test = tests_by_name[row["test"]]
    if not baseline.get(test.name, False):
        return "no verdict", f"unmutated {test.key} fails, so the mutant cannot be judged"
    work, problem = prepare(root, row, out_dir)
    if problem:
        return "line gone", problem
    if not compile_check(work, test, compile_template, work / "compile.log"):
        return "build error", f"see {work / 'compile.log'}"
    result = run_test(work, test, settings, work / "test")
    if result.passed:
        return SURVIVED, f"{test.key} passed with the fault"
    if result.reason.startswith("time-out"):
        return "time-out", result.reason
    return KILLED, result.reason


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="scripts/mutants/table.tsv")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--root", default=".")
    parser.add_argument("--only", action="append", default=[], help="run only this mutant id")
    args = parser.parse_args()

    sim_run = os.environ.get("MZ_SIM_RUN", "")
    compile_template = os.environ.get("MZ_SIM_COMPILE", "")
    error_pattern = os.environ.get("MZ_SIM_ERROR_PATTERN", "")
    if not sim_run or not compile_template or not error_pattern:
        print("error: the simulator commands are not set (run through make)", file=sys.stderr)
        return 1
    root = Path(args.root).resolve()
    if not Path(args.table).exists():
        print(f"error: {args.table} is missing; draw it once with scripts/mutants/draw.py", file=sys.stderr)
        return 1
    try:
        rows = common.read_table(args.table)
        tests = run_tests.read_list(args.list)
    except (OSError, ValueError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        print(f"error: {args.table} has no mutant to run", file=sys.stderr)
        return 1

    # One seed for each test: its first
    tests_by_name = {}
    for test in tests:
        tests_by_name.setdefault(test.name, test)
    settings = run_tests.argparse.Namespace(
        sim_run=sim_run,
        random_init=os.environ.get("MZ_SIM_RANDOM_INIT", ""),
        error_re=run_tests.re.compile(error_pattern),
        root=str(root),
        cache="",
    )
    out_dir = Path(args.out).resolve()
    out_dir.mkdir(parents=True, exist_ok=True)

    # Check each named test on the unmutated design first, all at once
    baseline_tests = [tests_by_name[name] for name in sorted({row["test"] for row in rows})
                      if name in tests_by_name]
    baseline_settings = run_tests.argparse.Namespace(**vars(settings))
    baseline_settings.capture_dir = str(out_dir / "baseline" / "captures")
    cache_template = os.environ.get("MZ_SIM_CACHE", "")
    if cache_template:
        cache_dir = out_dir / "baseline" / "cache"
        baseline_settings.cache = cache_template.format(dir=shlex.quote(str(cache_dir)))
    print(f"Checking {len(baseline_tests)} tests on the unmutated design on {args.jobs} jobs", flush=True)

    def show_baseline(result, done):
        with PRINT_LOCK:
            print(f"baseline {result.test.key}: {'passes' if result.passed else 'FAILS: ' + result.reason}",
                  flush=True)

    baseline_results = run_tests.run_all(
        baseline_tests,
        lambda test: run_test(root, test, baseline_settings, out_dir / "baseline"),
        args.jobs,
        lambda test: float(test.timeout),
        show_baseline,
        run_tests.testbench_of,
    )
    baseline = {result.test.name: result.passed for result in baseline_results}

    # Run the mutants of the longest tests first
    print(f"Running {len(rows)} mutants on {args.jobs} jobs", flush=True)
    verdicts = {}

    def judge_row(row):
        return row, judge(row, root, tests_by_name, settings, compile_template, out_dir, baseline)

    def show_verdict(outcome, done):
        row, (verdict, detail) = outcome
        verdicts[row["id"]] = (verdict, detail)
        with PRINT_LOCK:
            print(f"{row['id']} {verdict:11} {row['file']}:{row['line']} {row['operator']} ({detail}) "
                  f"[{done}/{len(rows)}]", flush=True)

    def row_weight(row):
        test = tests_by_name.get(row["test"])
        return float(test.timeout) if test else 0.0

    run_tests.run_all(rows, judge_row, args.jobs, row_weight, show_verdict)

    lines = ["id\tverdict\tdetail\ttable_status"]
    counts = {}
    passed = failed = 0
    for row in rows:
        verdict, detail = verdicts[row["id"]]
        counts[verdict] = counts.get(verdict, 0) + 1
        lines.append(f"{row['id']}\t{verdict}\t{detail}\t{row['status']}")
        if verdict == KILLED:
            passed += 1
        elif verdict == SURVIVED and row["status"].startswith(WAIVED_PREFIXES):
            print(f"{row['id']} survives, {row['status']}")
            passed += 1
        else:
            failed += 1
    (out_dir / "results.tsv").write_text("\n".join(lines) + "\n")

    print()
    print("Mutants: " + ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())))
    print(f"Results in {out_dir / 'results.tsv'}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
