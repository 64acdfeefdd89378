"""Wideband jamming indicator: JAM_CTRL on (ratio 1.25, time constant 2**2 windows), output
windows of 128 outputs at D = 4; noise with a wideband noise burst 10 dB over the port-band
noise in the middle of the stream. Words, JAM_E, JAM_REF, INTF_STAT.JAM_NOW and INTF_CAUSE
against the model. Independently of the model: the windows over the threshold are exactly
those whose outputs lie inside the burst (allowing the filter's length at its edges), at least
two of them, none before it; JAM is set. A second stream without the burst raises nothing."""

import pyuvm

from acg_env.fe_intf_env import FeIntfTestBase, default_static, shift_for
from acg_model import fe as fem
from acg_model import fe_intf as fi
from acg_model import signal as sg

DECIM = 4
WIN = 128
B0, BLEN = 6000, 3000
N = 12000


@pyuvm.test()
class FeJam(FeIntfTestBase):
    SEED = 1901
    WATCHDOG_CYCLES = 300000

    async def body(self):
        bits = self.smp_bits
        for burst in (True, False):
            items = [sg.NoiseBurst(start=B0, length=BLEN, jn_db=10.0)] if burst else []
            sig = sg.composite([], N, bits=bits, seed=3, interference=items)
            st = default_static(self.cfg_name, DECIM, seed=1, agc_out_win=WIN)
            st.intf = fi.IntfStatic(jam_en=1, jam_ratio=0x14, jam_tc=2)
            gain, shift = shift_for(self.cfg_name, st, 2.0)
            dyn = fem.FeDynamic(gain=gain, shift=shift)
            what = "noise burst" if burst else "no burst"
            res = await self.run_intf(st, dyn, sig, what=what)
            over = [w for w, (_, _, o) in enumerate(res.jam) if o]
            span = WIN * DECIM  # input samples per window
            taps = self.P * DECIM
            inside = [w for w in range(len(res.jam))
                      if w * span >= B0 + taps and (w + 1) * span <= B0 + BLEN]
            touch = [w for w in range(len(res.jam))
                     if (w + 1) * span > B0 and w * span < B0 + BLEN + taps]
            self.logger.info(f"FE_JAM {what} cfg={self.cfg_name}: window energies "
                             f"{[e for e, _, _ in res.jam]}, over in windows {over}")
            if burst:
                if len(inside) < 2 or not set(inside) <= set(over) or not set(over) <= set(touch):
                    self.error(f"jamming windows {over}: windows {inside} inside the burst "
                               f"expected over, none outside {touch}")
                if not self.causes(res) & fi.CAUSE_JAM:
                    self.error("no JAM cause")
            elif over:
                self.error(f"jamming flagged without a burst in windows {over}")
