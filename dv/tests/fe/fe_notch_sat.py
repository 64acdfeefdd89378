"""Notch saturation: an input built to drive an engaged notch past its 14-bit output (notch 0
forced near one eighth of the sample rate, K = 2, TRACK off; two streams: TH = 2**29 + 5 *
2**14, and TH = 2**29 exactly, the CORDIC's tie between two quarter turns (p + 2**15 = 2**16:
quarter 1 and z = -2**15); each 40-sample period of full-scale
levels is chosen against the notch's impulse response so that the real part of the output at
the period's last sample reaches 15 (1 + (sqrt 2 + rho) / (1 + rho)) = 33.5 levels, over the
8191 / 256 limit). Words, CNT_NSAT and the NSAT cause against the model, which clamps one
sample a period (counted independently from the analytic response). With 2-bit input (smallest
configuration) the same pattern at level 3 stays below half the range: the output bound
2 max|u| = 8.5 levels cannot reach the clamp, and no saturation is the expected result."""

import numpy as np
import pyuvm

from acg_env.fe_intf_env import FeIntfTestBase, default_static, shift_for
from acg_model import fe as fem
from acg_model import fe_intf as fi
from acg_model.smp import code_from_level
from acg_model import signal as sg

THS = (((1 << 29) + (5 << 14), "off the tie"), (1 << 29, "at the 45-degree tie"))
K = 2
PERIOD = 40
REPS = 24


def pattern(amp, th):
    a = np.exp(2j * np.pi * th / 2 ** 32)
    rho = 1 - 2.0 ** -K
    m = np.arange(PERIOD)
    h = np.where(m == 0, 1.0, (rho - 1) * rho ** (m - 1.0) * a ** m)
    p = np.where(h.real >= 0, 1, -1)
    q = np.where(h.imag > 0, -1, 1)
    blk = (amp * (p + 1j * q))[::-1]
    peak = amp * np.sum(np.abs(h.real) + np.abs(h.imag) * (m > 0)) + 0.0
    return np.tile(blk, REPS), peak


@pyuvm.test()
class FeNotchSat(FeIntfTestBase):
    SEED = 1701
    WATCHDOG_CYCLES = 200000

    async def body(self):
        for th, name in THS:
            await self.one(th, name)

    async def one(self, th, name):
        bits = self.smp_bits
        amp = 15 if bits == 4 else 3
        u, peak = pattern(amp, th)
        ic = code_from_level(u.real.astype(np.int64), bits)
        qc = code_from_level(u.imag.astype(np.int64), bits)
        sig = sg.PortSignal(ic, qc, bits, sg.FS_PORT)
        st = default_static(self.cfg_name, 8, seed=3, fmt2=(bits == 2))
        gain, shift = shift_for(self.cfg_name, st, 4.0)
        notches = [fi.NotchHost(fi.MODE_FORCE, 0, th)] + [fi.NotchHost()] * (self.nn - 1)
        dyn = fem.FeDynamic(gain=gain, shift=shift, intf=fi.IntfDynamic(k=K, notches=notches))
        res = await self.run_intf(st, dyn, sig, what=f"notch saturation, TH {name}")
        # the first period starts from rest; every later one ends over the limit
        limit = 8191 / 256
        want = REPS - 1 if peak > limit + 0.5 else 0
        got = res.cnt_nsat
        if (want and not want <= got <= REPS) or (not want and got):
            self.error(f"model: {got} saturated samples, {want} expected (analytic peak "
                       f"{peak:.1f} levels)")
        cause = bool(self.causes(res) & fi.CAUSE_NSAT)
        if cause != bool(want):
            self.error(f"NSAT cause {cause}, expected {bool(want)}")
        self.logger.info(f"saturation, TH {name}: analytic peak {peak:.2f} levels (limit "
                         f"{limit:.2f}), CNT_NSAT {got}")
