"""Top-level load tracking tests: acg_top through dv/tb/acg_tb_top.sv with its protocol
checkers, fixed seed, random initial state, assertions on, cycle watchdog.

- top_load_full: the tracking-capacity channel mix (main: 64 channels at 20.46 Msps and 64 at
  4.092 Msps; smallest: its 8 channels) with short epochs, records checked bit-exactly against
  dv/acg_model/top.py, lane busy, epoch close to write-back and ring-0 utilization checked
  against the requirements' targets; line TOP_LOAD_MEAS.
- top_load_close: every channel (128 main, 8 smallest) on one band, started at the same
  sample, so all epochs close in the same window; the 1,500-cycle close-to-write-back bound
  checked per channel; line TOP_LOAD_CLOSE.
- top_load_init (smallest): the handover run of top_ho_multi with host UPDATE and START/STOP
  rounds of an idle channel while the handed-over channels track; every context load timed
  at the lane/channel handshake against the 26-cycle bound and every INIT against the
  channel chapter's INIT bound; line TOP_LOAD_INIT.

The 1 ms-epoch capacity run is in test_perf.py (make perf), not collected by make test."""

import pytest

from acg_runner import run_tb

SOURCES = ["rtl/top/acg_top.f", "dv/sva/acg_axil_chk.sv", "dv/sva/acg_axi_wr_chk.sv",
           "dv/sva/acg_rf_chk.sv", "dv/sva/acg_qch_chk.sv", "dv/tb/acg_tb_top.sv"]

# (run name, module, configurations)
MODULES = [
    ("top_load", "top_load.top_load_full", ["main", "small"]),
    ("top_load_close", "top_load.top_load_close", ["main", "small"]),
    ("top_load_init", "top_load.top_load_init", ["small"]),
]
CASES = [(n, m, c) for n, m, cfgs in MODULES for c in cfgs]


@pytest.mark.parametrize("name,module,cfg", CASES, ids=[f"{n}-{c}" for n, _, c in CASES])
def test_top_load(name, module, cfg):
    run_tb(name, "acg_tb_top", SOURCES, module, cfg=cfg, seed=71)
