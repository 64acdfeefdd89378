"""Top-level register tests through AXI4-Lite (dv/tb/acg_tb_top.sv around acg_top): each
cocotb module of dv/tests/regs runs as its own pytest case on one build per configuration
(fixed seed, random initial state, assertions and the protocol checkers of dv/sva on). Each
module is one pyuvm test that resets the block at its start."""

import pytest

from acg_runner import run_tb

REGS_TESTS = [
    "regs.regs_reset",
    "regs.regs_rw",
    "regs.regs_irq",
    "regs.regs_err",
    "regs.regs_order",
    "regs.regs_qch",
    "regs.regs_cg",
    "regs.regs_qch_job",
    "regs.regs_header",
]

SVA = ["dv/sva/acg_axil_chk.sv", "dv/sva/acg_axi_wr_chk.sv", "dv/sva/acg_rf_chk.sv",
       "dv/sva/acg_qch_chk.sv"]


@pytest.mark.parametrize("cfg", ["main", "small"])
@pytest.mark.parametrize("module", REGS_TESTS)
def test_regs(module, cfg):
    run_tb(module, "acg_tb_top", ["rtl/top/acg_top.f"] + SVA + ["dv/tb/acg_tb_top.sv"],
           module, cfg=cfg, seed=401)
