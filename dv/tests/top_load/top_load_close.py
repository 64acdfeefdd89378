"""Top level, every channel closing its epoch in the same window (design review case): all
channels of the configuration (main 128, smallest 8) on one GPS L1 C/A band (RF port 0
decimated by 20, 4.092 Msps, eight satellites with data bits, each channel with its own
carrier and code errors) started at the same band sample with 33-chip epochs (132 samples),
so every channel's epoch boundary is the same sample and all of them close together through
the real scheduler, lanes, loop engine and DMA, about eight epochs each.

Checks: those of top_load_case.py (records bit-exact against dv/acg_model/top.py and
without the model, no overrun, lane busy, ring-0 utilization, loop engine LAT_MAX), and per
channel through the hierarchy: every epoch close accepted by the loop engine is followed by
that channel's NCO write-back within 1,500 core cycles (requirement), every channel having
closes and write-backs; the closes of each epoch index over all channels are measured as one
window (first to last close). Printed on the line TOP_LOAD_CLOSE: the worst close-to-write-
back time with its channel and epoch, and the widest and narrowest close window; the loop
engine's datapath form (acg_cfg_t.dp_iter) with its worst close to write-back beside the bound
DP_ITER_BOUND and its cycles per update (the gaps between consecutive write-backs while the
next message waits: minimum, mean and maximum).
"""

import pyuvm

from acg_env.top_load_env import CloseWbByChan
from acg_model import cfg as acg_cfg
from top_load.top_load_case import LAT_MAX, TopLoadCase


@pyuvm.test()
class TopLoadClose(TopLoadCase):
    SEED = 7105
    CHAN_PER_BAND = {"main": 128, "small": 8}
    N_EPOCHS = {"main": 8, "small": 10}
    ALIGNED_SIDX = 64
    SINGLE_BAND = True
    TAG = "TOP_LOAD_CLOSE"

    def build_bands(self):
        self.by_chan = CloseWbByChan(self.dut, [x for x in self.lanes if x is not None],
                                     self.trk_h)
        return super().build_bands()

    def extra_checks(self, exp, got, nxt):
        m = self.by_chan
        chans = sorted(exp)
        miss = [c for c in chans if not m.lat.get(c)]
        if miss:
            self.error(f"{len(miss)} channels without a close-to-write-back pair, e.g. "
                       f"{miss[:4]}")
            return ""
        worst = m.worst()
        over = sorted({c for c in chans for x in m.lat[c] if x > LAT_MAX})
        if over:
            self.error(f"{len(over)} channels with an epoch close to NCO write-back above "
                       f"{LAT_MAX} cycles (e.g. {over[:6]}); worst {worst[0]} cycles, channel "
                       f"{worst[1]} epoch {worst[2]}")
        short = [c for c in chans if len(m.lat[c]) < nxt[c]]
        if short:
            self.error(f"channels with fewer write-backs than records: {short[:6]}")
        win = m.windows(chans)
        if not win:
            self.error("no epoch index closed by every channel")
            return ""
        per_chan = sorted(max(m.lat[c]) for c in chans)
        gaps = m.update_gaps()
        if not gaps:
            self.error("no write-back with the next message waiting: cycles per update not "
                       "measured")
            return ""
        form = "iterative" if acg_cfg.trk_iterative(self.cfg) else "pipelined"
        return (f"; loop engine {form} form: worst epoch close to NCO write-back {worst[0]} "
                f"beside the bound DP_ITER_BOUND {acg_cfg.DP_ITER_BOUND}, cycles per update "
                f"(consecutive write-backs, the second message waiting) min {min(gaps)} mean "
                f"{sum(gaps) / len(gaps):.2f} max {max(gaps)} over {len(gaps)}"
                f"; {len(chans)} channels closing together, "
                f"close windows (first to last close of an epoch over all channels) "
                f"{min(win)} to {max(win)} core cycles over {len(win)} epochs; epoch close "
                f"to NCO write-back per channel worst {worst[0]} cycles (channel {worst[1]}, "
                f"epoch {worst[2]}), median of the channels' worst {per_chan[len(per_chan) // 2]},"
                f" bound {LAT_MAX}")
