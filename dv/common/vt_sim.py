"""Build and run cocotb tests on Verilator, one build folder per simulation."""

import fcntl
import inspect
import os
import time
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("VT_BUILD", REPO / "build" / "sim"))
JOBS = os.environ.get("VT_JOBS", str(os.cpu_count() or 2))

BUILD_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-j", JOBS,
    "-CFLAGS", "-O1",
]


def read_filelist(path):
    """Expand a .f list (with nested -f) into source paths."""
    sources = []
    for line in (REPO / path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            sources += read_filelist(line[3:].strip())
        else:
            sources.append(REPO / line)
    return sources


def run(name, toplevel, sources, test_module, testcase=None, parameters=None,
        defines=None, build_args=None, seed=None, extra_env=None, module_dir=None):
    """Build `toplevel` once under BUILD/name and run `test_module` on it.

    The cocotb module is looked up in `module_dir`, by default the folder of
    the calling pytest file. Asserts that at least one test ran and none failed.
    """
    if module_dir is None:
        module_dir = Path(inspect.stack()[1].filename).resolve().parent
    runner = get_runner("verilator")
    build_dir = BUILD / name
    build_dir.mkdir(parents=True, exist_ok=True)

    # Parallel pytest workers share one build per name: the first compiles,
    # the others wait on the lock and find it up to date
    with open(build_dir / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        start = time.monotonic()
        runner.build(
            sources=[str(source) for source in sources],
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            parameters=parameters or {},
            defines=defines or {},
            build_args=BUILD_ARGS + list(build_args or []),
            timescale=("1ns", "1ps"),
        )
        # Compile time per build, for the CI time budget
        with open(BUILD / "build_seconds.txt", "a") as log:
            log.write(f"{name} {time.monotonic() - start:.1f}\n")
        fcntl.flock(lock, fcntl.LOCK_UN)

    search = [str(module_dir), str(REPO / "dv"), str(REPO), os.environ.get("PYTHONPATH", "")]
    env = {"PYTHONPATH": os.pathsep.join(search)}
    env.update(extra_env or {})
    test_dir = build_dir / ("run_" + (testcase if isinstance(testcase, str) else test_module))
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        test_dir=test_dir,
        testcase=testcase,
        seed=seed if seed is not None else 1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
        extra_env=env,
        timescale=("1ns", "1ps"),
    )
    total, failed = get_results(results)
    assert total > 0, f"{test_module}: no test ran"
    assert failed == 0, f"{test_module}: {failed} of {total} tests failed"
