#!/usr/bin/env python3
"""Line and branch coverage of the top-level tests under Verilator."""

import argparse
import os
import re
import resource
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

TARGET_PERCENT = 90.0
# The coverage runs share the cores with the simulator runs of make test in
# CI, where three of them went past the test list's wall-clock limit (900 and
# 2,400 s) although each takes 53 to 278 s alone. They get four times that
# limit, which still ends a run that hangs.
TIMEOUT_FACTOR = 4
VERILATOR = os.environ.get("VERILATOR", "verilator")
VERILATOR_COVERAGE = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
# Compiler optimization of the testbench's per-cycle code. MZ_COVERAGE_CXX_OPT
# (such as -O0) sets it for every part of the build instead.
CXX_OPT = os.environ.get("MZ_COVERAGE_CXX_OPT", "")
FAST_OPT = "-O1"
# Largest generated function, in statements. The coverage set-up and the
# largest always blocks otherwise come out as single functions of several
# megabytes, and one of them takes most of the build.
SPLIT_STATEMENTS = 2000


def build(test, out_dir, jobs):
    """Build one testbench with coverage; tests sharing a list and top share a build."""
    tag = re.sub(r"\W", "_", f"{test.filelist}_{test.top}")
    obj_dir = out_dir / "obj" / tag
    command = [
        VERILATOR, "--binary", "--timing", "--assert",
        "--coverage-line", "--coverage-user",
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "-j", str(jobs),
        "--output-split-cfuncs", str(SPLIT_STATEMENTS),
        "--top-module", test.top,
        "-f", test.filelist,
        "-Mdir", str(obj_dir),
        "-o", "sim",
    ]
    if CXX_OPT:
        make_flags = [f"OPT_FAST={CXX_OPT}", f"OPT_SLOW={CXX_OPT}", f"OPT_GLOBAL={CXX_OPT}"]
    else:
        make_flags = [f"OPT_FAST={FAST_OPT}"]
    # Use the compiler cache when there is one, so that a rebuild of unchanged
    # code is a lookup. The precompiled header needs the sloppiness settings.
    environment = dict(os.environ)
    if shutil.which("ccache"):
        make_flags.append("OBJCACHE=ccache")
        environment.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")
    command += ["-MAKEFLAGS", " ".join(make_flags)]
    log_path = out_dir / f"build_{tag}.log"
    with open(log_path, "w") as log:
        log.write("# " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                env=environment)
    return obj_dir / "sim", result.returncode == 0, log_path


def run(test, binary, out_dir, error_re):
    data = out_dir / "data" / f"{test.name}_s{test.seed}.dat"
    log_path = out_dir / "logs" / f"{test.name}_s{test.seed}.log"
    # Keep the captures apart from those of the other runners
    capture_dir = out_dir / "captures"
    capture_dir.mkdir(parents=True, exist_ok=True)
    command = [
        str(binary),
        f"+verilator+seed+{test.seed}",
        "+verilator+rand+reset+2",
        f"+verilator+coverage+file+{data}",
        *test.plusargs,
        f"+SEED={test.seed}",
        f"+OUT={capture_dir}/{test.name}_s{test.seed}",
    ]
    reason = ""
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=test.timeout * TIMEOUT_FACTOR)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
            reason = f"time-out after {test.timeout * TIMEOUT_FACTOR} s"
    errors, saw_pass, _ = run_tests.check_log(log_path.read_text(errors="replace"), error_re)
    if not reason:
        if code != 0:
            reason = f"exit code {code}"
        elif errors:
            reason = f"error message: {errors[0].strip()}"
        elif not saw_pass:
            reason = f"no '{run_tests.PASS_LINE}' line"
        elif not data.exists():
            reason = "no coverage data written"
    return data, reason, log_path


def summarize(info_path):
    """Count lines and branches of rtl/ files in an lcov file."""
    lines_total = lines_hit = branches_total = branches_hit = 0
    per_file = {}
    current = None
    for raw in info_path.read_text().splitlines():
        if raw.startswith("SF:"):
            name = raw[3:]
            current = name if "/rtl/" in "/" + os.path.relpath(name) else None
            if current:
                per_file.setdefault(current, [0, 0, 0, 0])
        elif current and raw.startswith("DA:"):
            count = int(raw.split(",")[1])
            per_file[current][0] += 1
            per_file[current][1] += count > 0
        elif current and raw.startswith("BRDA:"):
            taken = raw.split(",")[3]
            per_file[current][2] += 1
            per_file[current][3] += taken not in ("-", "0")
    for values in per_file.values():
        lines_total += values[0]
        lines_hit += values[1]
        branches_total += values[2]
        branches_hit += values[3]
    return per_file, (lines_hit, lines_total), (branches_hit, branches_total)


def in_scope(name):
    """Cover points count in the design's checkers and in the testbench's cover module."""
    path = "/" + os.path.relpath(name)
    return "/rtl/" in path or "/dv/tb/" in path


def read_cover_points(data):
    """Hits of every cover property of one run, summed over instances."""
    points = {}
    for raw in data.read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        fields_text, _, count = raw[3:].rpartition("' ")
        fields = {}
        for item in fields_text.split("\x01"):
            key, _, value = item.partition("\x02")
            if key:
                fields[key] = value
        if not fields.get("page", "").startswith("v_user"):
            continue
        name = fields.get("f", "")
        if not in_scope(name):
            continue
        point = (fields.get("o", "") or "cover", os.path.relpath(name), int(fields.get("l", "0")))
        points[point] = points.get(point, 0) + int(count)
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--known-points", default="dv/coverage_known.list",
                        help="cover points known not to be reached, a name and a reason a line")
    args = parser.parse_args()

    error_pattern = os.environ.get("MZ_SIM_ERROR_PATTERN", "")
    if not error_pattern:
        print("error: the error pattern is not set (run through make)", file=sys.stderr)
        return 1
    error_re = re.compile(error_pattern + r"|^%Error")
    known = run_tests.read_known(args.known)
    tests = [test for test in run_tests.read_list(args.list) if "coverage" in test.flags]
    for test in tests:
        if test.key in known or test.name in known:
            print(f"coverage: {test.key} left out, a known issue: {known.get(test.key, known.get(test.name))}")
    tests = [test for test in tests if test.key not in known and test.name not in known]
    if not tests:
        print(f"error: no test in {args.list} carries the coverage flag, so coverage cannot be measured",
              file=sys.stderr)
        return 1

    out_dir = Path(args.out)
    for folder in ("obj", "data", "logs"):
        (out_dir / folder).mkdir(parents=True, exist_ok=True)
    for stale in (out_dir / "data").glob("*.dat"):
        stale.unlink()

    binaries = {}
    for test in tests:
        key = (test.filelist, test.top)
        if key not in binaries:
            print(f"coverage: building {test.top} from {test.filelist}", flush=True)
            start = time.monotonic()
            cpu_before = resource.getrusage(resource.RUSAGE_CHILDREN)
            binary, built, log_path = build(test, out_dir, args.jobs)
            cpu_after = resource.getrusage(resource.RUSAGE_CHILDREN)
            cpu = (cpu_after.ru_utime - cpu_before.ru_utime) + (cpu_after.ru_stime - cpu_before.ru_stime)
            print(f"coverage: build of {test.top} took {time.monotonic() - start:.0f} s, "
                  f"CPU {cpu:.0f} s on {args.jobs} jobs", flush=True)
            if not built:
                print(f"coverage: build FAILED, see {log_path}")
                return 1
            binaries[key] = binary

    # Run the longest tests first, so that no long run starts last
    failures = 0
    data_files = []

    def run_test(test):
        return test, run(test, binaries[(test.filelist, test.top)], out_dir, error_re)

    def show(outcome, done):
        nonlocal failures
        test, (data, reason, log_path) = outcome
        if reason:
            failures += 1
            print(f"coverage: {test.key} FAILED: {reason} ({log_path}) [{done}/{len(tests)}]", flush=True)
        else:
            data_files.append((test, data))
            print(f"coverage: {test.key} passed [{done}/{len(tests)}]", flush=True)

    run_tests.run_all(tests, run_test, args.jobs, lambda test: float(test.timeout), show)
    if failures:
        print(f"coverage: {failures} runs failed, so the coverage is not measured")
        return 1

    info = out_dir / "coverage.info"
    data_paths = sorted(str(data) for _, data in data_files)
    subprocess.run([VERILATOR_COVERAGE, "--write-info", str(info), *data_paths], check=True)
    subprocess.run([VERILATOR_COVERAGE, "--annotate", str(out_dir / "annotated"), *data_paths],
                   check=True, stdout=subprocess.DEVNULL)
    per_file, lines, branches = summarize(info)
    if not per_file:
        print("coverage: the data names no file under rtl/")
        return 1
    report = [f"{'file':60} {'lines':>14} {'branches':>14}"]
    for name, values in sorted(per_file.items()):
        report.append(f"{os.path.relpath(name):60} {values[1]:6}/{values[0]:<6} {values[3]:6}/{values[2]:<6}")
    line_percent = percent(*lines)
    branch_percent = percent(*branches)
    report.append(f"line coverage {line_percent:.1f}% ({lines[0]}/{lines[1]}), "
                  f"branch coverage {branch_percent:.1f}% ({branches[0]}/{branches[1]}), "
                  f"target {TARGET_PERCENT:.0f}%")
    (out_dir / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    # Report every cover point by name, with the runs that reached it
    points = {}
    reached_by = {}
    for test, data in data_files:
        for point, count in read_cover_points(data).items():
            points[point] = points.get(point, 0) + count
            if count:
                reached_by.setdefault(point, []).append(test.name)
    if not points:
        print("coverage: the data holds no cover point, so the cover points cannot be checked")
        return 1
    known_points = run_tests.read_known(args.known_points)
    unknown_missed = []
    cover_report = [f"{'point':32} {'hits':>9}  {'status':10} {'where':36} reached by"]
    for point in sorted(points):
        name, file, line = point
        count = points[point]
        if count:
            status = "reached"
        elif name in known_points:
            status = "known miss"
        else:
            status = "MISSED"
            unknown_missed.append(point)
        tests_text = " ".join(sorted(reached_by.get(point, []))) or "-"
        cover_report.append(f"{name:32} {count:9}  {status:10} {file + ':' + str(line):36} {tests_text}")
    (out_dir / "cover_points.txt").write_text("\n".join(cover_report) + "\n")
    for text in cover_report:
        print("coverage: " + text[:100])
    reached = sum(1 for count in points.values() if count)
    print(f"coverage: {reached} of {len(points)} cover points reached ({out_dir / 'cover_points.txt'})")
    for name, file, line in unknown_missed:
        print(f"coverage: cover point {name} ({file}:{line}) NOT reached")
    for name, file, line in sorted(point for point in points if not points[point] and point[0] in known_points):
        print(f"coverage: cover point {name} not reached, a known miss: {known_points[name]}")
    names = {name for name, _, _ in points}
    for name in sorted(set(known_points) - names):
        print(f"coverage: known miss {name} names no cover point (listed in {args.known_points})")
    for name in sorted(set(known_points) & {name for (name, _, _), count in points.items() if count}):
        print(f"coverage: known miss {name} is now reached (listed in {args.known_points})")

    met = line_percent >= TARGET_PERCENT and branch_percent >= TARGET_PERCENT and not unknown_missed
    print(f"FIGURE line_coverage {line_percent:.1f} percent limit >={TARGET_PERCENT:.0f}")
    print(f"FIGURE branch_coverage {branch_percent:.1f} percent limit >={TARGET_PERCENT:.0f}")
    print("coverage: target met" if met else "coverage: target MISSED")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
