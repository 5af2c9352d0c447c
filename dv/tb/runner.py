"""Build and run cocotb tests on Verilator from the project's file lists."""

import os
from pathlib import Path

from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("CHX_BUILD", REPO / "build"))

VERILATOR_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-DECLFILENAME",
    "-Wno-UNUSEDSIGNAL",
    "-Wno-UNUSEDPARAM",
    "-Wno-PINCONNECTEMPTY",
    "-Wno-GENUNNAMED",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-O2",
    "--output-split",
    "20000",
]


def read_filelist(path):
    """Return the source files named by a .f file, nested -f lists included."""
    path = Path(path)
    if not path.is_absolute():
        path = REPO / path
    sources = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            sources += read_filelist(line[3:].strip())
        elif line.startswith("+") or line.startswith("-"):
            continue
        else:
            sources.append(REPO / line)
    return sources


def run(name, toplevel, filelists, test_module, module_dir, parameters=None, testcase=None,
        extra_sources=(), build_args=(), plusargs=(), extra_env=None, seed=1):
    """Build `toplevel` into build/<name> and run the cocotb module `test_module` found in `module_dir`.

    Raises when a cocotb test fails, so a pytest wrapper fails with it."""
    sources = []
    for filelist in filelists:
        sources += read_filelist(filelist)
    sources += [Path(s) for s in extra_sources]
    build_dir = BUILD / name
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        build_args=VERILATOR_ARGS + ["-j", str(os.cpu_count() or 2)] + list(build_args),
        build_dir=build_dir,
        always=False,
        timescale=("1ns", "1ps"),
    )
    env = {"PYTHONPATH": os.pathsep.join([str(module_dir), str(REPO / "dv"), os.environ.get("PYTHONPATH", "")])}
    env.update(extra_env or {})
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        testcase=testcase,
        build_dir=build_dir,
        test_dir=build_dir,
        plusargs=list(plusargs),
        extra_env=env,
        seed=seed,
        results_xml=f"{name}_results.xml",
    )
    from cocotb_tools.runner import get_results

    total, failed = get_results(results)
    if total == 0:
        raise AssertionError(f"{name}: no cocotb test ran")
    if failed:
        raise AssertionError(f"{name}: {failed} of {total} cocotb tests failed")
    return total
