"""Run each mutant of the table against its test on a patched copy of the RTL.

Usage: python3 dv/mutants/run.py [--jobs N] [--baseline-only] [ID ...]
A mutant is killed when its test fails, the testbench's cycle watchdog included. A build error is no kill,
and no row counts as killed when its test already fails on the unmodified RTL.
A survivor is waived only when waivers.tsv names it and eqy proves the mutated module equal to the RTL
at every parameter set the waiver gives. Exits 1 when a mutant survives that is not waived so, or when a
row cannot be applied."""

import argparse
import csv
import os
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
WAIVERS = Path(__file__).with_name("waivers.tsv")
WORK = REPO / "build" / "mutants"
BUILD_JOBS = 1


def apply(row, root):
    """Copy the RTL to root and replace the row's line; return False when the line no longer matches."""
    if root.exists():
        shutil.rmtree(root)
    shutil.copytree(REPO / "rtl", root / "rtl")
    path = root / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    # The drawn line may have moved since the draw; take the occurrence of its text nearest to it
    places = [index for index, text in enumerate(lines, start=1) if text.split("//")[0].strip() == row["old"]]
    if not places:
        return False
    number = min(places, key=lambda place: abs(place - int(row["line"])))
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_test(test, root, build, log_file):
    """Run a unit test against the RTL under root, building into build; return its exit code and log."""
    env = dict(os.environ, CHX_RTL_ROOT=str(root), CHX_BUILD=str(build), CHX_BUILD_JOBS=str(BUILD_JOBS))
    result = subprocess.run([sys.executable, "-m", "pytest", "-q", "-x", "-m", "not long", str(REPO / test)],
                            cwd=REPO, env=env, capture_output=True, text=True)
    log = result.stdout + result.stderr
    log_file.write_text(log)
    return result.returncode, log


def run_baseline(test):
    """Run a test on the unmodified RTL, so that a kill means the fault was seen; return its time too.

    It builds into the tree's own build folder, so the simulators of an earlier make test are reused."""
    started = time.monotonic()
    code, _ = run_test(test, REPO, REPO / "build", WORK / f"baseline_{Path(test).name}.log")
    return test, code == 0, time.monotonic() - started


def prove_equivalent(row, waiver, root):
    """Prove with eqy that the mutated copy under root equals the RTL at every parameter set of the waiver."""
    top = waiver["top"]
    for index, parameters in enumerate(waiver["parameters"].split(";")):
        overrides = " ".join(f"-G {item}" for item in parameters.split())

        def read(base):
            files = " ".join(str(base / name) for name in waiver["files"].split())
            return f"read_slang --top {top} {overrides} {files}\nprep -top {top}\n"

        # Leave the nets the mutated line drives unmatched, so only the module's outputs and registers are compared
        nomatch = "".join(f"gold-nomatch {name}\n" for name in waiver["nomatch"].split())
        config = root / f"equivalence_{index}.eqy"
        config.write_text(f"[gold]\n{read(REPO)}\n[gate]\n{read(root)}\n[match *]\n{nomatch}\n"
                          "[strategy sat]\nuse sat\ndepth 2\n")
        result = subprocess.run(["eqy", "-f", str(config), "-d", str(root / f"equivalence_{index}")],
                                cwd=root, env=dict(os.environ, TMPDIR="/tmp"), capture_output=True, text=True)
        log = result.stdout + result.stderr
        (root / f"equivalence_{index}.log").write_text(log)
        proved = result.returncode == 0 and "DONE (PASS" in log
        print(f"mutant {row['id']:>3} equivalence at {parameters}: {'proved' if proved else 'NOT proved'}",
              flush=True)
        if not proved:
            return False
    return True


def run_one(row):
    root = WORK / f"m{row['id']}"
    if not apply(row, root):
        return row, "line gone", ""
    code, log = run_test(row["test"], root, root / "build", root / f"pytest_{Path(row['test']).name}.log")
    if "runner: build failed for" in log:
        return row, "build error", log
    return row, ("killed" if code != 0 else "survived"), log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--baseline-only", action="store_true", help="only run the tests on the unmodified RTL")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    rows = list(csv.DictReader(TABLE.open(), delimiter="\t"))
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    waived = {}
    if WAIVERS.exists():
        waived = {row["id"]: row for row in csv.DictReader(WAIVERS.open(), delimiter="\t")}
    if len(waived) > 2:
        sys.exit(f"mutants: {len(waived)} waivers, at most two are allowed")
    unexplained = [row_id for row_id, waiver in waived.items() if not (waiver["reason"] or "").strip()]
    if unexplained:
        sys.exit(f"mutants: waived rows without a reason: {', '.join(unexplained)}")
    WORK.mkdir(parents=True, exist_ok=True)
    # Share the cores between the parallel simulator builds
    global BUILD_JOBS
    BUILD_JOBS = max(1, (os.cpu_count() or 2) // args.jobs)
    failures = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Check every test on the unmodified RTL first
        tests = sorted({row["test"] for row in rows})
        clean = {}
        seconds = {}
        for test, passed, duration in pool.map(run_baseline, tests):
            clean[test] = passed
            seconds[test] = duration
            print(f"baseline {test}: {'passes' if passed else 'FAILS on the unmodified RTL'} ({duration:.0f} s)",
                  flush=True)
        if args.baseline_only:
            sys.exit(0 if all(clean.values()) else 1)
        # Start the mutants of the slowest tests first, so the last ones to finish are short
        rows.sort(key=lambda row: -seconds[row["test"]])
        for row, verdict, _ in pool.map(run_one, rows):
            if verdict == "killed" and not clean[row["test"]]:
                verdict = "unknown, test fails without the fault"
            note = ""
            if verdict == "survived" and row["id"] in waived:
                if prove_equivalent(row, waived[row["id"]], WORK / f"m{row['id']}"):
                    note = f" (waived, proved equivalent: {waived[row['id']]['reason']})"
                else:
                    note = " (waiver refused: equivalence not proved)"
                    failures += 1
            elif verdict != "killed":
                failures += 1
            print(f"mutant {row['id']:>3} {row['unit']:<10} {row['kind']:<8} {verdict}{note}: "
                  f"{row['file']}:{row['line']}  {row['old']}  ->  {row['new']}", flush=True)
    total = len(rows)
    print(f"mutants: {total - failures} passed, {failures} failed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
