"""Top-level sample-path test: acg_top through dv/tb/acg_tb_top.sv with its protocol checkers,
one RF port driven with a multi-satellite signal, registers over AXI4-Lite (cocotbext-axi),
words checked at the sample buffer's write port (fixed seed, random initial state, assertions
on)."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_runner import run_tb  # noqa: E402

TOP_SMP_TESTS = [
    "top_smp.top_smp_stream",
    "top_smp.top_smp_axil_reset",
]

SOURCES = ["rtl/top/acg_top.f", "dv/sva/acg_axil_chk.sv", "dv/sva/acg_axi_wr_chk.sv",
           "dv/sva/acg_rf_chk.sv", "dv/sva/acg_qch_chk.sv", "dv/tb/acg_tb_top.sv"]


@pytest.mark.parametrize("cfg", ["main", "small"])
@pytest.mark.parametrize("module", TOP_SMP_TESTS)
def test_top_smp(module, cfg):
    run_tb(module, "acg_tb_top", SOURCES, module, cfg=cfg, seed=21)
