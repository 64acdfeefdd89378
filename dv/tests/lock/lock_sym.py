"""Symbol extraction from the channel's first epoch (no synchronization): SYM_EPOCHS 1, 2, 5,
20, 31 and 0 (= 32), SYM_SHIFT 0 .. 31, prompt sums near full scale (37-bit sums, the ssat_16
clamp of SYM_SOFT), of a few LSB, summing to exactly 0 (SYM_BIT 0) and to -1 (SYM_BIT 1), and a
40 dB-Hz signal with 20-epoch data bits aligned to its first epoch (the symbols are the data
bits). Besides the bit-exact comparison with the model, SYM_VALID, SYM_BIT and SYM_SOFT of every
epoch are checked against the sums of the formats chapter computed here from the prompts."""

import pyuvm

from acg_env import lock_stim as ls
from acg_env.lock_env import LockTestBase, seq_stream, sig_reqs
from acg_model import lock as lm


@pyuvm.test()
class LockSym(LockTestBase):
    SEED = 6010

    async def body(self):
        self.start_loop()
        rng = self.rng
        lim = (1 << 31) - 1
        chans = list(range(1, 7)) if self.NCH <= 8 else [2, 23, 45, 66, 87, 108]
        rint = lambda lo, hi, n: [int(x) for x in rng.integers(lo, hi + 1, n)]  # noqa: E731
        plans = []
        plans.append((1, 8, rint(-lim, lim, 40)))
        plans.append((5, 0, rint(-lim, lim, 40)))
        signs, _ = ls.data_signs(rng, 200, 20, 0)
        i_p, _ = ls.prompt_sums(rng, 200, 4e5, 40.0, signs=signs)
        plans.append((20, 12, i_p))
        big = [-(1 << 31)] * 32 + [lim] * 32 + rint(-lim, lim, 32)
        plans.append((0, 31, big))
        z = rint(-(1 << 20), 1 << 20, 30)
        z.append(-sum(z))
        m1 = rint(-(1 << 20), 1 << 20, 30)
        m1.append(-1 - sum(m1))
        plans.append((31, 16, z + m1))
        plans.append((2, 5, rint(-3, 3, 40)))
        self.truth = {}
        for ch, (n_sym, shift, vals) in zip(chans, plans):
            q = rint(-lim, lim, len(vals))
            p = ls.prof(sym_epochs=n_sym, sym_shift=shift)
            self.add_stream(seq_stream(ch, sig_reqs(ch, vals, q, p, gen=7, sym_en=1)))
            self.truth[ch] = (n_sym or 32, shift, vals)
        await self.wait_streams()
        for st in self.streams:
            n, shift, vals = self.truth[st.ch]
            for e, (_, _, r) in enumerate(st.log):
                end = (e + 1) % n == 0
                s = sum(vals[e + 1 - n:e + 1]) if end else 0
                exp = (int(end), int(s < 0) if end else 0,
                       (lm.ssat(s >> shift, 16) & 0xFFFF) if end else 0)
                got = (r["sym_valid"], r["sym_bit"], r["sym_soft"])
                if got != exp:
                    self.error(f"chan {st.ch} epoch {e}: symbol {got}, sums give {exp}")
                    break
                if end and s == 0:
                    self.cov("sym_sum_zero")
                if end and abs(s >> shift) > 32767:
                    self.cov("sym_soft_clamp")
        data = [r["sym_bit"] for _, _, r in self.streams[2].log if r["sym_valid"]]
        if data != [int(signs[20 * k] < 0) for k in range(10)]:
            self.error(f"symbols of the 40 dB-Hz channel {data} are not the data bits")
        await self.finish()
        self.need_cover(["sym_valid", "sym_sum_zero", "sym_soft_clamp"])
