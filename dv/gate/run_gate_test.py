#!/usr/bin/env python3
"""Run a cocotb test of the repository on a synthesized netlist in Verilator."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
DEFAULT_TOPLEVEL = "chx_top_8p"
DEFAULT_TEST = "dv/tests/test_top_datapath.py"
DEFAULT_TESTCASE = "each"


def cell_models():
    """The platform's combinational cell models, flop models that Verilator evaluates after the clock
    edge, and the register-file models of this repository."""
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        raise SystemExit("gate test: FAIL, FLOW_HOME must name the OpenROAD flow")
    stdcell = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(stdcell.glob("asap7sc7p5t_*_RVT_*.v"))
    if len(models) != 5:
        raise SystemExit(f"gate test: FAIL, expected 5 RVT cell model files in {stdcell}, found {len(models)}")

    # Replace the platform's UDP flops; a netlist with any other flop type then fails to build
    models = [model for model in models if "_SEQ_" not in model.name] + [REPO / "dv" / "gate" / "chx_asap7_flops.v"]
    models += sorted((REPO / "syn" / "pnr" / "asap7").glob("fakeregfile_*.sv"))
    return models


def public_top_only(runner_module):
    """Make only the top module public, in place of the --public-flat-rw the cocotb runner always adds.

    Making every net of the 450,000-cell netlist public took Verilator past 5 GB before it had
    written any C++, and the test reads only top-level ports."""
    build_command = runner_module.Verilator._build_command

    def with_public_top(self):
        commands = build_command(self)
        replaced = []
        for command in commands:
            args = []
            for arg in command:
                args += ["--public-depth", "1"] if arg == "--public-flat-rw" else [arg]
            replaced.append(args)
        return replaced

    runner_module.Verilator._build_command = with_public_top


def split_netlist(netlist, folder):
    """Write each module of an assembled netlist to its own file; return the files by module name."""
    folder.mkdir(parents=True, exist_ok=True)
    files = {}
    for match in re.finditer(r"^module\s+(\S+?)\s*\(.*?^endmodule\b", netlist.read_text(), re.MULTILINE | re.DOTALL):
        name = match.group(1)
        path = folder / (re.sub(r"[^\w.]", "_", name.lstrip("\\")) + ".v")
        text = match.group(0) + "\n"
        if not path.exists() or path.read_text() != text:
            path.write_text(text)
        files[name] = path
    return files


def instanced(text):
    """Unit netlist modules instanced in a module text."""
    return set(re.findall(r"^\s*(chx_\w+_netlist)\s+\S+\s*\(", text, re.MULTILINE))


def unit_library(unit, files, build, models, jobs, cxx_opt):
    """Verilate and compile one unit netlist into a library with its own Verilog wrapper.

    Each unit is verilated alone, so Verilator never holds the whole netlist, and a unit used by
    several instances (the link units) is built once. Units inside the unit go into its library."""
    sources = [files[unit]]
    pending = [unit]
    while pending:
        for inner in sorted(instanced(files[pending.pop()].read_text())):
            if files[inner] not in sources:
                sources.append(files[inner])
                pending.append(inner)
    folder = build / f"lib_{unit}"
    library = folder / f"lib{unit}.a"
    wrapper = folder / f"{unit}.sv"
    newest = max(path.stat().st_mtime for path in sources + models)
    if library.exists() and wrapper.exists() and library.stat().st_mtime > newest:
        print(f"gate test: {unit} library is current", flush=True)
        return wrapper, library
    # Verilate, then compile once Verilator has exited and given back its memory
    verilate = [
        "verilator", "--cc", "--lib-create", unit, "--top-module", unit, "--Mdir", str(folder),
        "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-SPECIFYIGN", "--x-assign", "unique", "--x-initial", "unique",
        "--output-split", "5000", "-CFLAGS", f"{cxx_opt} -fPIC",
    ] + [str(path) for path in sources + models]
    compile_library = ["make", "-C", str(folder), "-f", f"V{unit}.mk", "-j", str(jobs), f"lib{unit}.a"]
    print(f"gate test: building the {unit} library from {len(sources)} netlists", flush=True)
    start = time.monotonic()
    log = build / f"lib_{unit}.log"
    with open(log, "w") as output:
        result = subprocess.run(verilate, stdout=output, stderr=subprocess.STDOUT, check=False)
        if result.returncode == 0:
            result = subprocess.run(compile_library, stdout=output, stderr=subprocess.STDOUT, check=False)
    if result.returncode != 0 or not library.exists():
        raise SystemExit(f"gate test: FAIL, the {unit} library did not build, see {log}")
    print(f"gate test: {unit} library built in {time.monotonic() - start:.0f} s", flush=True)
    return wrapper, library


def unit_libraries(netlist, build, jobs, parallel, cxx_opt):
    """Build a library of every unit the glue instances; return the glue files, wrappers and libraries."""
    files = split_netlist(netlist, build / "netlist")

    # Build the reset synchronizer as a library too, so that the Verilated glue holds no flops
    for name in [name for name in files if name.startswith("\\chx_reset_sync$")]:
        plain = "chx_reset_sync_netlist"
        path = files.pop(name)
        path.write_text(path.read_text().replace(name + " ", plain + " ", 1))
        files[plain] = path
        for other in files.values():
            text = other.read_text()
            if name + " " in text and other != path:
                other.write_text(text.replace(name + " ", plain + " "))
    glue = [path for name, path in files.items() if not re.fullmatch(r"chx_\w+_netlist", name)]
    units = sorted(set().union(*(instanced(path.read_text()) for path in glue)))
    models = [path for path in cell_models() if path.suffix == ".v"]
    with concurrent.futures.ThreadPoolExecutor(max_workers=parallel) as pool:
        built = list(pool.map(lambda unit: unit_library(unit, files, build, models, jobs, cxx_opt), units))
    wrappers = [wrapper for wrapper, _ in built]
    libraries = [library for _, library in built]
    return glue, wrappers, libraries


def case_times(results_xml):
    """Simulated and wall time of each cocotb test in a results file, without the simulator build."""
    if not results_xml.exists():
        return "no results file"
    times = []
    for case in ElementTree.parse(results_xml).iter("testcase"):
        props = {prop.get("name"): prop.get("value") for prop in case.iter("property")}
        simulated = float(props.get("sim_time_duration", 0)) / 1000
        unit = {"ns": "us", "ps": "ns"}.get(props.get("sim_time_unit"), "?")
        times.append(f"{case.get('name')} {simulated:.1f} {unit} simulated in {float(case.get('time', 0)):.1f} s")
    return ", ".join(times)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path, help="netlist joined by make from the synthesis unit netlists, or written by dv/gate/synth.sh")
    parser.add_argument("--build", type=Path, default=REPO / "build" / "gate_sim")
    parser.add_argument("--toplevel", default=DEFAULT_TOPLEVEL)
    parser.add_argument("--test", type=Path, default=REPO / DEFAULT_TEST, help="cocotb test file")
    parser.add_argument("--testcase", default=DEFAULT_TESTCASE,
                        help="comma-separated tests of the file, each for every test in its own run, or all for every test in one run")
    parser.add_argument("--flat", action="store_true", help="verilate the whole netlist at once")
    parser.add_argument("--parallel", type=int, default=2, help="unit libraries built at once")
    parser.add_argument("--cxx-opt", default="-O0", help="C++ optimization of the verilated model")
    args = parser.parse_args()
    if not args.netlist.is_file():
        raise SystemExit(f"gate test: FAIL, no netlist at {args.netlist}")

    # Point the shared runner at its own build folder before it is imported
    os.environ["CHX_BUILD"] = str(args.build.resolve())
    os.environ.setdefault("CHX_BUILD_JOBS", "3")
    sys.path.insert(0, str(REPO / "dv"))
    import cocotb_tools.runner
    from tb.runner import run

    public_top_only(cocotb_tools.runner)

    # Build the unit netlists as libraries, then the glue around their wrappers
    sources = [args.netlist.resolve()] + cell_models()
    libraries = []
    if not args.flat:
        glue, wrappers, libraries = unit_libraries(
            args.netlist.resolve(), args.build.resolve(), int(os.environ["CHX_BUILD_JOBS"]), args.parallel, args.cxx_opt)
        if libraries:
            sources = glue + wrappers + cell_models()
            print(f"gate test: {len(libraries)} unit libraries, glue in {len(glue)} modules", flush=True)
    link = ["-CFLAGS", args.cxx_opt] + [str(path) for path in libraries] if libraries else ["--timing", "-fno-inline"]

    # Run each case in its own simulation on the one simulator build, and go on past a failure
    test = args.test.resolve()
    if args.testcase == "all":
        testcases = [None]
    elif args.testcase == "each":
        testcases = re.findall(r"^@cocotb\.test\(.*\)\s*\nasync def (\w+)", test.read_text(), re.MULTILINE)
    else:
        testcases = [case for case in args.testcase.split(",") if case]
    if not testcases:
        raise SystemExit(f"gate test: FAIL, no cocotb test selected in {test}")
    print(f"gate test: building {args.toplevel} from {args.netlist} in {len(sources)} files", flush=True)
    results = []
    for testcase in testcases:
        label = testcase or "all"
        print(f"gate test: running {test.stem} {label}", flush=True)
        name = f"gate_{args.toplevel}_{test.stem}_{label}"
        results_xml = args.build.resolve() / name / f"{test.stem}_{label}_results.xml"
        results_xml.unlink(missing_ok=True)
        start = time.monotonic()
        try:
            total = run(
                name=name,
                toplevel=args.toplevel,
                filelists=[],
                test_module=test.stem,
                module_dir=test.parent,
                testcase=testcase,
                extra_sources=sources,
                build_args=["-Wno-lint", "-Wno-style", "-Wno-SPECIFYIGN"] + link,
                build_name=f"gate_{args.toplevel}",
            )
            outcome = f"PASS, {total} cocotb tests"
        except Exception as error:
            outcome = f"FAIL, {type(error).__name__}: {error}"
        outcome += f" ({case_times(results_xml)})"
        results.append((label, outcome, time.monotonic() - start))
        print(f"gate test: {test.stem} {label} {outcome}, {results[-1][2]:.0f} s with any build", flush=True)

        # Stop when the simulator did not build, rather than build it again for every case
        if not (args.build.resolve() / f"gate_{args.toplevel}" / args.toplevel).exists():
            print("gate test: FAIL, the simulator did not build", flush=True)
            return 1

    # Summarize every case, then fail if any did
    print(f"gate test: {test.stem} on {args.netlist}")
    for label, outcome, seconds in results:
        print(f"gate test:   {label}: {outcome}, {seconds:.0f} s with any build")
    failed = [label for label, outcome, _ in results if outcome.startswith("FAIL")]
    if failed:
        print(f"gate test: FAIL, {len(failed)} of {len(results)} cases failed: {', '.join(failed)}")
        return 1
    print(f"gate test: PASS, {len(results)} of {len(results)} cases")
    return 0


if __name__ == "__main__":
    sys.exit(main())
