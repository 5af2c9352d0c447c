#!/usr/bin/env python3
"""Line, branch and functional coverage of the unit and 8-port top-level tests"""

import argparse
import fnmatch
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

import yaml

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv"))

from cocotb_coverage.coverage import merge_coverage  # noqa: E402

from tb.funcov import POINTS  # noqa: E402
from tb.runner import FUNCOV_FILE  # noqa: E402

TARGET_PERCENT = 90.0
# Read from the tested copy, so an edit to the work tree during a run does not change its report
EXCLUSIONS = Path("dv") / "coverage" / "exclusions.txt"
COVER_POINTS = "rtl/coverage/chx_*_cover.sv"
UNIT_TESTS = ["dv/unit"]
TOP_TESTS = ["dv/tests"]
# The 8-port top-level tests without the long acceptance runs; model-only tests hold no RTL
TOP_SELECT = "not 32 and not model"
# The run deletes its build folder first, so it only deletes a folder that carries this marker or an earlier report
BUILD_MARKER = ".coverage_build"
SNAPSHOT = "tree"
# The run builds and tests a copy of these, so edits to the work tree during the run change nothing
SNAPSHOT_PARTS = ("rtl", "syn/pnr/asap7", "dv", "doc", "sw", "pytest.ini")
RESULTS_GLOB = "*_results.xml"


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default=os.environ.get("CHX_BUILD", str(REPO / "build" / "coverage")))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="parallel tests and build threads")
    parser.add_argument("--report-only", action="store_true", help="merge and report the existing coverage files")
    return parser.parse_args()


def function_span(root, path, name):
    """First and last line of function `name` in a source file, or None."""
    lines = (root / path).read_text().splitlines()
    for first, text in enumerate(lines, 1):
        if re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", text):
            for last in range(first, len(lines) + 1):
                if re.match(r"\s*endfunction\b", lines[last - 1]):
                    return first, last
    return None


def read_exclusions(root):
    """Return (entry, pattern, line span or None, reason) per exclusion; one without a reason or a target is an error."""
    exclusions = []
    for number, text in enumerate((root / EXCLUSIONS).read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t", 1)
        if len(fields) != 2 or not fields[1].strip():
            sys.exit(f"coverage: {EXCLUSIONS.name}:{number}: exclusion without a reason: {text!r}")
        pattern, span = fields[0], None
        if "@" in pattern:
            pattern, function = pattern.split("@")
            span = function_span(root, pattern, function)
            if span is None:
                sys.exit(f"coverage: {EXCLUSIONS.name}:{number}: no function {function} in {pattern}")
        elif not list(root.glob(pattern)):
            sys.exit(f"coverage: {EXCLUSIONS.name}:{number}: {pattern} matches no file")
        exclusions.append((fields[0], pattern, span, fields[1].strip()))
    return exclusions


def excluded(path, line, exclusions):
    return any(
        fnmatch.fnmatch(path, pattern) and (span is None or span[0] <= line <= span[1])
        for _, pattern, span, _ in exclusions
    )


def run_pytest(args, env, jobs, root):
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "-m", "not long"] + args
    if jobs > 1:
        command += ["-n", str(jobs), "--dist", "worksteal"]
    print("coverage: running", " ".join(command), flush=True)
    return subprocess.run(command, cwd=root, env=env).returncode


def top_test_ids(env, root):
    """Node ids of the selected top-level tests."""
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "--collect-only", "-m", "not long",
               *TOP_TESTS, "-k", TOP_SELECT]
    listing = subprocess.run(command, cwd=root, env=env, capture_output=True, text=True)
    ids = [line for line in listing.stdout.splitlines() if "::" in line]
    if listing.returncode or not ids:
        sys.exit(f"coverage: could not list the top-level tests:\n{listing.stdout}{listing.stderr}")
    return ids


def run_tests(build, root, jobs):
    """Run the unit tests and the selected top-level tests in one pool; returns the failing steps.

    The pool starts the first top-level test, and with it the shared top simulator build, ahead of the
    unit tests, so that the build runs beside them."""
    env = dict(os.environ, CHX_COVERAGE="1", CHX_BUILD=str(build), CHX_BUILD_JOBS=str(max(1, jobs // 4)))
    env.pop("CHX_RTL_ROOT", None)
    tests = UNIT_TESTS + top_test_ids(env, root)
    print(f"coverage: {len(tests) - len(UNIT_TESTS)} top-level tests with the unit tests", flush=True)
    if run_pytest(tests, env, jobs, root):
        return ["unit and 8-port top-level tests"]
    return []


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


def rtl_digest(root):
    """SHA-256 over every RTL file's path and contents."""
    digest = hashlib.sha256()
    for path in sorted((root / "rtl").rglob("*")):
        if path.is_file():
            digest.update(str(path.relative_to(root)).encode() + b"\0" + path.read_bytes())
    return digest.hexdigest()


def rtl_version():
    """The commit of the tree and whether the copied parts differ from it."""
    def git(*args):
        result = subprocess.run(["git", *args], cwd=REPO, capture_output=True, text=True)
        return result.stdout.strip() if result.returncode == 0 else "unknown"

    dirty = git("status", "--porcelain", "--", *SNAPSHOT_PARTS)
    return f"{git('rev-parse', 'HEAD')}{' with uncommitted changes' if dirty else ''}"


def fresh_build(build):
    """Empty the build folder, so no simulator or coverage file of an older run is reused."""
    made_here = any((build / name).exists() for name in (BUILD_MARKER, "coverage_report.txt", "merged_coverage.dat"))
    if build.exists() and any(build.iterdir()) and not made_here:
        sys.exit(f"coverage: {build} is not empty and was not made by this script; choose another --build")
    shutil.rmtree(build, ignore_errors=True)
    build.mkdir(parents=True)
    (build / BUILD_MARKER).write_text("coverage build folder, emptied at every run\n")


def snapshot_tree(build):
    """Copy the RTL, the ASAP7 register-file models, the testbench and the register header into the build folder;
    the run uses this copy."""
    root = build / SNAPSHOT
    for part in SNAPSHOT_PARTS:
        source = REPO / part
        if source.is_dir():
            shutil.copytree(source, root / part, ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
        else:
            root.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, root / part)
    digest = rtl_digest(root)
    (build / "rtl_version.txt").write_text(f"{rtl_version()}\n{digest}\n")
    return root


def missing_reports(build):
    """Test folders that ran a simulation but lack a coverage file."""
    missing = []
    for results in sorted(build.rglob(RESULTS_GLOB)):
        folder = results.parent
        name = os.path.relpath(folder, build)
        if not (folder / "coverage.dat").exists():
            missing.append(f"no coverage.dat in {name}")
    return missing


def functional_report(build):
    """Merge every test's functional cover points; return the report lines and the problems."""
    files = sorted(build.rglob(FUNCOV_FILE))
    if not files:
        return ["functional cover points: no file"], [f"no {FUNCOV_FILE} under {build}"]
    merged_file = build / f"merged_{FUNCOV_FILE}"
    merge_coverage(lambda text: None, str(merged_file), *[str(path) for path in files])
    merged = yaml.safe_load(merged_file.read_text())
    # Per bin, the tests that hit it
    hit_by = defaultdict(list)
    for path in files:
        for name, item in (yaml.safe_load(path.read_text()) or {}).items():
            for bin_name, hits in item.get("bins:_hits", {}).items():
                if hits:
                    hit_by[(name, bin_name)].append(path.parent.name)
    lines = [f"functional cover point ({len(files)} test files)    hits   tests", ""]
    problems = []
    for name, bins in POINTS.items():
        recorded = merged.get(name, {}).get("bins:_hits")
        if recorded is None:
            problems.append(f"functional cover point {name} missing from the merged file")
            continue
        lines.append(name)
        for bin_name in bins:
            hits = recorded.get(bin_name)
            tests = hit_by.get((name, bin_name), [])
            shown = ", ".join(tests[:3]) + (f" and {len(tests) - 3} more" if len(tests) > 3 else "")
            lines.append(f"  {bin_name:<32} {hits if hits is not None else 'missing':>7}   {shown}")
            if not hits:
                problems.append(f"functional cover point {name} bin '{bin_name}' not hit")
    return lines, problems


def report(build, root, failures):
    exclusions = read_exclusions(root)
    data_files = sorted(build.rglob("coverage.dat"))
    if not data_files:
        print(f"coverage: FAIL, no coverage.dat under {build}", flush=True)
        return 1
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
    used_exclusions = set()
    foreign = set()
    for fields, count in read_points(merged):
        source = os.path.relpath(fields.get("f", ""), root)
        line = int(fields.get("l", "0"))
        kind = fields.get("t", "")
        if fnmatch.fnmatch(source, COVER_POINTS) and kind == "user":
            name = fields.get("o", f"line {line}")
            cover_points[name] = cover_points.get(name, 0) + count
            continue
        # Design RTL from outside the copy would mean a second RTL version in the merge
        if "/rtl/" in fields.get("f", "") and source.startswith(".."):
            foreign.add(fields.get("f"))
        # Only design RTL counts; testbench harnesses live under dv
        if kind not in ("line", "branch") or not source.startswith("rtl/"):
            continue
        rule = next((entry for entry in exclusions if excluded(source, line, [entry])), None)
        if rule is not None:
            used_exclusions.add(rule[0])
            continue
        key = (source, line, fields.get("n", ""), fields.get("o", ""))
        points[(unit_of(source), kind)][key] = max(count, points[(unit_of(source), kind)].get(key, 0))

    # Source lines from the line records of the merged coverage, where a line counts once
    source = None
    for text in (build / "merged_coverage.info").read_text().splitlines():
        if text.startswith("SF:"):
            source = os.path.relpath(text[3:], root)
        elif text.startswith("DA:") and source.startswith("rtl/"):
            line, count = (int(value) for value in text[3:].split(",")[:2])
            if not excluded(source, line, exclusions):
                points[(unit_of(source), "source line")][(source, line)] = count

    units = sorted({unit for unit, _ in points})
    short = [f"RTL outside the tested copy in the merge: {path}" for path in sorted(foreign)]
    short += missing_reports(build)
    kinds = ("source line", "line", "branch")
    version = (build / "rtl_version.txt").read_text().split()
    lines = [f"RTL: commit {' '.join(version[:-1])}, rtl/ digest {version[-1][:16]}", ""]
    lines.append(f"{'unit':<10} {'source lines':>19} {'line points':>19} {'branch points':>19}")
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
    lines.append("cover property                           hits")
    if not cover_points:
        short.append("no cover property data")
    for name, count in sorted(cover_points.items()):
        lines.append(f"{name:<40} {count:>5}")
        if not count:
            short.append(f"cover property {name} not hit")
    lines.append("")
    functional_lines, functional_problems = functional_report(build)
    lines += functional_lines
    short += functional_problems
    lines.append("")
    lines.append("exclusions:")
    lines += [
        f"  {entry}  {reason}{'' if entry in used_exclusions else '  (matched no coverage point in this run)'}"
        for entry, _, _, reason in exclusions
    ]
    text = "\n".join(lines)
    (build / "coverage_report.txt").write_text(text + "\n")
    print(text, flush=True)

    problems = [f"failed: {step}" for step in failures] + short
    if problems:
        print("coverage: FAIL\n  " + "\n  ".join(problems), flush=True)
        return 1
    print(
        f"coverage: PASS, every unit at or above {TARGET_PERCENT:.0f}% and every cover property and functional bin hit",
        flush=True,
    )
    return 0


def main():
    args = parse_args()
    build = Path(args.build).resolve()
    started = time.monotonic()
    failures = []
    if args.report_only:
        root = build / SNAPSHOT
        if not root.is_dir():
            sys.exit(f"coverage: no copy of the tree in {build}; run without --report-only first")
    else:
        fresh_build(build)
        root = snapshot_tree(build)
        print(f"coverage: testing a copy of the tree in {root}, commit {(build / 'rtl_version.txt').read_text().split()[0]}", flush=True)
        failures = run_tests(build, root, args.jobs)
        if rtl_digest(root) != (build / "rtl_version.txt").read_text().split()[-1]:
            failures.append("the RTL copy changed during the run")
    status = report(build, root, failures)
    if not args.report_only:
        print(f"coverage: run took {time.monotonic() - started:.0f} s with {args.jobs} jobs", flush=True)
    return status


if __name__ == "__main__":
    sys.exit(main())
