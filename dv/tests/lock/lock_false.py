"""False-frequency-lock detector: channels in optimistic lock (noise-free good prompts) with
DLL outputs CODE_CORR of a chosen mean and noise, window N = 2^FL_LOG2N:
- mean -30 code NCO units, FL_RATIO 1540, FL_THR 26240: f_err = floor(sum / N) * 1540 beyond
  the threshold, so FALSE_LOCK with FL_CORR = f_err at the end of every window;
- mean +10: |f_err| below the threshold, no false lock (CH_FL holds the last f_err);
- FL_EN = 0 with a large error: no false lock; no optimistic lock (bad prompts): no false lock;
- the sat_32 clamp of f_err (large CODE_CORR, FL_RATIO 2047), a window of one epoch and a
  window of 128 epochs.
The epochs of the false locks and their FL_CORR are also checked against the window arithmetic
of the formats chapter computed here, and CH_FL / CH_FLCNT against the model at the end."""

import numpy as np
import pyuvm

from acg_env import lock_stim as ls
from acg_env.lock_env import LockTestBase, seq_stream, sig_reqs
from acg_model import lock as lm
from acg_model import trk as tm

MASK32 = (1 << 32) - 1


@pyuvm.test()
class LockFalse(LockTestBase):
    SEED = 5505

    async def body(self):
        self.start_loop()
        rng = self.rng
        chans = list(range(1, 8)) if self.NCH <= 8 else [5, 21, 37, 53, 69, 85, 101]
        cases = [
            # (mean, noise, fl_log2n, ratio, thr, fl_en, good prompts, epochs)
            (-30, 40, 4, 1540, 26240, 1, True, 96),
            (10, 40, 4, 1540, 26240, 1, True, 64),
            (-300, 10, 3, 1540, 26240, 0, True, 48),
            (-300, 10, 3, 1540, 26240, 1, False, 48),
            (1 << 29, 1 << 20, 2, 2047, 1000, 1, True, 24),
            (55, 20, 0, 115, 5000, 1, True, 20),
            (-7, 30, 7, 115, 100, 1, True, 270),
        ]
        self.plan = {}
        for ch, (mean, noise, l2n, ratio, thr, en, good, n) in zip(chans, cases):
            ph = 0.0 if good else 0.25
            i_p, q_p = ls.prompt_sums(rng, n, 2e5, None, phase=ph)
            cc = [int(mean + x) for x in rng.integers(-noise, noise + 1, n)]
            p = ls.prof(k1=65535, fl_log2n=l2n, fl_ratio=ratio, fl_thr=thr)
            reqs = sig_reqs(ch, i_p, q_p, p, fl_en=en, code_corr=lambda e, c=cc: c[e])
            self.plan[ch] = (cc, l2n, ratio, thr, en, good)
            self.add_stream(seq_stream(ch, reqs))
        await self.wait_streams()
        for st in self.streams:
            cc, l2n, ratio, thr, en, good = self.plan[st.ch]
            n = 1 << l2n
            exp = []
            for w in range(len(cc) // n):
                f = tm.sat((sum(cc[w * n:(w + 1) * n]) >> l2n) * ratio, 32)
                if en and good and abs(f) > thr:
                    exp.append(((w + 1) * n - 1, f & MASK32))
            got = [(e, r["fl_corr"]) for e, (_, _, r) in enumerate(st.log) if r["false_lock"]]
            if got != exp:
                self.error(f"chan {st.ch}: false locks {got[:6]}, window arithmetic "
                           f"{exp[:6]}")
            stray = [e for e, (_, _, r) in enumerate(st.log)
                     if not r["false_lock"] and r["fl_corr"]]
            if stray:
                self.error(f"chan {st.ch}: FL_CORR not 0 without FALSE_LOCK at epochs {stray}")
        if not any(r["false_lock"] for _, _, r in self.streams[0].log):
            self.error("test: no false lock on the first channel")
        await self.finish()
        self.need_cover(["false_lock"])
