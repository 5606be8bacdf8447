"""Build and run cocotb tests on Verilator, one build folder per simulation."""

import fcntl
import hashlib
import inspect
import os
import re
import resource
import shutil
import subprocess
import tempfile
import time
from pathlib import Path

from cocotb_tools.runner import Verilator, get_results

REPO = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("VT_BUILD", REPO / "build" / "sim"))
RUNTIME_CACHE = Path(os.environ.get("VT_RUNTIME_CACHE", BUILD / "runtime"))
# Cores this process may run on, which is what nproc and pytest-xdist count.
# os.cpu_count() and cocotb's compile jobs count every core of the machine.
CORES = len(os.sched_getaffinity(0))
JOBS = os.environ.get("VT_JOBS", str(CORES))

# Line and branch coverage of every simulation, one .dat per run under
# COVERAGE/<pytest item>, merged by make coverage. VT_COVERAGE=0 turns it off.
COVERAGE = os.environ.get("VT_COVERAGE", "1") != "0"
COVERAGE_DIR = BUILD / "coverage"

BUILD_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-j", JOBS,
]

# Model code at -O1. Constructors and other run-once code stay at -O0,
# because they are half of the C++ and never run long.
MAKE_OPT = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"]

# ccache, where installed, lets a mutant build compile only the C++ files its
# change touches. Coverage builds are compiled once per run, and ccache would
# only add its own few percent to them.
OBJCACHE = ["OBJCACHE=ccache"] if shutil.which("ccache") and not COVERAGE else []
os.environ.setdefault("CCACHE_DIR", str(BUILD / "ccache"))


class Runner(Verilator):
    """The cocotb Verilator runner with our optimization levels and a shared runtime.

    Every model links the same Verilator runtime objects (verilated.o and the
    like), a good part of a unit bench's compile. The first build
    compiles them and leaves them in RUNTIME_CACHE, under a key made of the
    exact commands that compile them, and later builds copy them in.
    """

    def _build_command(self):
        commands = super()._build_command()
        verilate, make = commands

        # Verilator writes the source names into the C++ it generates. Without
        # coverage we name them relative to the build folder, so that two
        # copies of the repository give the same C++ and ccache can share it.
        # The coverage report needs the full names.
        if not COVERAGE:
            sources = {str(source.value) for source in self._sources}
            verilate[:] = [os.path.relpath(arg, self.build_dir) if arg in sources else arg for arg in verilate]

        # Make gets one job per core we may use. cocotb caps it at four,
        # which would leave most of the large build's twelve groups queued.
        jobs = make.index("-j") + 1
        make[jobs] = str(CORES)
        make += MAKE_OPT + OBJCACHE
        return commands

    def _execute_cmds(self, cmds, cwd, stdout=None):
        if cmds[-1][0] != "make":
            return super()._execute_cmds(cmds, cwd, stdout)
        verilate, make = cmds
        super()._execute_cmds([verilate], cwd, stdout)
        objects, cache = self._runtime(make)
        for name in objects:
            if (cache / name).exists() and not (self.build_dir / name).exists():
                # A fresh copy is newer than Vtop.mk, so make takes it as built
                shutil.copyfile(cache / name, self.build_dir / name)
        super()._execute_cmds([make], cwd, stdout)
        cache.mkdir(parents=True, exist_ok=True)
        for name in objects:
            if not (cache / name).exists():
                with tempfile.NamedTemporaryFile(dir=cache, delete=False) as part:
                    shutil.copyfile(self.build_dir / name, part.name)
                os.replace(part.name, cache / name)

    def _runtime(self, make):
        """Runtime object names of this build, and their cache folder."""
        names = []
        listing = False
        for line in (self.build_dir / "Vtop_classes.mk").read_text().splitlines():
            if line.startswith(("VM_GLOBAL_FAST +=", "VM_GLOBAL_SLOW +=")):
                listing = True
            elif listing and line.strip():
                names.append(line.strip(" \\") + ".o")
            else:
                listing = False
        dry_run = subprocess.run(make + ["-n", "-B"] + names, cwd=self.build_dir, env=self.env,
                                 capture_output=True, text=True, check=True).stdout
        compiles = [line for line in dry_run.splitlines() if " -c " in line]
        key = hashlib.sha256("\n".join(compiles).encode()).hexdigest()[:16]
        return names, RUNTIME_CACHE / key


def cpu_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def coverage_folder(nodeid):
    """Folder of the .dat files of one pytest item."""
    return COVERAGE_DIR / re.sub(r"[^A-Za-z0-9_.-]+", "_", nodeid).strip("_")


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
    runner = Runner()
    build_dir = BUILD / name
    build_dir.mkdir(parents=True, exist_ok=True)

    # Parallel pytest workers share one build per name: the first compiles,
    # the others wait on the lock and find it up to date
    with open(build_dir / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        start = time.monotonic()
        cpu_start = cpu_seconds()
        runner.build(
            sources=[str(source) for source in sources],
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            parameters=parameters or {},
            defines=defines or {},
            build_args=BUILD_ARGS + (["--coverage-line"] if COVERAGE else []) + list(build_args or []),
            timescale=("1ns", "1ps"),
        )
        # Wall and CPU seconds per build, for the CI time budget
        with open(BUILD / "build_seconds.txt", "a") as log:
            log.write(f"{name} {time.monotonic() - start:.1f} {cpu_seconds() - cpu_start:.1f}\n")
        fcntl.flock(lock, fcntl.LOCK_UN)

    search = [str(module_dir), str(REPO / "dv"), str(REPO), os.environ.get("PYTHONPATH", "")]
    env = {"PYTHONPATH": os.pathsep.join(search)}
    env.update(extra_env or {})
    test_dir = build_dir / ("run_" + (testcase if isinstance(testcase, str) else test_module))

    # The .expected file stays if the simulator dies before it writes its
    # data, so make coverage reports the run instead of leaving it out.
    item = os.environ.get("PYTEST_CURRENT_TEST")
    data = None
    if COVERAGE and item:
        folder = coverage_folder(item.rsplit(" ", 1)[0])
        folder.mkdir(parents=True, exist_ok=True)
        data = folder / f"{name}.{test_dir.name}.dat"
        data.with_suffix(".expected").touch()
        for stale in ("coverage.dat", "coverage.yml"):
            (test_dir / stale).unlink(missing_ok=True)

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
    # Top-level runs write the functional coverage of tb.vt_cover as well
    if data is not None:
        os.replace(test_dir / "coverage.dat", data)
        if (test_dir / "coverage.yml").exists():
            os.replace(test_dir / "coverage.yml", data.with_suffix(".yml"))
    total, failed = get_results(results)
    assert total > 0, f"{test_module}: no test ran"
    assert failed == 0, f"{test_module}: {failed} of {total} tests failed"
