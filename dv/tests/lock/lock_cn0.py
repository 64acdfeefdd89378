"""C/N0 estimator on prompt sums of known C/N0 made in NumPy (data bits aligned with the
blocks), every response bit-exact against the model, and the estimates against the truth:
- stepping down and up on two channels, 45, 35, 45 and 50, 30, 40 dB-Hz, 160 epochs of 1 ms
  each, M = 20, K = 4 (an estimate every 80 epochs); the mean of the two estimates of each
  level is within 2 dB of the level (35 and 45 dB-Hz within 1.5 dB);
- 2 ms epochs (M = 10, CN0_OFS = 10 log10(500) dB) at 35 dB-Hz, K = 8: within 2 dB;
- the floor (zero prompts: WB = 0, then pure noise) gives CN0 = 0 with CN0_VALID, the ceiling
  (noise-free prompts: NB = M WB exactly) gives 65535; M = 31 and M = 2 with K = 128;
- prompt sums near full scale (normalization shift 21) and of a few LSB (shift 0), CN0_OFS
  negative and large (the usat_16 clamp);
- prompts in the Q arm only that drop 133-fold at a block start (M = 4, K = 1): the blocks'
  normalization shift taken from LQ, not from LI or the epoch's prompts.
Prints LOCK_CN0 with the estimates."""

import math

import numpy as np
import pyuvm

from acg_env import lock_stim as ls
from acg_env.lock_env import LockTestBase, seq_stream, sig_reqs
from acg_model import lock as lm

LEVELS = [[45.0, 35.0, 45.0], [50.0, 30.0, 40.0]]
PER_LEVEL = 160


@pyuvm.test()
class LockCn0(LockTestBase):
    SEED = 5404

    async def body(self):
        self.start_loop()
        rng = self.rng
        big = self.NCH > 8
        ch = dict(step=[1, 2], ms2=3, floor=4, ceil=5, scale=6, m2=7, quad=0) if not big else \
            dict(step=[10, 11], ms2=33, floor=50, ceil=71, scale=99, m2=120, quad=0)
        # stepping C/N0, 1 ms epochs, on two channels at once
        p = ls.prof(cn0_log2k=2)
        for c, levels in zip(ch["step"], LEVELS):
            n = PER_LEVEL * len(levels)
            signs, _ = ls.data_signs(rng, n, 20, 0)
            i_p, q_p = [], []
            for k, lvl in enumerate(levels):
                a, b = ls.prompt_sums(rng, PER_LEVEL, 3e5, lvl, signs=signs[k * PER_LEVEL:],
                                      phase=0.05)
                i_p += a
                q_p += b
            self.add_stream(seq_stream(c, sig_reqs(c, i_p, q_p, p, cn0_en=1)))
        # 2 ms epochs: M = 10 per 20 ms bit, CN0_OFS = 10 log10(1 / 2 ms)
        n2 = 320
        signs, _ = ls.data_signs(rng, n2, 10, 0)
        a, b = ls.prompt_sums(rng, n2, 5e5, 35.0, t_epoch=2e-3, signs=signs, phase=-0.1)
        ofs2 = int(round(256 * 10 * math.log10(500)))
        p2 = ls.prof(cn0_m=10, cn0_log2k=3, cn0_ofs=ofs2)
        self.add_stream(seq_stream(ch["ms2"], sig_reqs(ch["ms2"], a, b, p2, cn0_en=1)))
        # floor: zero prompts, then noise only
        a, b = [0] * 8, [0] * 8
        noise = [int(x) for x in rng.normal(0, 3e4, 80)]
        a, b = a + noise[:40], b + noise[40:]
        pf = ls.prof(cn0_m=2, cn0_log2k=0)
        self.add_stream(seq_stream(ch["floor"], sig_reqs(ch["floor"], a, b, pf, cn0_en=1)))
        # ceiling: noise-free constant prompts, M = 31; then 60 dB-Hz
        a, b = ls.prompt_sums(rng, 62, 7e5, None, phase=0.125)
        c, d = ls.prompt_sums(rng, 62, 7e5, 60.0, phase=0.125)
        pc = ls.prof(cn0_m=31, cn0_log2k=0)
        self.add_stream(seq_stream(ch["ceil"], sig_reqs(ch["ceil"], a + c, b + d, pc,
                                                        cn0_en=1)))
        # scaling: near full scale, then a few LSB; CN0_OFS negative (clamps at 0) and large
        lim = (1 << 31) - 1
        a = [int(x) for x in rng.integers(-lim, lim + 1, 40)]
        b = [int(x) for x in rng.integers(-lim, lim + 1, 40)]
        a[3], b[3] = -(1 << 31), -(1 << 31)
        a += [int(x) for x in rng.integers(-3, 4, 40)]
        b += [int(x) for x in rng.integers(-3, 4, 40)]
        ps = ls.prof(cn0_m=5, cn0_log2k=0, cn0_ofs=(-20000) & 0xFFFF)
        reqs = sig_reqs(ch["scale"], a, b, ps, cn0_en=1)
        c, d = ls.prompt_sums(rng, 40, 2e9, 50.0)
        reqs += sig_reqs(ch["scale"], c, d, ls.prof(cn0_m=5, cn0_log2k=0, cn0_ofs=0x7F00),
                         cn0_en=1, first_at=-1)
        self.add_stream(seq_stream(ch["scale"], reqs))
        # M = 2, K = 128: one estimate after 256 epochs
        a, b = ls.prompt_sums(rng, 260, 1e4, 42.0, phase=0.3)
        pm = ls.prof(cn0_m=2, cn0_log2k=7)
        self.add_stream(seq_stream(ch["m2"], sig_reqs(ch["m2"], a, b, pm, cn0_en=1)))
        # Q arm only (phase error a quarter turn, noise-free: LI stays 0), then 133 times
        # weaker with noise from a block start: the shift of the blocks after the drop comes
        # from LQ (the filtered |Q_P| before the epoch), larger than the epoch's own prompts
        a, b = ls.prompt_sums(rng, 24, 4e5, None, phase=0.25)
        c, d = ls.prompt_sums(rng, 24, 3e3, 45.0, phase=0.25)
        pq = ls.prof(cn0_m=4, cn0_log2k=0)
        self.add_stream(seq_stream(ch["quad"], sig_reqs(ch["quad"], a + c, b + d, pq,
                                                        cn0_en=1)))
        await self.wait_streams()

        logs = {s.ch: s.log for s in self.streams}
        figs = []
        # stepping: estimates at the ends of the 80-epoch periods, two per level
        for c, levels in zip(ch["step"], LEVELS):
            est = [r["cn0"] / 256.0 for e, (_, _, r) in enumerate(logs[c]) if (e + 1) % 80 == 0]
            means = []
            for k, lvl in enumerate(levels):
                m = float(np.mean(est[2 * k:2 * k + 2]))
                means.append(m)
                tol = 1.5 if lvl in (35.0, 45.0) else 2.0
                if abs(m - lvl) > tol:
                    self.error(f"chan {c} C/N0 {lvl} dB-Hz: estimates {est[2 * k:2 * k + 2]}, "
                               f"mean {m:.2f} (tolerance {tol} dB)")
                figs.append(f"{lvl:.0f}:{m:.2f}")
            if not (means[1] < means[0] and means[2] > means[1]):
                self.error(f"chan {c}: C/N0 does not step down and up: {est}")
        e2 = [r["cn0"] / 256.0 for e, (_, _, r) in enumerate(logs[ch["ms2"]])
              if (e + 1) % 80 == 0]
        if abs(np.mean(e2) - 35.0) > 2.0:
            self.error(f"2 ms epochs at 35 dB-Hz: estimates {e2}")
        figs.append(f"35(2ms):{np.mean(e2):.2f}")
        fl = logs[ch["floor"]]
        if not (fl[1][2]["cn0_valid"] and fl[1][2]["cn0"] == 0):
            self.error(f"floor: zero prompts give CN0 {fl[1][2]['cn0']} valid "
                       f"{fl[1][2]['cn0_valid']}, expected 0 valid")
        ce = logs[ch["ceil"]]
        if ce[30][2]["cn0"] != 65535:
            self.error(f"ceiling: noise-free prompts give CN0 {ce[30][2]['cn0']}")
        hi = ce[-1][2]["cn0"] / 256.0
        figs.append(f"60:{hi:.2f}")
        m2 = logs[ch["m2"]]
        if m2[254][2]["cn0_valid"] or not m2[255][2]["cn0_valid"]:
            self.error("M = 2, K = 128: the first estimate is not at epoch 255")
        self.logger.info(f"LOCK_CN0 cfg={self.cfg_name} truth:estimate dB-Hz " + " ".join(figs))
        await self.finish()
        self.need_cover(["cn0_floor", "cn0_ceiling", "cn0_update"])
