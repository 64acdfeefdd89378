"""Top level, tracking capacity with 1 ms epochs (make perf, not make test): main
configuration 64 channels on band 0 (RF port 0 decimated by 4, 20.46 Msps, GPS L5, 10230-chip
epochs of 20,460 samples) and 64 on band 1 (RF port 1 decimated by 20, 4.092 Msps, GPS L1
C/A, 1023-chip epochs of 4,092 samples, data bits every four epochs); smallest configuration
its 8 channels on the C/A band. Every channel has its own start sample and carrier and code
errors; the stream gives every channel at least four epochs, and every channel must have at
least three records in ring 0 (no record may be missing: EPOCH_CNT 0, 1, 2, ... in ring
order).

Checks: those of top_load_case.py (every record bit-exact against dv/acg_model/top.py and
without the model, scheduler OVERRUNS 0, no error interrupt, ring-0 DROP 0, lane busy at most
50% over the steady-state window by BUSY/CYCLE and by the hierarchy, epoch close to NCO
write-back at most 1,500 cycles, ring-0 write-data utilization at least 80%), plus at least
three records per channel. Printed on the line TOP_PERF_MEAS.

The channels' model epochs (tens of seconds of Python per 1 ms L5 channel) come from the
pickle file named by the environment variable ACG_PERF_MODEL, which test_perf.py writes
before the simulation with the same build() arguments; without it the test computes them
itself.

ACG_PERF_N_EPOCHS (set by make perf-quick through dv/tests/perf_top_load_quick.py) shortens
the stream to that many epochs per channel; the checks, three records per channel among them,
stay the same.
"""

import os
import pickle

import pyuvm

from acg_env import top_load_stim as ls
from top_load.top_load_case import TopLoadCase

MIN_RECORDS = 3
# make perf-quick: fewer epochs of stream (the same configuration's channels and checks).
_QUICK_EPOCHS = int(os.environ.get("ACG_PERF_N_EPOCHS", "0"))


@pyuvm.test()
class TopLoadPerf(TopLoadCase):
    SEED = ls.PERF_SEED
    WATCHDOG_CYCLES = 1_500_000  # sample-clock cycles, about 18 ms of simulated time
    CHAN_PER_BAND = ls.PERF_CHAN_PER_BAND
    N_EPOCHS = ({c: _QUICK_EPOCHS for c in ls.PERF_N_EPOCHS} if _QUICK_EPOCHS
                else ls.PERF_N_EPOCHS)
    L5_CHIPS = ls.PERF_L5_CHIPS
    CA_CHIPS = ls.PERF_CA_CHIPS
    LAG = 1
    TAG = "TOP_PERF_MEAS"
    PROGRESS_US = 100

    def models(self, bands, plist):
        path = os.environ.get("ACG_PERF_MODEL")
        if not path:
            return super().models(bands, plist)
        with open(path, "rb") as fh:
            d = pickle.load(fh)
        want = (self.cfg_name, self.CHAN_PER_BAND[self.cfg_name], self.N_EPOCHS[self.cfg_name],
                self.SEED, sorted(dict(l5_chips=self.L5_CHIPS, ca_chips=self.CA_CHIPS).items()))
        if tuple(d["args"]) != want:
            raise AssertionError(f"model file {path} is for {d['args']}, not {want}")
        chans = sorted(ch.chan for bd in bands for ch in bd.chans)
        if sorted(d["exp"]) != chans:
            raise AssertionError(f"model file {path}: channels differ from the run's")
        return d["exp"]

    def extra_checks(self, exp, got, nxt):
        few = [c for c in exp if nxt[c] < MIN_RECORDS]
        if few:
            self.error(f"{len(few)} channels with fewer than {MIN_RECORDS} records, e.g. "
                       f"channel {few[0]}: {nxt[few[0]]}")
        return (f"; 1 ms epochs ({self.L5_CHIPS} L5 / {self.CA_CHIPS} C/A chips), records per "
                f"channel {min(nxt.values())} to {max(nxt.values())}")
