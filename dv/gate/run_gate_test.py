#!/usr/bin/env python3
"""Run a cocotb test of the repository on a synthesized netlist in Verilator."""

import argparse
import os
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
DEFAULT_TOPLEVEL = "chx_top_8p"
DEFAULT_TEST = "dv/tests/test_top_datapath.py"
DEFAULT_TESTCASE = "forwarding_and_accounting"


def cell_models():
    """The platform's cell models and the register-file models of this repository."""
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        raise SystemExit("gate test: FAIL, FLOW_HOME must name the OpenROAD flow")
    stdcell = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(stdcell.glob("asap7sc7p5t_*_RVT_*.v"))
    if len(models) != 5:
        raise SystemExit(f"gate test: FAIL, expected 5 RVT cell model files in {stdcell}, found {len(models)}")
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path, help="netlist written by dv/gate/synth.sh")
    parser.add_argument("--build", type=Path, default=REPO / "build" / "gate_sim")
    parser.add_argument("--toplevel", default=DEFAULT_TOPLEVEL)
    parser.add_argument("--test", type=Path, default=REPO / DEFAULT_TEST, help="cocotb test file")
    parser.add_argument("--testcase", default=DEFAULT_TESTCASE, help="one test of the file, or all for every test")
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

    sources = [args.netlist.resolve()] + cell_models()
    test = args.test.resolve()
    testcase = None if args.testcase == "all" else args.testcase
    print(f"gate test: building {args.toplevel} from {args.netlist} with {len(sources) - 1} model files", flush=True)
    total = run(
        name=f"gate_{args.toplevel}_{test.stem}_{args.testcase}",
        toplevel=args.toplevel,
        filelists=[],
        test_module=test.stem,
        module_dir=test.parent,
        testcase=testcase,
        extra_sources=sources,
        build_args=["-Wno-lint", "-Wno-style", "-Wno-SPECIFYIGN", "--timing", "-fno-inline"],
        build_name=f"gate_{args.toplevel}",
    )
    print(f"gate test: PASS, {total} cocotb tests of {test.stem} ({args.testcase}) on {args.netlist}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
