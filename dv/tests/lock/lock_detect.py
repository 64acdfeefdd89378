"""Phase-lock detectors: OPT_LOCK set by the first good epoch and cleared after LO + 1
consecutive bad epochs, PESS_LOCK set after LP + 1 consecutive good epochs and cleared by the
first bad one, and the 8-bit counters saturating at 255.

- Channels with K1 = 65535 (the low-pass filters follow |I_P| and |Q_P| within one epoch) on
  noise-free prompts, good (phase error 0) and bad (phase error a quarter turn) in runs chosen
  around the thresholds: the epochs of every flag change are checked against the counts of the
  formats chapter (independently of the model), besides the bit-exact comparison.
- The reset profile (K1 = 0.0247, K2 = 0.666, LO = 50, LP = 240) on a 40 dB-Hz signal that is
  locked, loses lock (the phase error turns at a quarter turn per epoch) and recovers: lock
  set, lost and set again.
- LO = LP = 255 (PESS_LOCK never set: C_PESS stops at 255) and LO = LP = 0.
C_OPT and C_PESS are read back in CH_LOCK at the end."""

import numpy as np
import pyuvm

from acg_env import lock_stim as ls
from acg_env.lock_env import LockTestBase, seq_stream, sig_reqs
from acg_model import lock as lm


def runs_to_phase(runs):
    """[(good?, n), ...] -> per-epoch phase error (0 for good, 0.25 turn for bad)."""
    out = []
    for good, n in runs:
        out += [0.0 if good else 0.25] * n
    return out


def expected_changes(runs, lo, lp):
    """Epochs at which OPT_LOCK and PESS_LOCK change, by the counting rule alone."""
    opt = pess = c_opt = c_pess = 0
    out = []
    e = 0
    for good, n in runs:
        for _ in range(n):
            if good:
                if not opt:
                    out.append((e, "opt", 1))
                opt, c_opt = 1, 0
                c_pess = min(c_pess + 1, 255)
                if c_pess > lp and not pess:
                    pess = 1
                    out.append((e, "pess", 1))
            else:
                if pess:
                    out.append((e, "pess", 0))
                pess, c_pess = 0, 0
                c_opt = min(c_opt + 1, 255)
                if c_opt > lo and opt:
                    opt = 0
                    out.append((e, "opt", 0))
            e += 1
    return sorted(out)


@pyuvm.test()
class LockDetect(LockTestBase):
    SEED = 5202

    async def body(self):
        self.start_loop()
        rng = self.rng
        cases = [
            # (lo, lp, runs)
            (5, 10, [(1, 10), (0, 1), (1, 11), (0, 5), (1, 1), (0, 6), (1, 12)]),
            (0, 0, [(1, 1), (0, 1), (1, 3), (0, 2), (1, 1)]),
            (255, 255, [(1, 300), (0, 260)]),
            (50, 240, [(1, 241), (0, 51), (1, 240), (0, 50), (1, 1)]),
            (255, 255, [(0, 10), (1, 270)]),
        ]
        chans = [1, 2, 5, 7, 6] if self.NCH <= 8 else [9, 40, 77, 126, 100]
        self.fast = {}
        for (lo, lp, runs), ch in zip(cases, chans):
            ph = runs_to_phase(runs)
            i_p, q_p = [], []
            for x in ph:
                a, b = ls.prompt_sums(rng, 1, 3e6, None, phase=x)
                i_p += a
                q_p += b
            p = ls.prof(k1=65535, lo=lo, lp=lp)
            self.fast[ch] = expected_changes(runs, lo, lp)
            self.add_stream(seq_stream(ch, sig_reqs(ch, i_p, q_p, p, gen=3)))
        # reset profile on a 40 dB-Hz signal: locked, phase turning (lost), locked again
        ch = 3 if self.NCH <= 8 else 64
        ph = [0.02] * 280 + [0.02 + 0.25 * k for k in range(90)] + [0.48] * 270
        i_p, q_p = [], []
        for x in ph:
            a, b = ls.prompt_sums(rng, 1, 2e5, 40.0, phase=x)
            i_p += a
            q_p += b
        self.add_stream(seq_stream(ch, sig_reqs(ch, i_p, q_p, ls.prof(), gen=1)))
        self.slow = ch
        await self.wait_streams()
        for st in self.streams:
            got = []
            prev = (0, 0)
            for e, (_, _, r) in enumerate(st.log):
                cur = (r["opt_lock"], r["pess_lock"])
                if cur[0] != prev[0]:
                    got.append((e, "opt", cur[0]))
                if cur[1] != prev[1]:
                    got.append((e, "pess", cur[1]))
                prev = cur
            got = sorted(got)
            if st.ch in self.fast:
                if got != self.fast[st.ch]:
                    self.error(f"chan {st.ch}: flag changes {got}, counting rule "
                               f"{self.fast[st.ch]}")
            else:
                kinds = [(k, v) for _, k, v in got]
                want = [("opt", 1), ("pess", 1), ("pess", 0), ("opt", 0), ("opt", 1),
                        ("pess", 1)]
                if kinds != want:
                    self.error(f"chan {st.ch} (reset profile): flag changes {got}")
                pess_on = [e for e, k, v in got if k == "pess" and v]
                if pess_on and pess_on[0] < 240:
                    self.error(f"chan {st.ch}: PESS_LOCK at epoch {pess_on[0]}, before LP + 1")
        # the LO = LP = 255 channels end with C_OPT = 255 and C_PESS = 255 (saturated); finish()
        # compares CH_LOCK with the model
        a, b = self.model.ch[chans[2]], self.model.ch[chans[4]]
        if (a.c_opt, a.opt, b.c_pess, b.pess) != (255, 1, 255, 0):
            self.error(f"test: counters of the LO = LP = 255 channels not saturated as planned "
                       f"({a.c_opt}, {a.opt}, {b.c_pess}, {b.pess})")
        self.cov("counter_saturation")
        await self.finish()
        self.need_cover(["opt_lock_set", "opt_lock_lost", "pess_lock_set", "pess_lock_lost"])
