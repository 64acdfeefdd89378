"""Sample-buffer (acg_sbuf) unit tests: each configuration builds dv/tb/acg_sbuf_tb.sv once
and runs each cocotb test module of dv/tests/sbuf/ as its own pytest case on that one
build (fixed seed, random
initial state, assertions on)."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_runner import run_tb  # noqa: E402

SBUF_TESTS = [
    "sbuf.sbuf_random",
    "sbuf.sbuf_cancel",
    "sbuf.sbuf_lag",
    "sbuf.sbuf_disc",
    "sbuf.sbuf_cont",
    "sbuf.sbuf_rate",
    "sbuf.sbuf_regs",
    "sbuf.sbuf_b2b",
    "sbuf.sbuf_snap_basic",
    "sbuf.sbuf_snap_trig",
    "sbuf.sbuf_snap_stop",
    "sbuf.sbuf_snap_drop",
    "sbuf.sbuf_snap_random",
    "sbuf.sbuf_snap_reset",
    "sbuf.sbuf_snap_cont",
]


def sbuf_sources():
    return ["rtl/sbuf/sbuf.f", "rtl/dma/acg_dma_pkg.sv", "rtl/dma/acg_dma_stage.sv",
            "dv/tb/acg_sbuf_tb.sv"]


@pytest.mark.parametrize("cfg", ["main", "small"])
@pytest.mark.parametrize("module", SBUF_TESTS)
def test_sbuf(module, cfg):
    run_tb(module, "acg_sbuf_tb", sbuf_sources(), module, cfg=cfg, seed=12)

