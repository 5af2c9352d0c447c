#!/usr/bin/env python3
"""Coverage run: unit tests and the 8-port top-level tests built with line, branch and cover-point coverage.

Every test writes coverage.dat into its own folder. The script merges them with verilator_coverage,
annotates the sources and reports line and branch coverage per unit against the target, and every cover
point of rtl/coverage with its hits summed over the unit and top-level builds. It fails when a test fails,
a unit is under the target, a cover point is not hit, or no coverage file is found."""

import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TARGET_PERCENT = 90.0
EXCLUSIONS = REPO / "dv" / "coverage" / "exclusions.txt"
COVER_POINTS = "rtl/coverage/chx_*_cover.sv"
UNIT_TESTS = ["dv/unit"]
TOP_TESTS = ["dv/tests"]
# The 8-port top-level tests without the long acceptance runs; model-only tests hold no RTL
TOP_SELECT = "not 32 and not model"
# One quick top-level test builds the shared 8-port simulator alone, at full build parallelism
TOP_BUILD_TEST = "dv/tests/test_top_reset.py::test_top_reset[8-reset_alone]"


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default=os.environ.get("CHX_BUILD", str(REPO / "build" / "coverage")))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="parallel tests and build threads")
    parser.add_argument("--report-only", action="store_true", help="merge and report the existing coverage files")
    return parser.parse_args()


def function_span(path, name):
    """First and last line of function `name` in a source file, or None."""
    lines = (REPO / path).read_text().splitlines()
    for first, text in enumerate(lines, 1):
        if re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", text):
            for last in range(first, len(lines) + 1):
                if re.match(r"\s*endfunction\b", lines[last - 1]):
                    return first, last
    return None


def read_exclusions():
    """Return (pattern, line span or None, reason) per exclusion; one without a reason or a target is an error."""
    exclusions = []
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t", 1)
        if len(fields) != 2 or not fields[1].strip():
            sys.exit(f"coverage: {EXCLUSIONS.name}:{number}: exclusion without a reason: {text!r}")
        pattern, span = fields[0], None
        if "@" in pattern:
            pattern, function = pattern.split("@")
            span = function_span(pattern, function)
            if span is None:
                sys.exit(f"coverage: {EXCLUSIONS.name}:{number}: no function {function} in {pattern}")
        elif not list(REPO.glob(pattern)):
            sys.exit(f"coverage: {EXCLUSIONS.name}:{number}: {pattern} matches no file")
        exclusions.append((fields[0], pattern, span, fields[1].strip()))
    return exclusions


def excluded(path, line, exclusions):
    return any(
        fnmatch.fnmatch(path, pattern) and (span is None or span[0] <= line <= span[1])
        for _, pattern, span, _ in exclusions
    )


def run_pytest(args, env, jobs):
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "-m", "not long"] + args
    if jobs > 1:
        command += ["-n", str(jobs)]
    print("coverage: running", " ".join(command), flush=True)
    return subprocess.run(command, cwd=REPO, env=env).returncode


def run_tests(build, jobs):
    """Build the top simulator first, then every selected test; returns the failing steps."""
    env = dict(os.environ, CHX_COVERAGE="1", CHX_BUILD=str(build), CHX_BUILD_JOBS=str(jobs))
    failures = []
    if run_pytest([TOP_BUILD_TEST], env, 1):
        failures.append(TOP_BUILD_TEST)
    # Parallel tests share the cores, so each later build takes one thread
    env["CHX_BUILD_JOBS"] = "1"
    if run_pytest(UNIT_TESTS, env, jobs):
        failures.append("unit tests")
    if run_pytest(TOP_TESTS + ["-k", TOP_SELECT, "--deselect", TOP_BUILD_TEST], env, jobs):
        failures.append("8-port top-level tests")
    return failures


def read_points(path):
    """Yield (fields, count) for every point of a merged coverage.dat."""
    for text in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", text)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        yield fields, int(match.group(2))


def unit_of(path):
    parts = Path(path).parts
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else parts[0]


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report(build, failures):
    exclusions = read_exclusions()
    data_files = sorted(build.rglob("coverage.dat"))
    if not data_files:
        sys.exit(f"coverage: FAIL, no coverage.dat under {build}")
    print(f"coverage: merging {len(data_files)} coverage files", flush=True)
    merged = build / "merged_coverage.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in data_files], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(build / "merged_coverage.info"), str(merged)], check=True)
    summary = subprocess.run(
        ["verilator_coverage", "--annotate", str(build / "annotated"), "--annotate-min", "1", str(merged)],
        check=True, capture_output=True, text=True,
    ).stdout
    print(summary.strip(), flush=True)

    # Per unit and kind: point keys with their largest count, so one source line counts once
    points = defaultdict(dict)
    cover_points = {}
    for fields, count in read_points(merged):
        source = os.path.relpath(fields.get("f", ""), REPO)
        line = int(fields.get("l", "0"))
        kind = fields.get("t", "")
        if fnmatch.fnmatch(source, COVER_POINTS) and kind == "user":
            name = fields.get("o", f"line {line}")
            cover_points[name] = cover_points.get(name, 0) + count
            continue
        # Only design RTL counts; testbench harnesses live under dv
        if kind not in ("line", "branch") or not source.startswith("rtl/") or excluded(source, line, exclusions):
            continue
        key = (source, line, fields.get("n", ""), fields.get("o", ""))
        points[(unit_of(source), kind)][key] = max(count, points[(unit_of(source), kind)].get(key, 0))

    # Source lines from the line records of the merged coverage, where a line counts once
    source = None
    for text in (build / "merged_coverage.info").read_text().splitlines():
        if text.startswith("SF:"):
            source = os.path.relpath(text[3:], REPO)
        elif text.startswith("DA:") and source.startswith("rtl/"):
            line, count = (int(value) for value in text[3:].split(",")[:2])
            if not excluded(source, line, exclusions):
                points[(unit_of(source), "source line")][(source, line)] = count

    units = sorted({unit for unit, _ in points})
    short = []
    kinds = ("source line", "line", "branch")
    lines = [f"{'unit':<10} {'source lines':>19} {'line points':>19} {'branch points':>19}"]
    totals = {kind: [0, 0] for kind in kinds}
    for unit in units:
        cells = []
        for kind in kinds:
            unit_points = points.get((unit, kind), {})
            hit = sum(1 for count in unit_points.values() if count)
            total = len(unit_points)
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{hit:>6}/{total:<6} {percent(hit, total):5.1f}%" if total else "none")
            if total and percent(hit, total) < TARGET_PERCENT:
                short.append(f"{unit} {kind} coverage {percent(hit, total):.1f}%")
        lines.append(f"{unit:<10} " + " ".join(f"{cell:>19}" for cell in cells))
    lines.append(
        f"{'total':<10} "
        + " ".join(f"{totals[kind][0]:>6}/{totals[kind][1]:<6} {percent(*totals[kind]):5.1f}%" for kind in kinds)
    )
    lines.append("")
    lines.append("cover point                              hits")
    if not cover_points:
        short.append("no cover point data")
    for name, count in sorted(cover_points.items()):
        lines.append(f"{name:<40} {count:>5}")
        if not count:
            short.append(f"cover point {name} not hit")
    lines.append("")
    lines.append("exclusions:")
    lines += [f"  {entry}  {reason}" for entry, _, _, reason in exclusions]
    text = "\n".join(lines)
    (build / "coverage_report.txt").write_text(text + "\n")
    print(text, flush=True)

    problems = [step if step.startswith("source") else f"failed: {step}" for step in failures] + short
    if problems:
        print("coverage: FAIL\n  " + "\n  ".join(problems), flush=True)
        return 1
    print(f"coverage: PASS, every unit at or above {TARGET_PERCENT:.0f}% and every cover point hit", flush=True)
    return 0


def source_times():
    return {path: path.stat().st_mtime for path in sorted((REPO / "rtl").rglob("*.sv"))}


def main():
    args = parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    failures = []
    if not args.report_only:
        # Stale files from an earlier run would mix into the merge
        for stale in build.rglob("coverage.dat"):
            stale.unlink()
        started = source_times()
        failures = run_tests(build, args.jobs)
        # An edit during the run rebuilds some simulators, so the merge would mix two versions of a file
        changed = [path for path, time in source_times().items() if started.get(path) != time]
        failures += [f"source changed during the run: {os.path.relpath(path, REPO)}" for path in changed]
    return report(build, failures)


if __name__ == "__main__":
    sys.exit(main())
