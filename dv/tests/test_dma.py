"""Results DMA unit testbench (dv/tb/acg_dma_tb.sv): each cocotb module of dv/tests/dma runs
as its own pytest case on one build per configuration (fixed seed, random initial state,
assertions on). Each module is one pyuvm test that resets the DMA at its start."""

import pytest

from acg_runner import run_tb

DMA_TESTS = [
    "dma.dma_regs",
    "dma.dma_traffic",
    "dma.dma_errors",
    "dma.dma_full",
    "dma.dma_util",
    "dma.dma_quiesce",
    "dma.dma_quiesce_err",
]


@pytest.mark.parametrize("cfg", ["main", "small"])
@pytest.mark.parametrize("module", DMA_TESTS)
def test_dma(module, cfg):
    run_tb(module, "acg_dma_tb", ["rtl/dma/dma.f", "dv/sva/acg_axi_wr_chk.sv",
                                  "dv/tb/acg_dma_tb.sv"],
           module, cfg=cfg, seed=201)
