"""The shortened 1 ms-epoch tracking-capacity run of make perf-quick: the module of
dv/tests/perf_top_load.py (dv/tests/top_load/top_load_perf.py) on the smallest configuration
(its 8 channels at 4.092 Msps, 1 ms epochs) with ls.PERF_QUICK_N_EPOCHS epochs of stream per
channel instead of four; the checks are the same (records bit-exact, at least three records
per channel, no overrun, lane busy at most 50%, close to write-back, ring-0 utilization).
make test does not collect it (the file name does not start with test_)."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_env import top_load_stim as ls  # noqa: E402
from acg_model.cfg import CONFIGS  # noqa: E402
from acg_runner import ROOT, run_tb  # noqa: E402
from perf_top_load import SOURCES  # noqa: E402

CFG = "small"


def test_perf_quick():
    path = ROOT / "build" / "sim" / "perf" / f"model_quick_{CFG}.pkl"
    path.parent.mkdir(parents=True, exist_ok=True)
    n_epochs = ls.PERF_QUICK_N_EPOCHS
    ls.precompute_models(path, CFG, CONFIGS[CFG], ls.PERF_CHAN_PER_BAND[CFG], n_epochs,
                         ls.PERF_SEED, workers=2, l5_chips=ls.PERF_L5_CHIPS,
                         ca_chips=ls.PERF_CA_CHIPS)
    run_tb("top_load_perf_quick", "acg_tb_top", SOURCES, "top_load.top_load_perf", cfg=CFG,
           seed=71, extra_env={"ACG_PERF_MODEL": str(path), "ACG_PERF_N_EPOCHS": str(n_epochs)})
