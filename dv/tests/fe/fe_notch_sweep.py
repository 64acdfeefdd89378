"""LMS tracking of a swept tone: a CW tone 10 dB over the noise of the port band, swept
linearly at 100 kHz per millisecond from 0.8 MHz for 0.4 ms; notch 0 forced at the start
frequency with TRACK (K 8, STEP 12: up to 200 kHz per millisecond). Words and interference
registers bit-exact against the model; the attenuation of the tone over windows of 1,024
samples, measured on the model's cascade output (which the words match) as the tone component
out over in, at least 20 dB in every window after the first two; the worst is printed, and
the final TH is within 5 kHz of the tone."""

import numpy as np
import pyuvm

from acg_env.fe_intf_env import FeIntfTestBase, default_static, levels, shift_for
from acg_model import fe as fem
from acg_model import fe_intf as fi
from acg_model import signal as sg

FS = sg.FS_PORT
F0 = 0.8e6
RATE = 1.0e8  # Hz per second: 100 kHz per ms
N = 32768
W = 1024


@pyuvm.test()
class FeNotchSweep(FeIntfTestBase):
    SEED = 1601
    WATCHDOG_CYCLES = 900000

    async def body(self):
        bits = self.smp_bits
        tone = sg.Tone(F0, 10.0, phase=0.3, sweep_hz_s=RATE)
        sig = sg.composite([], N, bits=bits, seed=5, interference=[tone])
        st = default_static(self.cfg_name, 20, seed=6)
        gain, shift = shift_for(self.cfg_name, st, 2.0)
        idyn = fi.IntfDynamic(k=8, step=12,
                              notches=[fi.NotchHost(fi.MODE_FORCE, 1, fi.freq_word(F0))])
        dyn = fem.FeDynamic(gain=gain, shift=shift, intf=idyn)
        res = await self.run_intf(st, dyn, sig, what="swept tone")
        # accepted sample m is generated sample m (the stream starts with the signal)
        x = levels(*self.accepted(res.edges[0])[1:], bits == 2)
        n = len(res.edges)
        att = []
        for lo in range(0, n - W + 1, W):
            t = np.arange(lo, lo + W) / FS
            ref = np.exp(1j * (0.3 + 2 * np.pi * (F0 * t + 0.5 * RATE * t * t)))
            z = (res.intf.zi[lo:lo + W] + 1j * res.intf.zq[lo:lo + W]) / 256.0
            g = abs(np.vdot(ref, z)) / max(abs(np.vdot(ref, x[lo:lo + W])), 1e-9)
            att.append(-20 * np.log10(max(g, 1e-9)))
        worst = min(att[2:])
        th = res.intf.blocks[-1][0][1]
        f_th = (th if th < 2 ** 31 else th - 2 ** 32) * FS / 2 ** 32
        f_end = F0 + RATE * n / FS
        self.logger.info(f"FE_NOTCH_SWEEP cfg={self.cfg_name}: 100 kHz/ms over {n} samples "
                         f"({F0 / 1e3:.0f} to {f_end / 1e3:.1f} kHz): worst attenuation "
                         f"{worst:.1f} dB (target 20 dB), mean {np.mean(att[2:]):.1f} dB over "
                         f"{len(att) - 2} windows; final TH {f_th / 1e3:.2f} kHz")
        if worst < 20.0:
            self.error(f"swept tone: worst attenuation {worst:.1f} dB, target 20 dB")
        if abs(f_th - f_end) > 5e3:
            self.error(f"final TH {f_th / 1e3:.2f} kHz, tone at {f_end / 1e3:.2f} kHz")
