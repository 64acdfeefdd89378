"""Bit synchronization that fails: BS_FAIL after BS_MAX searches without BS_CONFIRM equal
decisions, the context released, no further search, and a FIRST that clears BS_FAIL and
synchronizes. Noise-free prompts of alternating data bits of NB = 10 epochs whose bit phase
moves by 3 epochs at the end of each search (so every search decides another hypothesis):
- BS_MAX = 3, BS_CONFIRM = 2: BS_FAIL at the end of the third search (epoch 68); CH_LOCK read
  while failed (BS_FAIL = 1, BS_SEARCH = 0) and BS_BUSY = 0; then FIRST with a fixed bit phase:
  BIT_SYNC and BS_FAIL = 0;
- BS_MAX = 1, BS_CONFIRM = 2: BS_FAIL at the end of the first search (epoch 28).
The fail epochs are checked against the search arithmetic of the formats chapter, besides the
bit-exact comparison with the model."""

import pyuvm

from acg_env import lock_stim as ls
from acg_env.lock_env import LockTestBase, seq_stream, sig_reqs
from acg_model import lock as lm

NB = 10
WIN = 2


def moving_signs(n, offsets, ends):
    """Alternating bits of NB epochs; the bit phase is offsets[s] up to epoch ends[s]."""
    out = []
    for e in range(n):
        s = next((k for k, t in enumerate(ends) if e <= t), len(offsets) - 1)
        out.append(1 if ((e - offsets[s]) // NB) % 2 == 0 else -1)
    return out


@pyuvm.test()
class LockBsyncFail(LockTestBase):
    SEED = 5707

    async def body(self):
        self.start_loop()
        rng = self.rng
        chans = [2, 6] if self.NCH <= 8 else [12, 73]
        ends = [NB - 2 + k * NB * WIN for k in range(1, 4)]  # 28, 48, 68
        fails = {chans[0]: (3, ends[2]), chans[1]: (1, ends[0])}
        plan = {}
        for ch, (bs_max, fail_at) in fails.items():
            n = fail_at + 15
            signs = moving_signs(n, [1, 4, 7, 0], ends)
            i_p, q_p = ls.prompt_sums(rng, n, 2e5, None, signs=signs)
            p = ls.prof(bs_epochs=NB, bs_win=WIN, bs_confirm=2, bs_max=bs_max)
            plan[ch] = (p, fail_at)
            self.add_stream(seq_stream(ch, sig_reqs(ch, i_p, q_p, p, gen=1, bs_en=1)))
        await self.wait_streams()
        for st in list(self.streams):
            p, fail_at = plan[st.ch]
            rsps = [r for _, _, r in st.log]
            if any(r["bit_sync"] for r in rsps):
                self.error(f"chan {st.ch}: BIT_SYNC although every search decided another "
                           f"hypothesis")
            if self.model.ch[st.ch].bs_fail != 1:
                self.error(f"chan {st.ch}: no BS_FAIL")
            fail_events = [e for e, (c, n) in enumerate(self.model.events)
                           if c == st.ch and n == "bsync_fail"]
            if len(fail_events) != 1:
                self.error(f"chan {st.ch}: {len(fail_events)} BS_FAIL events")
            changed = [e for e, r in enumerate(rsps) if r["changed"] and e > 0]
            if fail_at not in changed:
                self.error(f"chan {st.ch}: CHG_MASK not set at the BS_FAIL epoch {fail_at} "
                           f"(changes at {changed})")
        # failed state in the registers: BS_FAIL = 1, BS_SEARCH = 0, no context busy
        for ch in chans:
            v = await self.check_reg(lm.R_CH_BASE + lm.R_CH_STRIDE * ch, f"CH_LOCK {ch}")
            if (v >> 3) & 3 != 1:
                self.error(f"chan {ch}: CH_LOCK 0x{v:08x}: BS_FAIL / BS_SEARCH not 1 / 0")
        await self.check_reg(lm.R_BS_BUSY, "BS_BUSY")
        # FIRST clears BS_FAIL; a fixed bit phase synchronizes
        ch = chans[0]
        p, _ = plan[ch]
        n = NB - 2 + 2 * NB * WIN + 5
        signs = moving_signs(n, [5], [])
        i_p, q_p = ls.prompt_sums(rng, n, 2e5, None, signs=signs)
        st2 = self.add_stream(seq_stream(ch, sig_reqs(ch, i_p, q_p, p, gen=2, bs_en=1)))
        await self.wait_streams()
        rsps = [r for _, _, r in st2.log]
        if self.model.ch[ch].bs_fail or not rsps[-1]["bit_sync"]:
            self.error(f"chan {ch}: after FIRST no BIT_SYNC or BS_FAIL kept")
        await self.finish()
        self.need_cover(["bsync_fail", "bsync_found", "ctx_release_fail"])
