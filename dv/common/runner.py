import fcntl
import os
import shutil
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
BUILD_ROOT = Path(os.environ.get("GR_BUILD_DIR", ROOT / "build")) / "sim"

# Every build compiles the same Verilator runtime, so ccache saves most of the C++ time.
if shutil.which("ccache"):
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))

# Assertions on, and every variable and X starts from the seed, so that no test
# passes on a lucky initial state.
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique"]

# Coverage runs (GR_COVERAGE=1) add line, branch and cover-point counting, and every run writes
# its own data file into its build folder, because several tests can share one build.
COVERAGE = os.environ.get("GR_COVERAGE") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", str(ROOT / "dv/coverage/exclusions.vlt")]

# Mutant runs (GR_SOURCE_PATHS=relative) name the sources relative to the build folder. Verilator
# writes source names into the C++ it generates, so copies of the tree at different places then
# compile to the same text and share their cached objects.
RELATIVE_SOURCES = os.environ.get("GR_SOURCE_PATHS") == "relative"


def read_flist(flist):
    """Source paths of a file list, one repository-relative path a line."""
    paths = []
    for line in (ROOT / flist).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("#", "//")):
            paths.append(ROOT / line)
    return paths


def run(
    name,
    toplevel,
    test_module,
    sources=(),
    flist="rtl/payload.f",
    parameters=None,
    defines=None,
    build_args=(),
    seed=1,
    testcase=None,
    plusargs=(),
    clock="clk_i",
):
    """Build a Verilator simulation of a file list and sources, and run its cocotb tests.

    A unit test can pass flist=None and name every source itself.

    Each name gets its own build folder, so tests never share a model. Warnings
    stay fatal: a test that needs -Wno-<rule> passes it in build_args with a
    comment giving the reason. The test must hold reset low from time zero.
    """
    assert "-Wno-fatal" not in build_args, "warnings stay fatal; waive a named rule with its reason"
    build_dir = BUILD_ROOT / name
    build_dir.mkdir(parents=True, exist_ok=True)
    gate_bind = build_dir / "assert_gate_bind.sv"
    bind_text = f"bind {toplevel} gr_tb_assert_gate u_assert_gate (.clk_i({clock}));\n"

    # Tests that share a build folder can run in parallel, so one builds while the others wait.
    runner = get_runner("verilator")
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not gate_bind.exists() or gate_bind.read_text() != bind_text:
            gate_bind.write_text(bind_text)
        paths = [
            *(read_flist(flist) if flist else []),
            *(ROOT / source for source in sources),
            ROOT / "dv/common/gr_tb_assert_gate.sv",
            gate_bind,
        ]
        # The runner makes every source absolute, so relative names go in as plain arguments.
        relative = [os.path.relpath(path, build_dir) for path in paths] if RELATIVE_SOURCES else []
        runner.build(
            sources=[] if RELATIVE_SOURCES else paths,
            hdl_toplevel=toplevel,
            parameters=parameters or {},
            defines=defines or {},
            build_args=[*BUILD_ARGS, *(COVERAGE_ARGS if COVERAGE else []), *build_args, *relative],
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
        )

    if COVERAGE:
        # A list of test cases would put brackets and spaces into the file name.
        cases = "_".join(testcase) if isinstance(testcase, (list, tuple)) else testcase
        label = f"{test_module}_{cases}" if cases else test_module
        plusargs = [*plusargs, f"+verilator+coverage+file+{build_dir / f'coverage_{label}.dat'}"]
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=build_dir,
        seed=seed,
        testcase=testcase,
        plusargs=[f"+verilator+seed+{seed}", "+verilator+rand+reset+2", *plusargs],
    )
    count, failed = get_results(results)
    assert count > 0, f"{name}: no cocotb test ran"
    assert failed == 0, f"{name}: {failed} of {count} cocotb tests failed"
    return results
