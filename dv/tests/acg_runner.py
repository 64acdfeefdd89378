"""Build and run one cocotb testbench on Verilator for one shipped configuration.

Every pytest file under dv/tests calls run_tb(). A testbench is built once per configuration
and build settings (toplevel, sources, defines, parameters, build arguments) in its own folder
under build/sim/build; every test that uses the same settings runs that one model, in a run
folder of its own under build/sim/run, so tests select their case at run time and run in
parallel without rebuilding. Seeds are fixed by the caller; ACG_SEED (dv/acg_seed.py, make
test-seeds) replaces them with seeds drawn from it, and the run folder then names it.
Verilator starts every variable from a random value (+verilator+rand+reset+2) so that no test
passes on an initial value the silicon would not have.
Visibility: cocotb's runner marks every variable writable (--public-flat-rw), which puts most
of the design's combinational logic into the model's input-combinational evaluation (a whole-
block model then spends most of its time there). The models here are built without it, with
dv/tb/acg_tb_public.vlt instead: the testbench modules' signals writable, the design's nets
below them read-only (the environments probe them and never write them); the whole-block
testbench acg_tb_top reads only the modules its probes name (dv/tb/acg_tb_top_public.vlt).
"""

import fcntl
import hashlib
import os
import re
import resource
import shutil
import subprocess
import sys
from contextlib import contextmanager
from pathlib import Path

import pytest
from cocotb_tools.runner import Verilator, get_results

ROOT = Path(__file__).resolve().parents[2]
CONFIGS = {
    "main": "acg_pkg::ACG_CFG_MAIN",
    "small": "acg_pkg::ACG_CFG_SMALL",
    # Test-only configurations of the loop engine's unit test (dv/tests/test_trk.py, which
    # adds their package dv/tb/acg_tb_cfg_pkg.sv to its sources): a shipped configuration
    # with only the loop engine's datapath form changed. No other testbench uses them.
    "main_trkiter": "acg_tb_cfg_pkg::ACG_CFG_MAIN_TRK_ITER",
    "small_trkpipe": "acg_tb_cfg_pkg::ACG_CFG_SMALL_TRK_PIPE",
}

VISIBILITY = ROOT / "dv" / "tb" / "acg_tb_public.vlt"
# The whole-block testbench reads only the modules its probes name (the file's header), which
# leaves Verilator the rest of the design to optimize and much less C++ to compile.
VISIBILITY_TOP = {"acg_tb_top": ROOT / "dv" / "tb" / "acg_tb_top_public.vlt"}

# Coverage build (ACG_COVERAGE=1, make coverage): line (with the if/else and case arms as
# points of their own), toggle and user (cover property, covergroup) points; the options
# change the build key, so coverage models never share a folder with the normal ones. Each
# run writes its own data file, build/coverage/<run name>_<cfg>.dat, which the model writes
# when the simulation ends (a run that stops early leaves none: the report then fails).
COVERAGE = bool(os.environ.get("ACG_COVERAGE"))
COVERAGE_ARGS = ["--coverage-line", "--coverage-toggle", "--coverage-user"]
COVERAGE_DIR = ROOT / "build" / "coverage"


def _cover_binds(srcs):
    """Coverage builds: the cover-point files dv/sva/acg_cov_*.sv whose bind target (the
    module of their bind statement) is one of the sources' modules, each file named after it."""
    built = {Path(f).stem for f in srcs}
    out = []
    for f in sorted((ROOT / "dv" / "sva").glob("acg_cov_*.sv")):
        m = re.search(r"^bind\s+(\w+)\s", f.read_text(), re.M)
        if m and m.group(1) in built:
            out.append(str(f))
    return out


# Verilator's runtime objects (verilated.o, verilated_vpi.o, ...: about 40 CPU seconds of
# compilation) are the same for every model built with the same compiler settings. The first
# build with a set of settings stores them under RUNTIME_DIR/<key>, keyed by the Verilator
# version and the generated makefiles' compiler settings; a later build copies them (with
# their dependency files) into its folder after verilation and before make: the copies are
# newer than the makefiles that verilation has just written (the objects' prerequisites
# besides Verilator's own sources), so make finds them up to date. The key holds those
# makefiles' compiler settings. A build that finds no stored copy compiles its own.
RUNTIME_DIR = ROOT / "build" / "sim" / "runtime"

# C++ optimization, given to make as Verilator's makefile variables: the model's fast code
# (evaluation, run every cycle) and Verilator's runtime objects at -O1; its slow code
# (constructor, initial blocks and the settle pass, run once) unoptimized, which is
# Verilator's own default for it and saves a large part of a whole-block model's compile.
# A -O option in -CFLAGS would come after these on the compiler's command line and apply to
# every file.
OPT_MAKE_VARS = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]


def _runtime_key(build_dir):
    """The key of a verilated build folder's runtime objects and their names, or None."""
    mk = build_dir / "Vtop.mk"
    classes = build_dir / "Vtop_classes.mk"
    if not mk.exists() or not classes.exists():
        return None, []
    cflags = re.search(r"^VM_USER_CFLAGS = \\\n((?:  .*\n)*)", mk.read_text(), re.M)
    text = classes.read_text()
    switches = re.findall(r"^VM_[A-Z_]+ = \S+$", text, re.M)
    names = []
    for block in re.findall(r"^VM_GLOBAL_(?:FAST|SLOW) \+= \\\n((?:  .*\n)*)", text, re.M):
        names += [n.strip(" \\") for n in block.splitlines() if n.strip(" \\")]
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True,
                             check=True).stdout
    blob = repr((cflags.group(1) if cflags else "", switches, names, version,
                 os.environ.get("CXX", "c++"), OPT_MAKE_VARS))
    return hashlib.sha1(blob.encode()).hexdigest()[:12], names


def _runtime(action, build_dir):
    """'restore': copy the stored runtime objects into build_dir where it has none;
    'store': store build_dir's runtime objects where none are stored yet."""
    key, names = _runtime_key(build_dir)
    if key is None:
        return
    store = RUNTIME_DIR / key
    store.mkdir(parents=True, exist_ok=True)
    for name in names:
        files = [f"{name}.d", f"{name}.o"]  # the object last: it marks a complete copy
        if action == "restore":
            if (build_dir / f"{name}.o").exists() or not (store / f"{name}.o").exists():
                continue
            for f in files:
                shutil.copyfile(store / f, build_dir / f)
        elif not (store / f"{name}.o").exists() and (build_dir / f"{name}.o").exists():
            for f in files:
                tmp = store / f"{f}.{os.getpid()}.tmp"
                shutil.copy2(build_dir / f, tmp)
                os.replace(tmp, store / f)


class _Verilator(Verilator):
    """cocotb's Verilator runner with the visibility of VISIBILITY in place of
    --public-flat-rw, and the runtime objects shared between builds (RUNTIME_DIR)."""

    def _build_command(self):
        cmds = super()._build_command()
        cmds[0] = [arg for arg in cmds[0] if arg != "--public-flat-rw"]
        cmds[1] = cmds[1] + OPT_MAKE_VARS
        helper = [sys.executable, str(Path(__file__).resolve())]
        return [cmds[0], helper + ["restore", str(self.build_dir)], *cmds[1:],
                helper + ["store", str(self.build_dir)]]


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


# The testbench wrappers' shared modules (dv/tb/acg_tb_*.sv: clock hold and reset arm, flat
# register and AXI4 ports, code RAM with one active client), each in a file named after it. A
# build gets those that its wrappers of dv/tb instantiate, and those that these instantiate,
# ahead of the first wrapper; a shared module without its file fails the build.
TB_DIR = ROOT / "dv" / "tb"
_TB_SHARED_INST = re.compile(r"^\s*(acg_tb_\w+)\s*(?:#\s*\(|\w+\s*\()", re.M)


def _tb_shared(srcs):
    """srcs with the shared testbench modules that its wrappers of dv/tb instantiate."""
    wrappers = [f for f in srcs if Path(f).parent == TB_DIR]
    shared = []
    todo = list(wrappers)
    while todo:
        for name in _TB_SHARED_INST.findall(Path(todo.pop()).read_text()):
            path = str(TB_DIR / f"{name}.sv")
            if path in shared or path in srcs:
                continue
            if not Path(path).is_file():
                raise FileNotFoundError(f"shared testbench module {name}: no file {path}")
            shared.append(path)
            todo.append(path)
    if not shared:
        return list(srcs)
    first = srcs.index(wrappers[0])
    return srcs[:first] + sorted(shared) + srcs[first:]


def sources(*lists):
    """Concatenate file lists and plain files, each file once, in order. The common cells
    (rtl/common/common.f) always come first: unit file lists do not nest them. The shared
    testbench modules that the wrappers need come before the first wrapper (_tb_shared)."""
    out = []
    for item in ("rtl/common/common.f",) + tuple(lists):
        new = read_filelist(item) if str(item).endswith(".f") else [str(ROOT / item)]
        out += [f for f in new if f not in out]
    return _tb_shared(out)


# CPU seconds (user and system) of the current case's build and simulation processes, from
# the worker's rusage of its finished children: [("build" | "run", seconds)]. conftest.py
# moves them into the case's report and lists the largest at the end of the run.
CPU_LOG = []


def _child_cpu():
    r = resource.getrusage(resource.RUSAGE_CHILDREN)
    return r.ru_utime + r.ru_stime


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
    from acg_seed import run_seed, seed as seed_of  # dv/ is on the path (conftest.py)

    seed = seed_of(seed)
    if run_seed() is not None:
        name = f"{name}_seed{run_seed()}"
    defs = {"ACG_CFG": CONFIGS[cfg]}
    defs.update(defines or {})
    params = dict(parameters or {})
    srcs_all = sources(*srcs)
    if COVERAGE:
        srcs_all += _cover_binds(srcs_all)
    build_args = list(build_args or []) + [str(VISIBILITY_TOP.get(toplevel, VISIBILITY))] + \
        (COVERAGE_ARGS if COVERAGE else [])
    key = _build_key(toplevel, srcs_all, defs, params, build_args)
    build_dir = ROOT / "build" / "sim" / "build" / f"{toplevel}_{cfg}_{key}"
    run_dir = ROOT / "build" / "sim" / "run" / re.sub(r"[^A-Za-z0-9_.-]", "_", f"{name}_{cfg}")
    run_dir.mkdir(parents=True, exist_ok=True)
    runner = _Verilator()
    # make test-seeds builds every model in its build-only pass; each seed's run then uses the
    # model as built instead of verilating it again for every case.
    reuse = run_seed() is not None and not BUILD_ONLY and (build_dir / toplevel).exists()
    build = runner.build
    stamp = _stamp(key, srcs_all, build_args)
    # The lock covers the build only: concurrent runs of the same model share the binary.
    cpu0 = _child_cpu()
    with _build_lock(build_dir, wait=not BUILD_ONLY) as locked:
        if not locked:
            pytest.skip("build-only pass: another worker builds this model")
        try:
            if not reuse and not _up_to_date(build_dir, toplevel, stamp):
                _build(build, srcs_all, toplevel, defs, params, build_args, build_dir)
                (build_dir / STAMP).write_text(stamp)
        finally:
            CPU_LOG.append(("build", _child_cpu() - cpu0))
    if BUILD_ONLY:
        pytest.skip("build-only pass: model built")
    cpu0 = _child_cpu()
    try:
        _test(runner, name, cfg, seed, test_module, toplevel, testcase, plusargs, extra_env,
              build_dir, run_dir)
    finally:
        CPU_LOG.append(("run", _child_cpu() - cpu0))


# A model whose build inputs have not changed since its last build is not built again: the
# build folder's stamp holds a hash of the build key, of every source, include folder file and
# build-argument file with its modification time and size, of the Verilator executable's and
# of WAVES. Verilator would find such a model up to date too, but only after reading every
# source (about 1.5 CPU seconds a case, twice per case in make test).
STAMP = ".acg_stamp"
INCLUDE_DIRS = [ROOT / "rtl" / "common", ROOT / "dv" / "sva"]


def _stamp(key, srcs_all, build_args):
    files = [Path(f) for f in srcs_all]
    files += [f for d in INCLUDE_DIRS for f in sorted(d.iterdir()) if f.is_file()]
    files += [Path(a) for a in build_args if Path(a).is_file()]
    verilator = shutil.which("verilator")
    if verilator:
        files.append(Path(verilator).resolve())
    info = []
    for f in files:
        st = f.stat()
        info.append((str(f), st.st_mtime_ns, st.st_size))
    text = repr((key, info, os.environ.get("WAVES", ""), OPT_MAKE_VARS, COVERAGE))
    return hashlib.sha1(text.encode()).hexdigest()


def _up_to_date(build_dir, toplevel, stamp):
    f = build_dir / STAMP
    return (build_dir / toplevel).exists() and f.exists() and f.read_text() == stamp


def _build(build, srcs_all, toplevel, defs, params, build_args, build_dir):
    build(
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
        ] + build_args,
        build_dir=str(build_dir),
        timescale=("1ps", "1ps"),
        waves=bool(os.environ.get("WAVES")),
    )


def _test(runner, name, cfg, seed, test_module, toplevel, testcase, plusargs, extra_env,
          build_dir, run_dir):
    # cocotb's runner hands the simulator the parent's sys.path as PYTHONPATH; conftest.py
    # puts dv/ and dv/tests on it.
    env = {"ACG_CFG": cfg}
    env.update(extra_env or {})
    cov_args = []
    if COVERAGE:
        COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
        cov_dat = COVERAGE_DIR / f"{run_dir.name}.dat"
        cov_dat.unlink(missing_ok=True)
        # The marker names the data file the run must leave (the report fails without it).
        (COVERAGE_DIR / f"{run_dir.name}.run").write_text(f"{test_module}\n")
        cov_args = [f"+verilator+coverage+file+{cov_dat}"]
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
        + list(plusargs or []) + cov_args,
        extra_env=env,
        build_dir=str(build_dir),
        test_dir=str(run_dir),
        results_xml=str(run_dir / f"results_{test_module.replace('.', '_')[:80]}.xml"),
    )
    num_tests, num_failed = get_results(results)
    assert num_tests > 0, f"{name}/{cfg}: no cocotb test ran"
    assert num_failed == 0, f"{name}/{cfg}: {num_failed} of {num_tests} cocotb tests failed"


if __name__ == "__main__":
    # Called by the build commands of _Verilator: acg_runner.py restore|store <build folder>
    _runtime(sys.argv[1], Path(sys.argv[2]))
