"""Build and run cocotb tests on Verilator from the project's file lists."""

import fcntl
import hashlib
import os
import sys
import time
from pathlib import Path

from cocotb_tools.runner import Verilator

REPO = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("CHX_BUILD", REPO / "build"))
# A mutant run points this at a patched copy of the tree
RTL_ROOT = Path(os.environ.get("CHX_RTL_ROOT", REPO)).resolve()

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

# CHX_COVERAGE=1 builds with line, branch and cover-property coverage and adds the cover points;
# each test writes coverage.dat into its own test folder
COVERAGE = os.environ.get("CHX_COVERAGE") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVERAGE_FILELIST = "rtl/coverage/cover.f"
FUNCOV_FILE = "functional_coverage.yml"
TOP_PREFIX = "chx_top"
# CHX_BUILD_JOBS caps the C++ build threads on a loaded machine
BUILD_JOBS = int(os.environ.get("CHX_BUILD_JOBS", os.cpu_count() or 2))
COMPILE_JOBS_MAX = 4
# The only signals below the top's ports that the testbench reaches
PUBLIC_FILE = REPO / "dv" / "tb" / "public.vlt"
# C++ optimization of the generated model: -O1 compiled the 8-port top about a tenth faster and simulated slower.
# GCC's value numbering follows each load back over the stores before it, up to 1,000 alias queries a load by
# default, which grows with the square of a function's size. One 7 MB model function of the 32-port top (the
# checkers' sampled values behind the crossbar output checker's 32-way selects) took over 1,250 s of CPU at the
# default and 35 s at 100 queries, so the cap bounds the build's longest file. It drops no code and no check.
CXX_VN_CAP = "--param=sccvn-max-alias-queries-per-access=100"
CXX_OPT_ARGS = [f"OPT_FAST=-Os {CXX_VN_CAP}", "OPT_SLOW=-O0", "OPT_GLOBAL=-Os"]
# One line per simulator build, with its Verilator and C++ compile times
BUILD_TIMES = "build_times.txt"
# The 32-port synthesis and layout replace the generic register-file wrapper with the ASAP7 one on the
# platform's register-file macros, which simulate through these models. They are read from the checkout,
# because a mutant run copies only rtl/.
GENERIC_REGISTER_FILE = "rtl/common/chx_rf_1r1w.sv"
ASAP7_REGISTER_FILE = [REPO / "syn" / "pnr" / "asap7" / name for name in
                       ("chx_rf_1r1w.sv", "fakeregfile_model.sv", "fakeregfile_64x64.sv", "fakeregfile_128x64.sv")]


class ChxVerilator(Verilator):
    """cocotb's Verilator runner with only the signals of PUBLIC_FILE public and timed build steps."""

    def _build_command(self):
        verilate, compile_model = super()._build_command()
        # Make the top module and the listed signals public in place of every signal. The blanket
        # --public-flat-rw keeps each signal in its own variable and stops most of Verilator's optimization.
        if "--public-flat-rw" in verilate:
            verilate = [arg for arg in verilate if arg != "--public-flat-rw"]
            verilate += ["--public-depth", "1", str(PUBLIC_FILE)]
        # Compile with the project's job count, at most cocotb's four so that the 32-port compile fits in memory
        jobs = compile_model.index("-j")
        compile_model[jobs + 1] = str(min(BUILD_JOBS, COMPILE_JOBS_MAX))
        return [verilate, compile_model + CXX_OPT_ARGS]

    def _execute_cmds(self, cmds, cwd, stdout=None):
        # Time each build step and log it beside the other builds
        for cmd in cmds:
            started = time.monotonic()
            super()._execute_cmds([cmd], cwd, stdout)
            step = {"verilator": "verilate", "make": "compile"}.get(Path(cmd[0]).name)
            if step:
                seconds = time.monotonic() - started
                jobs = BUILD_JOBS if step == "verilate" else min(BUILD_JOBS, COMPILE_JOBS_MAX)
                line = f"{self.build_dir.name} {step} {seconds:.0f} s, {jobs} jobs"
                print(f"runner: {line}", flush=True)
                with open(BUILD / BUILD_TIMES, "a") as log:
                    log.write(line + "\n")


def read_filelist(path):
    """Return the source files named by a .f file, nested -f lists included."""
    path = Path(path)
    if not path.is_absolute():
        path = RTL_ROOT / path
    elif RTL_ROOT != REPO and path.is_relative_to(REPO) and not path.is_relative_to(RTL_ROOT):
        path = RTL_ROOT / path.relative_to(REPO)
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
            sources.append(RTL_ROOT / line)
    return sources


def _build_stamp(build_dir, toplevel, sources, build_args, parameters):
    """Stamp file named by a hash of everything that selects the build."""
    key = repr((toplevel, [str(source) for source in sources], build_args, sorted((parameters or {}).items()),
                str(PUBLIC_FILE), CXX_OPT_ARGS))
    return Path(build_dir) / f"build_{hashlib.sha1(key.encode()).hexdigest()[:16]}.stamp"


def _build_current(build_dir, toplevel, sources, build_args, parameters):
    """True when the simulator of this exact build exists and is newer than every source.

    The cocotb runner reruns Verilator and recompiles every C++ file on each call, so an unchanged
    build is skipped here."""
    stamp = _build_stamp(build_dir, toplevel, sources, build_args, parameters)
    binary = Path(build_dir) / toplevel
    if not stamp.exists() or not binary.exists():
        return False
    built = min(stamp.stat().st_mtime, binary.stat().st_mtime)
    return all(Path(source).stat().st_mtime < built for source in [*sources, PUBLIC_FILE])


def _build(runner, sources, toplevel, parameters, build_args, build_dir):
    """Build the simulator and stamp it, so later runs of the same build skip this."""
    runner.build(
        sources=sources,
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        build_args=VERILATOR_ARGS + ["-j", str(BUILD_JOBS)] + list(build_args),
        build_dir=build_dir,
        always=False,
        timescale=("1ns", "1ps"),
    )
    _build_stamp(build_dir, toplevel, sources, VERILATOR_ARGS + list(build_args), parameters).write_text("built\n")


def with_asap7_register_file(sources):
    """Replace the generic register-file wrapper in `sources` with the ASAP7 wrapper and its macro models."""
    generic = RTL_ROOT / GENERIC_REGISTER_FILE
    if generic not in sources:
        raise AssertionError(f"no {GENERIC_REGISTER_FILE} among the sources to replace")
    index = sources.index(generic)
    return sources[:index] + ASAP7_REGISTER_FILE + [source for source in sources[index + 1:] if source != generic]


def run(name, toplevel, filelists, test_module, module_dir, parameters=None, testcase=None,
        extra_sources=(), build_args=(), plusargs=(), extra_env=None, seed=1, build_name=None,
        asap7_register_file=False):
    """Build `toplevel` into build/<name> and run the cocotb module `test_module` found in `module_dir`.

    With `asap7_register_file`, the build reads the ASAP7 register-file wrapper and macro models in place of
    the generic wrapper, as the 32-port synthesis and layout do.

    With `build_name`, the simulator is built once into build/<build_name> under a file lock, so
    parallel pytest workers share it, and the test runs in build/<name>.
    Raises when a cocotb test fails, so a pytest wrapper fails with it."""
    sources = []
    for filelist in filelists:
        sources += read_filelist(filelist)
    if asap7_register_file:
        sources = with_asap7_register_file(sources)
    sources += [Path(s) for s in extra_sources]
    build_args = list(build_args)
    if COVERAGE:
        sources += read_filelist(COVERAGE_FILELIST)
        build_args += COVERAGE_ARGS
    build_dir = BUILD / (build_name or name)
    test_dir = BUILD / name
    build_dir.mkdir(parents=True, exist_ok=True)
    test_dir.mkdir(parents=True, exist_ok=True)
    runner = ChxVerilator()
    with open(BUILD / f"{build_name or name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        try:
            if _build_current(build_dir, toplevel, sources, VERILATOR_ARGS + list(build_args), parameters):
                runner.sources = sources
                runner.verilog_sources = []
                runner.vhdl_sources = []
            else:
                _build(runner, sources, toplevel, parameters, build_args, build_dir)
        except Exception:
            # The marker is assembled here so that a traceback quoting this line does not contain it
            print("runner: build {} for {}".format("failed", name), flush=True)
            raise
    env = {"PYTHONPATH": os.pathsep.join([str(module_dir), str(REPO / "dv"), os.environ.get("PYTHONPATH", "")])}
    # A top-level test writes its functional cover points beside its line coverage
    funcov_file = test_dir / FUNCOV_FILE
    funcov_file.unlink(missing_ok=True)
    if COVERAGE:
        env["CHX_FUNCOV_FILE"] = str(funcov_file)
    # The cocotb runner replaces PYTHONPATH with sys.path, so the test's folders go there too
    for folder in (str(REPO / "dv"), str(module_dir)):
        if folder not in sys.path:
            sys.path.insert(0, folder)
    env.update(extra_env or {})
    # Every register starts from a random value unless the caller chose the initial state
    plusargs = list(plusargs)
    if not any(arg.startswith("+verilator+rand+reset") for arg in plusargs):
        plusargs += ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        testcase=testcase,
        build_dir=build_dir,
        test_dir=test_dir,
        plusargs=plusargs,
        extra_env=env,
        seed=seed,
        results_xml=str(Path(test_dir) / f"{test_module}_{testcase or 'all'}_results.xml"),
    )
    from cocotb_tools.runner import get_results

    total, failed = get_results(results)
    if total == 0:
        raise AssertionError(f"{name}: no cocotb test ran")
    if COVERAGE and toplevel.startswith(TOP_PREFIX) and not funcov_file.exists():
        raise AssertionError(f"{name}: the top-level test wrote no functional coverage to {funcov_file}")
    if failed:
        raise AssertionError(f"{name}: {failed} of {total} cocotb tests failed")
    return total
