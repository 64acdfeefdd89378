"""Random requests at the maximum rate on many channels (48 of 128 in the main configuration,
all 8 in the smallest), every response field, pess_lock_o, lock_evt_o and the registers
checked bit-exact against the model. Each channel runs generations one after the other; a
generation has a random profile (every lock field over its range), random enables, a random
length, and one of three prompt styles: a signal (amplitude 10^2 .. 10^9, C/N0 25 .. 55 dB-Hz,
phase and frequency errors, data bits of BS_EPOCHS epochs or the secondary code's chips), any
32-bit value (full scale included), or a few LSB (zeros included). CODE_CORR has a random mean
and noise; SEC_LEN is that of a real code, 0 (128) or random, SEC_IDX counts or is random.
About one request in 25 is an OVERRUN (random fields). Between generations the channel leaves
RUN for 2 LOCK_LAT cycles, then starts with FIRST. Registers of random channels that have
started are read all along (compared when settled); the global words and CHG_MASK
write-one-to-clear at the end.
A channel that holds a search context leaves RUN with no request of any channel in the 16
cycles before (the allocation comes some cycles after a request; the environment's
stop_channel)."""

import cocotb
import numpy as np
import pyuvm

from acg_env import lock_stim as ls
from acg_env.lock_env import LOCK_LAT, LockTestBase, Stream
from acg_model import lock as lm

MASK32 = (1 << 32) - 1


@pyuvm.test()
class LockRandom(LockTestBase):
    SEED = 6111

    async def channel(self, ch, n_gens):
        rng = self.rng
        for gi in range(n_gens):
            g = ls.RandGen(self, ch, (gi + ch) % 16, int(rng.integers(20, 120)), True)
            self.cur[ch] = g
            st = self.add_stream(Stream(ch, g.make, g.n + 1))
            self.cov("generations")
            while not st.done:
                await self.cycles(16)
            await self.cycles(LOCK_LAT + 8)
            held = self.model.ch[ch].ctx is not None
            self.cur[ch] = None
            if held:
                await self.stop_channel(ch)
                self.cov("random_stop_release")
            else:
                self.run_set(ch, 0)
            await self.cycles(2 * LOCK_LAT)
            self.run_set(ch, 1)
        self.chans_done += 1

    async def reader(self):
        rng = self.rng
        while self.chans_done < len(self.chans):
            ch = self.chans[int(rng.integers(0, len(self.chans)))]
            if ch not in self.last_req_ch:
                # not started since reset: the reset values are checked by lock_regs
                await self.cycles(1)
                continue
            w = [lm.R_CH_LOCK, lm.R_CH_CN0, lm.R_CH_FL, lm.R_CH_FLCNT][int(rng.integers(0, 4))]
            await self.check_reg(lm.R_CH_BASE + lm.R_CH_STRIDE * ch + w, f"chan {ch} +{w:x}")

    async def body(self):
        self.start_loop()
        rng = self.rng
        if self.NCH > 8:
            self.chans = sorted({0, 127} | {int(x) for x in rng.choice(128, 46, replace=False)})
            n_gens = 2
        else:
            self.chans = list(range(self.NCH))
            n_gens = 3
        self.cur = {ch: None for ch in self.chans}
        self.chans_done = 0
        tasks = [cocotb.start_soon(self.channel(ch, n_gens)) for ch in self.chans]
        rd = cocotb.start_soon(self.reader())
        for t in tasks:
            await t
        await rd
        gaps = np.diff(self.req_cycles)
        self.logger.info(f"LockRandom: {len(self.req_cycles)} requests, gap min {gaps.min()} "
                         f"mean {gaps.mean():.1f} cycles, {self.reg_skipped} register reads "
                         f"not settled")
        await self.finish()
        for j in range(4):
            await self.wr(lm.R_CHG_MASK + 4 * j, MASK32)
        await self.check_global_regs()
        self.need_cover(["generations", "random_overrun", "reg_read_checked", "first",
                         "bsync_ctx_take", "cn0_update", "sym_valid", "false_lock"])
