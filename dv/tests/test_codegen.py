"""Code-generator (acg_codegen with acg_code_ram) unit tests: each configuration builds
dv/tb/acg_codegen_tb.sv once and runs each cocotb test module of dv/tests/codegen/ in one
simulation (fixed seed, random initial state, assertions on)."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_runner import run_tb  # noqa: E402

CODEGEN_TESTS = [
    "codegen.codegen_ca",
    "codegen.codegen_l5e5a",
    "codegen.codegen_short",
    "codegen.codegen_mem",
    "codegen.codegen_strobes",
    "codegen.codegen_start",
]


def codegen_sources():
    return ["rtl/lane/acg_lane_pkg.sv", "rtl/codegen/codegen.f", "dv/tb/acg_codegen_tb.sv"]


@pytest.mark.parametrize("cfg", ["main", "small"])
@pytest.mark.parametrize("module", CODEGEN_TESTS)
def test_codegen(module, cfg):
    run_tb(module, "acg_codegen_tb", codegen_sources(), module, cfg=cfg, seed=71)


def dev_run(cfg, modules):
    """Run a subset of the modules (development aid, not collected by pytest)."""
    run_tb("codegen", "acg_codegen_tb", codegen_sources(), ",".join(modules), cfg=cfg,
           seed=71)
