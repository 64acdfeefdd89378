"""Tracking-loop engine (acg_trk) unit tests: each configuration builds dv/tb/acg_trk_tb.sv once
and runs each cocotb test module of dv/tests/trk/ as its own pytest case on that one
build (fixed seeds, random initial state, assertions on). The burst module prints the
epoch-close-to-write-back latency and the initiation interval (line TRK_BURST); the pull-in
module prints the closed-loop figures (line TRK_PULLIN); the close-all module prints each
form's worst close to write-back and cycles per update beside the bound (line TRK_CLOSE_ALL).

Configurations: the two shipped ones (main, small), each building the datapath form its
acg_cfg_t.dp_iter selects, and two test-only ones (dv/tb/acg_tb_cfg_pkg.sv) that build the
other form at the same size: main_trkiter (the main configuration with the iterative form)
and small_trkpipe (the smallest with the pipelined form). The model reads each as the shipped
configuration of its size, so each form is checked bit-exact at the loads of both."""

import re
import subprocess
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_model import cfg as acg_cfg  # noqa: E402
from acg_runner import ROOT, run_tb  # noqa: E402

TRK_TESTS = [
    "trk.trk_regs",
    "trk.trk_commit",
    "trk.trk_random",
    "trk.trk_burst",
    "trk.trk_aid_ovr",
    "trk.trk_pullin",
    "trk.trk_close_all",
    "trk.trk_hazard",
    "trk.trk_reset",
    "trk.trk_corner",
    "trk.trk_rb_race",
    "trk.trk_first_bank",
    "trk.trk_overrun_tag",
]
TRK_CFGS = ["main", "small", "main_trkiter", "small_trkpipe"]


def trk_sources(cfg="main"):
    srcs = ["rtl/lane/acg_lane_pkg.sv", "rtl/trk/trk.f"]
    if cfg in acg_cfg.TEST_ONLY:
        srcs.append("dv/tb/acg_tb_cfg_pkg.sv")
    return srcs + ["dv/tb/acg_trk_tb.sv"]


@pytest.mark.parametrize("cfg", TRK_CFGS)
@pytest.mark.parametrize("module", TRK_TESTS)
def test_trk(module, cfg):
    run_tb(module, "acg_trk_tb", trk_sources(cfg), module, cfg=cfg, seed=91)


def _pkg_dp_iter(text, name):
    """The dp_iter field of configuration 'name' in acg_pkg.sv: a constant expression of
    numbers (plain or sized literals), the DPI_* bit names and the operators | & << ~ ( )."""
    m = re.search(rf"localparam\s+acg_cfg_t\s+{name}\s*=\s*'\{{(.*?)\}};", text, re.S)
    if m is None:
        raise AssertionError(f"acg_pkg.sv: {name} not found")
    f = re.search(r"dp_iter\s*:\s*([^,}]+)", m.group(1))
    if f is None:
        raise AssertionError(f"acg_pkg.sv: {name} has no dp_iter field")
    expr = f.group(1).split("//")[0].strip()
    bits = {"DPI_TRK": acg_cfg.DPI_TRK, "DPI_LOCK": acg_cfg.DPI_LOCK, "DPI_CHAN": acg_cfg.DPI_CHAN}
    py = re.sub(r"\b(?:\d+)?'([bdh])([0-9a-fA-F_]+)",
                lambda x: str(int(x.group(2).replace("_", ""),
                                  {"b": 2, "d": 10, "h": 16}[x.group(1)])), expr)
    py = re.sub(r"\b(DPI_[A-Z]+)\b", lambda x: str(bits[x.group(1)]), py)
    if not re.fullmatch(r"[0-9\s|&<~()]+", py):
        raise AssertionError(f"acg_pkg.sv: {name}.dp_iter = {expr}: not a constant of bits")
    return eval(py, {"__builtins__": {}})  # noqa: S307 (digits and bit operators only)


def test_trk_cfg_mirror():
    """The model's configuration table (dv/acg_model/cfg.py) has each shipped configuration's
    dp_iter as acg_pkg.sv defines it, so that the unit tests know which form they check."""
    text = (ROOT / "rtl" / "common" / "acg_pkg.sv").read_text()
    for name, key in (("ACG_CFG_MAIN", "main"), ("ACG_CFG_SMALL", "small")):
        got = _pkg_dp_iter(text, name)
        assert got == acg_cfg.CONFIGS[key]["dp_iter"], \
            f"{name}.dp_iter = {got} in acg_pkg.sv, {acg_cfg.CONFIGS[key]['dp_iter']} in cfg.py"


def _elaborate(cfg_const):
    """Verilator elaboration (lint only, lint and style warnings off, an elaboration $error
    fatal) of the loop-engine testbench with a configuration of dv/tb/acg_tb_cfg_pkg.sv;
    returns (return code, output)."""
    from acg_runner import sources  # noqa: PLC0415
    srcs = sources(*trk_sources("main_trkiter"))
    cmd = ["verilator", "--lint-only", "-Wno-lint", "-Wno-style", f"-I{ROOT / 'rtl' / 'common'}",
           "--top-module", "acg_trk_tb", f"-DACG_CFG=acg_tb_cfg_pkg::{cfg_const}"] + srcs
    res = subprocess.run(cmd, capture_output=True, text=True, cwd=ROOT, check=False)
    return res.returncode, res.stdout + res.stderr


def test_trk_iter_main_refused():
    """The iterative form at the main configuration's 128 channels does not meet DP_ITER_BOUND
    (loop-engine chapter, Datapath forms: NCH x 96 + 155 <= 1,500), so its elaboration check
    must stop the build; at main_trkiter's 8 channels the same build elaborates."""
    rc, out = _elaborate("ACG_CFG_MAIN_TRK_ITER_128")
    assert rc != 0 and "DP_ITER_BOUND" in out, \
        f"128 channels, iterative form: elaboration not refused (rc {rc}):\n{out[-2000:]}"
    rc, out = _elaborate("ACG_CFG_MAIN_TRK_ITER")
    assert rc == 0, f"8 channels, iterative form: elaboration failed (rc {rc}):\n{out[-2000:]}"


def dev_run(cfg, modules):
    """Run a subset of the modules (development aid, not collected by pytest)."""
    run_tb("trk", "acg_trk_tb", trk_sources(cfg), ",".join(modules), cfg=cfg, seed=91)
