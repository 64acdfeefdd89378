"""Build and run one cocotb testbench on Verilator for one shipped configuration.

Every pytest file under dv/tests calls run_tb(). A testbench is built once per configuration
and build settings (toplevel, sources, defines, parameters, build arguments) in its own folder
under build/sim/build; every test that uses the same settings runs that one model, in a run
folder of its own under build/sim/run, so tests select their case at run time and run in
parallel without rebuilding. Seeds are fixed by the caller.
Verilator starts every variable from a random value (+verilator+rand+reset+2) so that no test
passes on an initial value the silicon would not have.
Visibility: cocotb's runner marks every variable writable (--public-flat-rw), which puts most
of the design's combinational logic into the model's input-combinational evaluation (a whole-
block model then spends most of its time there). The models here are built without it, with
dv/tb/acg_tb_public.vlt instead: the testbench modules' signals writable, the design's nets
below them read-only (the environments probe them and never write them).
"""

import fcntl
import hashlib
import os
import re
from contextlib import contextmanager
from pathlib import Path

import pytest
from cocotb_tools.runner import Verilator, get_results

ROOT = Path(__file__).resolve().parents[2]
CONFIGS = {
    "main": "acg_pkg::ACG_CFG_MAIN",
    "small": "acg_pkg::ACG_CFG_SMALL",
}

VISIBILITY = ROOT / "dv" / "tb" / "acg_tb_public.vlt"


class _Verilator(Verilator):
    """cocotb's Verilator runner with the visibility of VISIBILITY in place of
    --public-flat-rw."""

    def _build_command(self):
        cmds = super()._build_command()
        cmds[0] = [arg for arg in cmds[0] if arg != "--public-flat-rw"]
        return cmds


def read_filelist(path):
    """Return the source files of a .f file list (paths relative to the repository root).

    Lines may be comments (// or #), blank, nested '-f file.f', or '+incdir+dir' (ignored here,
    include folders come from INCLUDES below)."""
    files = []
    for raw in Path(ROOT / path).read_text().splitlines():
        line = raw.split("//")[0].split("#")[0].strip()
        if not line or line.startswith("+incdir+"):
            continue
        if line.startswith("-f"):
            files += read_filelist(line[2:].strip())
            continue
        files.append(str(ROOT / line))
    return files


def sources(*lists):
    """Concatenate file lists and plain files, each file once, in order. The common cells
    (rtl/common/common.f) always come first: unit file lists do not nest them."""
    out = []
    for item in ("rtl/common/common.f",) + tuple(lists):
        new = read_filelist(item) if str(item).endswith(".f") else [str(ROOT / item)]
        out += [f for f in new if f not in out]
    return out


# Build-only pass (ACG_BUILD_ONLY=1, the first pass of `make test`): each case builds its
# model and is skipped; a case whose model another worker is building skips at once, so the
# workers build the distinct models side by side.
BUILD_ONLY = bool(os.environ.get("ACG_BUILD_ONLY"))


@contextmanager
def _build_lock(build_dir, wait=True):
    """Hold an exclusive lock on a build folder, so that two runs that share it (parallel
    pytest workers, or a second make test) take turns instead of corrupting the build.
    Yields False without the lock when wait is False and another process holds it."""
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir / ".lock", "w") as fh:
        try:
            fcntl.flock(fh, fcntl.LOCK_EX | (0 if wait else fcntl.LOCK_NB))
        except BlockingIOError:
            yield False
            return
        try:
            yield True
        finally:
            fcntl.flock(fh, fcntl.LOCK_UN)


def _build_key(toplevel, srcs, defines, parameters, build_args):
    """Name of the build folder for one set of build settings: the toplevel and configuration
    in clear, and a short hash of everything else that changes the model."""
    text = repr((toplevel, srcs, sorted(defines.items()), sorted(parameters.items()),
                 list(build_args)))
    return hashlib.sha1(text.encode()).hexdigest()[:10]


def run_tb(name, toplevel, srcs, test_module, cfg="main", seed=1, defines=None,
           parameters=None, plusargs=None, extra_env=None, build_args=None, testcase=None):
    """Build the testbench (if no build with the same settings is up to date) and run one set
    of cocotb test modules on it; fail unless at least one test ran and none failed. `name`
    names the run folder and must be unique among the tests that can run at the same time."""
    defs = {"ACG_CFG": CONFIGS[cfg]}
    defs.update(defines or {})
    params = dict(parameters or {})
    srcs_all = sources(*srcs)
    build_args = list(build_args or []) + [str(VISIBILITY)]
    key = _build_key(toplevel, srcs_all, defs, params, build_args)
    build_dir = ROOT / "build" / "sim" / "build" / f"{toplevel}_{cfg}_{key}"
    run_dir = ROOT / "build" / "sim" / "run" / re.sub(r"[^A-Za-z0-9_.-]", "_", f"{name}_{cfg}")
    run_dir.mkdir(parents=True, exist_ok=True)
    runner = _Verilator()
    # The lock covers the build only: concurrent runs of the same model share the binary.
    with _build_lock(build_dir, wait=not BUILD_ONLY) as locked:
        if not locked:
            pytest.skip("build-only pass: another worker builds this model")
        runner.build(
            sources=srcs_all,
            hdl_toplevel=toplevel,
            includes=[str(ROOT / "rtl" / "common"), str(ROOT / "dv" / "sva")],
            defines=defs,
            parameters=params,
            build_args=[
                "--assert",
                "--x-assign", "unique",
                "--x-initial", "unique",
                "-Wno-UNOPTFLAT",
                "--build-jobs", "2",
                "-CFLAGS", "-O1",
            ] + build_args,
            build_dir=str(build_dir),
            timescale=("1ps", "1ps"),
            waves=bool(os.environ.get("WAVES")),
        )
    if BUILD_ONLY:
        pytest.skip("build-only pass: model built")
    # cocotb's runner hands the simulator the parent's sys.path as PYTHONPATH; conftest.py
    # puts dv/ and dv/tests on it.
    env = {"ACG_CFG": cfg}
    env.update(extra_env or {})
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
        + list(plusargs or []),
        extra_env=env,
        build_dir=str(build_dir),
        test_dir=str(run_dir),
        results_xml=str(run_dir / f"results_{test_module.replace('.', '_')[:80]}.xml"),
    )
    num_tests, num_failed = get_results(results)
    assert num_tests > 0, f"{name}/{cfg}: no cocotb test ran"
    assert num_failed == 0, f"{name}/{cfg}: {num_failed} of {num_tests} cocotb tests failed"
