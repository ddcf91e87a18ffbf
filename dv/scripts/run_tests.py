#!/usr/bin/env python3
"""Test runner for dv/tests.list."""

import argparse
import heapq
import json
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

PASS_LINE = "TEST PASSED"
FIGURE_RE = re.compile(r"^\s*FIGURE\s+(\S+)\s+(\S+)\s+(\S+)\s+limit\s+(\S+)\s*$")
LIST_COLUMNS = 6


@dataclass
class Test:
    name: str
    filelist: str
    top: str
    seed: int
    plusargs: list
    timeout: int
    flags: dict
    source: str

    @property
    def key(self):
        return f"{self.name}:{self.seed}"


@dataclass
class Result:
    test: Test
    passed: bool
    reason: str
    seconds: float
    log: Path
    figures: list = field(default_factory=list)


def parse_seeds(text, where):
    seeds = []
    for part in text.split(","):
        if re.fullmatch(r"\d+", part):
            seeds.append(int(part))
        elif re.fullmatch(r"\d+\.\.\d+", part):
            first, last = (int(value) for value in part.split(".."))
            if last < first:
                raise ValueError(f"{where}: empty seed range {part}")
            seeds.extend(range(first, last + 1))
        else:
            raise ValueError(f"{where}: bad seed field {part!r}")
    return seeds


def parse_flags(words, where):
    flags = {}
    for word in words:
        for item in word.split(","):
            key, _, value = item.partition("=")
            if key not in ("random_init", "coverage"):
                raise ValueError(f"{where}: unknown flag {key!r}")
            flags[key] = value
    return flags


def read_list(path):
    """Read the test list into one Test for each seed."""
    tests = []
    names = set()
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        where = f"{path}:{number}"
        words = line.split()
        if len(words) < LIST_COLUMNS:
            raise ValueError(f"{where}: expected at least {LIST_COLUMNS} columns, got {len(words)}")
        name, filelist, top, seeds, plusargs, timeout = words[:LIST_COLUMNS]
        if name in names:
            raise ValueError(f"{where}: test {name} is listed twice")
        names.add(name)
        if not re.fullmatch(r"\d+", timeout):
            raise ValueError(f"{where}: time-out {timeout!r} is not a number of seconds")
        plusarg_list = [] if plusargs == "-" else plusargs.split(",")
        for plusarg in plusarg_list:
            if not plusarg.startswith("+"):
                raise ValueError(f"{where}: plusarg {plusarg!r} does not start with +")
        flags = parse_flags(words[LIST_COLUMNS:], where)
        for seed in parse_seeds(seeds, where):
            tests.append(Test(name, filelist, top, seed, plusarg_list, int(timeout), flags, where))
    return tests


def read_known(path):
    """Read known issues: a test name, or name:seed, and a reason on each line."""
    known = {}
    if not Path(path).exists():
        return known
    for number, raw in enumerate(Path(path).read_text().splitlines(), start=1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split(None, 1)
        if len(words) < 2:
            raise ValueError(f"{path}:{number}: a known issue needs a reason")
        known[words[0]] = words[1]
    return known


def command_for(test, settings):
    # Tests that draw their own traffic take the seed as a plusarg, so both simulators agree
    plusargs = list(test.plusargs) + [f"+SEED={test.seed}"]
    # A runner that shares the folder with another keeps the captures apart
    capture_dir = getattr(settings, "capture_dir", "")
    if capture_dir:
        Path(capture_dir).mkdir(parents=True, exist_ok=True)
        plusargs.append(f"+OUT={capture_dir}/{test.name}_s{test.seed}")
    command = settings.sim_run.format(
        filelist=test.filelist,
        top=test.top,
        seed=test.seed,
        plusargs=" ".join(shlex.quote(plusarg) for plusarg in plusargs),
    )
    if "random_init" in test.flags:
        module = test.flags["random_init"] or "mz_top"
        command += " " + settings.random_init.format(seed=test.seed, module=module)
    if settings.cache:
        command += " " + settings.cache
    return shlex.split(command)


def check_log(text, error_re):
    lines = text.splitlines()
    errors = [line for line in lines if error_re.search(line)]
    figures = []
    for line in lines:
        match = FIGURE_RE.match(line)
        if match:
            figures.append(match.groups())
    return errors, any(line.strip() == PASS_LINE for line in lines), figures


def run_one(test, settings, out_dir, lock):
    log_path = out_dir / "logs" / f"{test.name}_s{test.seed}.log"
    with lock:
        print(f"start   {test.key}", flush=True)
    command = command_for(test, settings)
    start = time.monotonic()
    reason = ""
    with open(log_path, "w") as log:
        log.write("# " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(
                command,
                cwd=settings.root,
                stdout=log,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
                start_new_session=True,
            )
        except OSError as error:
            return Result(test, False, f"could not start the simulator: {error}", 0.0, log_path)
        try:
            code = process.wait(timeout=test.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
            reason = f"time-out after {test.timeout} s"
    seconds = time.monotonic() - start
    text = log_path.read_text(errors="replace")
    errors, saw_pass, figures = check_log(text, settings.error_re)
    if not reason:
        if code != 0:
            reason = f"simulator exit code {code}"
        elif errors:
            reason = f"error message: {errors[0].strip()}"
        elif not saw_pass:
            reason = f"no '{PASS_LINE}' line"
    return Result(test, not reason, reason, seconds, log_path, figures)


def expected_seconds(test, durations):
    """Seconds of the last run of this test, or its time-out when none was kept."""
    return durations.get(test.key, float(test.timeout))


def testbench_of(test):
    return (test.filelist, test.top)


def run_all(items, work, jobs, weight, report_done, group=None):
    """Run work(item) on jobs threads, heaviest first, and return the results.

    Where group(item) gives a key, the first item of that key runs alone, so
    that it fills the simulator's build cache before the others read it.
    Items of other keys fill the idle threads meanwhile.
    """
    groups = {}
    for index, item in enumerate(items):
        key = group(item) if group else None
        groups.setdefault(index if key is None else key, []).append(item)
    ready = []
    waiting = {}
    order = 0
    for members in groups.values():
        members = sorted(members, key=weight)
        leader = members[0]
        heapq.heappush(ready, (-weight(leader), order, leader))
        waiting[order] = members[1:]
        order += 1

    condition = threading.Condition()
    running = 0
    results = []
    errors = []

    def worker():
        nonlocal running, order
        while True:
            with condition:
                while not ready and running:
                    condition.wait()
                if not ready or errors:
                    condition.notify_all()
                    return
                _, number, item = heapq.heappop(ready)
                running += 1
            try:
                result = work(item)
            except Exception as error:  # noqa: BLE001
                with condition:
                    running -= 1
                    errors.append(error)
                    ready.clear()
                    condition.notify_all()
                return
            with condition:
                running -= 1
                results.append(result)
                for member in waiting.pop(number, []):
                    heapq.heappush(ready, (-weight(member), order, member))
                    order += 1
                report_done(result, len(results))
                condition.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(max(1, jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    if errors:
        raise errors[0]
    return results


def read_durations(path):
    try:
        return {key: float(value) for key, value in json.loads(Path(path).read_text()).items()}
    except (OSError, ValueError, AttributeError):
        return {}


def write_durations(path, results, durations):
    kept = dict(durations)
    kept.update({result.test.key: round(result.seconds, 1) for result in results})
    Path(path).write_text(json.dumps(kept, indent=1, sort_keys=True) + "\n")


def figure_status(value, limit):
    """A bare limit is an upper bound, and '>=N' a lower one."""
    try:
        if limit.startswith(">="):
            return "met" if float(value) >= float(limit[2:]) else "MISSED"
        return "met" if float(value) <= float(limit.lstrip("<=")) else "MISSED"
    except ValueError:
        return "unreadable"


def report(results, known, out_dir, all_names):
    passed = failed = known_failed = 0
    known_passing = []
    for result in sorted(results, key=lambda item: item.test.key):
        key = result.test.key
        reason = known.get(key, known.get(result.test.name))
        if result.passed:
            passed += 1
            if reason is not None:
                known_passing.append(key)
        elif reason is not None:
            known_failed += 1
        else:
            failed += 1

    figure_lines = []
    for result in sorted(results, key=lambda item: item.test.key):
        for name, value, unit, limit in result.figures:
            status = figure_status(value, limit)
            figure_lines.append(f"{result.test.key} {name} {value} {unit} limit {limit} {status}")
    (out_dir / "figures.txt").write_text("".join(line + "\n" for line in figure_lines))

    print()
    print("Figures (build/test/figures.txt):" if figure_lines else "Figures: none printed")
    for line in figure_lines:
        print("  " + line)

    failures = [result for result in results if not result.passed]
    if failures:
        print()
        print("Failures:")
        for result in sorted(failures, key=lambda item: item.test.key):
            reason = known.get(result.test.key, known.get(result.test.name))
            label = "known failure" if reason is not None else "FAILED"
            print(f"  {label} {result.test.key}: {result.reason} ({result.log})")
            if reason is not None:
                print(f"    known issue: {reason}")
    for key in known_passing:
        print(f"Known issue now passes: {key} (listed in the known-issues list)")
    for name in sorted(set(known) - all_names):
        print(f"Known issue names no listed test: {name}")
    if known_failed:
        print(f"{known_failed} known failures, not counted below")
    print(f"{passed} passed, {failed} failed")
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--root", default=".", help="folder the simulator runs in")
    parser.add_argument("--only", action="append", default=[], help="run only this test (repeatable)")
    parser.add_argument("--sim-run", default=os.environ.get("MZ_SIM_RUN", ""))
    parser.add_argument("--random-init", default=os.environ.get("MZ_SIM_RANDOM_INIT", ""))
    parser.add_argument("--cache", default=os.environ.get("MZ_SIM_CACHE", ""),
                        help="simulator option template that keeps builds in {dir}")
    parser.add_argument("--error-pattern", default=os.environ.get("MZ_SIM_ERROR_PATTERN", ""))
    args = parser.parse_args()

    if not args.sim_run or not args.error_pattern:
        print("error: the simulator command is not set (run through make)", file=sys.stderr)
        print("0 passed, 1 failed")
        return 1

    try:
        tests = read_list(args.list)
        known = read_known(args.known)
    except (OSError, ValueError) as error:
        print(f"error: {error}", file=sys.stderr)
        print("0 passed, 1 failed")
        return 1
    all_names = {test.name for test in tests} | {test.key for test in tests}
    if args.only:
        missing = set(args.only) - {test.name for test in tests}
        if missing:
            print(f"error: not in {args.list}: {' '.join(sorted(missing))}", file=sys.stderr)
            print("0 passed, 1 failed")
            return 1
        tests = [test for test in tests if test.name in args.only]
    if not tests:
        print(f"error: {args.list} lists no test, so nothing was checked", file=sys.stderr)
        print("0 passed, 1 failed")
        return 1

    out_dir = Path(args.out)
    (out_dir / "logs").mkdir(parents=True, exist_ok=True)
    cache_dir = (out_dir / "cache").resolve()
    settings = argparse.Namespace(
        sim_run=args.sim_run,
        random_init=args.random_init,
        error_re=re.compile(args.error_pattern),
        root=args.root,
        cache=args.cache.format(dir=shlex.quote(str(cache_dir))) if args.cache else "",
        # Give every run its own capture, because the seeds of one test, and tests
        # that share a testbench mode, run side by side
        capture_dir=str(out_dir / "captures"),
    )
    print(f"Running {len(tests)} tests on {args.jobs} jobs, logs in {out_dir / 'logs'}", flush=True)

    lock = threading.Lock()
    durations_path = out_dir / "durations.json"
    durations = read_durations(durations_path)

    def show(result, done):
        with lock:
            show_unlocked(result, done)

    def show_unlocked(result, done):
        status = "PASS" if result.passed else "FAIL"
        detail = "" if result.passed else f": {result.reason}"
        print(f"{status}    {result.test.key} ({result.seconds:.1f} s) [{done}/{len(tests)}]{detail}", flush=True)
        for name, value, unit, limit in result.figures:
            print(f"        FIGURE {name} {value} {unit} limit {limit}", flush=True)

    results = run_all(tests, lambda test: run_one(test, settings, out_dir, lock), args.jobs,
                      lambda test: expected_seconds(test, durations), show, testbench_of)
    write_durations(durations_path, results, durations)

    failed = report(results, known, out_dir, all_names)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
