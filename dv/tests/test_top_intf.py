"""Top-level interference tests: acg_top through dv/tb/acg_tb_top.sv with its protocol
checkers, RF ports driven with model signals carrying CW tones, registers over AXI4-Lite and
the epoch ring in a cocotbext-axi memory; every epoch record is checked bit-exactly against
dv/acg_model/top.py (fixed seeds, random initial state, assertions on, cycle watchdog). Each
module prints its measurements on lines starting with TOP_INTF. A module fails when the
tracking path is not in acg_top (a check that cannot run fails)."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_runner import run_tb  # noqa: E402

SOURCES = ["rtl/top/acg_top.f", "dv/sva/acg_axil_chk.sv", "dv/sva/acg_axi_wr_chk.sv",
           "dv/sva/acg_rf_chk.sv", "dv/sva/acg_qch_chk.sv", "dv/tb/acg_tb_top.sv"]

# (module, configurations): make test runs the smallest configuration; the main
# configuration's case is in make test-long (conftest.py, _LONG_CASES).
MODULES = [
    ("top_intf.top_intf_cn0", ["main", "small"]),
    ("top_intf.top_intf_dump", ["main", "small"]),
]
# Cases that fail on the present design, each listed in doc/known_issues.rst with its reason;
# they run in every suite that collects them and are reported as expected failures.
KNOWN_FAILING = {
    ("top_intf.top_intf_cn0", "small"): "the CW tone captures the port's 2-bit quantizer "
                                        "before the notch: C/N0 with the notch more than 3 dB "
                                        "below the clean run (known issues)",
}
CASES = [pytest.param(m, c, id=f"{m.split('.')[-1]}-{c}",
                      marks=[pytest.mark.xfail(reason=KNOWN_FAILING[(m, c)], strict=False)]
                      if (m, c) in KNOWN_FAILING else [])
         for m, cfgs in MODULES for c in cfgs]


@pytest.mark.parametrize("module,cfg", CASES)
def test_top_intf(module, cfg):
    run_tb(module, "acg_tb_top", SOURCES, module, cfg=cfg, seed=71)
