"""Notch cascade under host control, bit-exact: (1) bypass: every notch OFF (the reset state)
and every notch in AUTO with the monitor off give words identical to the path without
notches (the model with no notch, the conditioner as before the cascade); (2) FORCE at a
host frequency 5 kHz from a CW tone with TRACK (the zero moves onto the tone) and, in the
main configuration, a second forced notch on a second tone; words, CNT_NSAT, NOTCH_STAT,
NOTCH_THETA and INTF_STAT against the model; (3) CMD.APPLY in the middle of the stream:
notch 0 OFF, then FORCE at a new frequency without TRACK, each applied from block
floor(n0 / 32) + 2 (APPLY_IDX read back); (4) the steady-state attenuation of the tone by the
tracking notch, measured on the model's cascade output (which the block's words match bit for
bit) as the tone component out over in, printed, target at least 30 dB; the output words'
tone component with the notch over that of the bypass stream is printed beside it."""

import numpy as np
import pyuvm

from acg_env.fe_intf_env import FeIntfTestBase, default_static, levels, shift_for, tone_gain
from acg_model import fe as fem
from acg_model import fe_intf as fi
from acg_model import signal as sg
from acg_model.smp import level_from_code

FS = sg.FS_PORT
F_TONE = 1.3e6
F_TONE2 = -0.9e6
DECIM = 20


def tone_phase(f, ph0):
    return lambda n: ph0 + 2 * np.pi * f / FS * n


def out_tone(res, bits, f, decim):
    """Tone component of the output codes (decoded levels) at f (output rate FS / D)."""
    z = level_from_code(res.out_i, bits) + 1j * level_from_code(res.out_q, bits)
    z = z[len(z) // 2:]
    n = np.arange(len(z))
    return abs(np.vdot(np.exp(2j * np.pi * f * decim / FS * n), z)) / len(z)


@pyuvm.test()
class FeNotchHost(FeIntfTestBase):
    SEED = 1401
    WATCHDOG_CYCLES = 400000

    def signal(self, n, seed, quiet=False):
        """Tones over noise and a satellite; quiet: the tones nearly alone (noise 28 dB below
        the first, the port step at a fifth of its amplitude in 4-bit format), for the
        attenuation measurement."""
        bits = self.smp_bits
        jn = (28.0, 22.0) if quiet else (14.0, 11.0)
        tones = [sg.Tone(F_TONE, jn[0], phase=0.5)]
        if self.nn >= 2:
            tones.append(sg.Tone(F_TONE2, jn[1], phase=1.9))
        if quiet:
            return sg.composite([], n, bits=bits, sigma=0.1, step=0.7 if bits == 4 else 1.0,
                                seed=seed, interference=tones)
        return sg.composite([sg.gps_l1ca(3, code_phase=40.0, cn0_dbhz=60)], n, bits=bits,
                            seed=seed, interference=tones)

    def setup(self, notches, k=8, step=12):
        st = default_static(self.cfg_name, DECIM, seed=4, mix_en=True)
        gain, shift = shift_for(self.cfg_name, st, 3.0)
        idyn = fi.IntfDynamic(k=k, step=step, notches=notches)
        return st, fem.FeDynamic(nco_freq=fi.freq_word(0.4e6), gain=gain, shift=shift,
                                 intf=idyn)

    async def body(self):
        bits = self.smp_bits
        fmt2 = bits == 2
        n = 8192
        sig = self.signal(n, 31)
        # (1) bypass: OFF and AUTO (monitor off) against the model without notches
        for mode in (fi.MODE_OFF, fi.MODE_AUTO):
            st, dyn = self.setup([fi.NotchHost(mode, 1, fi.freq_word(F_TONE))] * self.nn)
            res = await self.run_intf(st, dyn, sg.PortSignal(sig.i_code[:2000],
                                                             sig.q_code[:2000], bits, FS),
                                      what=f"bypass mode {mode}")
            plain = fem.FeModel(self.P, bits, st, dyn).run(*self.accepted(res.edges[0])[1:],
                                                           res.edges)
            if plain.words != res.words:
                self.error(f"bypass mode {mode}: the model with notches differs from the "
                           "path without notches")
            if fi.engaged_mask(res.intf):
                self.error(f"bypass mode {mode}: a notch engaged")
        quiet = self.signal(n, 32, quiet=True)
        st0, dyn0 = self.setup([fi.NotchHost(fi.MODE_OFF)] * self.nn)
        res_off = await self.run_intf(st0, dyn0, quiet, what="tones, notches off")

        # (2) forced, tracking
        notches = [fi.NotchHost(fi.MODE_FORCE, 1, fi.freq_word(F_TONE + 5e3))]
        if self.nn >= 2:
            notches.append(fi.NotchHost(fi.MODE_FORCE, 1, fi.freq_word(F_TONE2 - 7e3)))
        st, dyn = self.setup(notches)
        res = await self.run_intf(st, dyn, quiet, what="forced, tracking")
        x = levels(*self.accepted(res.edges[0])[1:], fmt2)
        lo = n // 2
        g = tone_gain(res, x, tone_phase(F_TONE, 0.5), lo, len(res.edges))
        att = -20 * np.log10(max(g, 1e-9))
        th = res.intf.blocks[-1][0][1]
        o_on = out_tone(res, bits, F_TONE - 0.4e6, DECIM)
        o_off = out_tone(res_off, bits, F_TONE - 0.4e6, DECIM)
        att_out = 20 * np.log10(max(o_off, 1e-9) / max(o_on, 1e-9))
        msg = (f"FE_NOTCH_ATT cfg={self.cfg_name}: tone {F_TONE / 1e6} MHz, notch from +5 kHz "
               f"with TRACK (K 8, STEP 12): steady-state attenuation {att:.1f} dB on the "
               f"cascade output (target 30 dB), {att_out:.1f} dB on the {bits}-bit output "
               f"words against the bypass stream; final TH 0x{th:08x} "
               f"({th * FS / 2 ** 32 / 1e3:.2f} kHz)")
        if self.nn >= 2:
            g2 = tone_gain(res, x, tone_phase(F_TONE2, 1.9), lo, len(res.edges))
            att2 = -20 * np.log10(max(g2, 1e-9))
            msg += f"; second notch on {F_TONE2 / 1e6} MHz: {att2:.1f} dB"
            if att2 < 30.0:
                self.error(f"second notch attenuation {att2:.1f} dB, target 30 dB")
        self.logger.info(msg)
        if att < 30.0:
            self.error(f"notch attenuation {att:.1f} dB at the tone, target 30 dB")

        # (3) APPLY in the middle: notch 0 OFF, then FORCE at a new frequency without TRACK
        async def during(en_edge):
            out = []
            await self.sample_cycles(2500)
            d1 = dyn.intf.copy()
            d1.notches[0] = fi.NotchHost(fi.MODE_OFF, 1, d1.notches[0].freq)
            f1 = fem.FeDynamic(nco_freq=dyn.nco_freq, gain=dyn.gain, shift=dyn.shift, intf=d1)
            out.append(await self.apply_dyn(f1))
            await self.sample_cycles(2500)
            d2 = d1.copy()
            d2.notches[0] = fi.NotchHost(fi.MODE_FORCE, 0, fi.freq_word(F_TONE - 3e3))
            d2.k = 6
            f2 = fem.FeDynamic(nco_freq=dyn.nco_freq, gain=dyn.gain, shift=dyn.shift, intf=d2)
            out.append(await self.apply_dyn(f2))
            return out

        res = await self.run_intf(st, dyn, sig, during=during, what="APPLY OFF then FORCE")
        k1 = res.updates[0][0] // fi.BLOCK + 2
        k2 = res.updates[1][0] // fi.BLOCK + 2
        b = res.intf.blocks
        if not (b[k1 - 1][0][0] == 1 and b[k1][0][0] == 0 and b[k2 - 1][0][0] == 0
                and b[k2][0][0] == 1 and b[k2][0][1] == fi.freq_word(F_TONE - 3e3)):
            self.error("model: the applied notch changes do not take effect at their blocks")
        self.logger.info(f"APPLY at samples {res.updates[0][0]} and {res.updates[1][0]}: notch "
                         f"0 off from block {k1}, forced from block {k2}")
