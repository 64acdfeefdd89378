"""Registers of the lock unit: LOCK_INFO (BS_CTX, LOCK_LAT = 96), the reset value 0 of
CHG_MASK0..3, BS_BUSY and every channel's CH_LOCK, CH_CN0, CH_FL and CH_FLCNT, err for offsets
that map to nothing, CHG_MASK set by lock changes of channels spread over the four words and
cleared by write-one-to-clear with byte strobes, and reads under requests at the maximum rate
answered within 12 cycles and equal to the model for every settled channel."""

import numpy as np
import pyuvm

from acg_env import lock_stim as ls
from acg_env.lock_env import LockTestBase, seq_stream, sig_reqs
from acg_model import lock as lm

UNMAPPED = [0x004, 0x008, 0x00C, 0x024, 0x028, 0x030, 0x040, 0x0FC, 0x900, 0x7FFC]


@pyuvm.test()
class LockRegs(LockTestBase):
    SEED = 5101

    async def body(self):
        self.start_loop()
        await self.cycles(4)
        rng = self.rng
        # reset values
        v, err, _, _ = await self.rd_raw(lm.R_LOCK_INFO)
        exp = self.BS_CTX | 96 << 8
        if err or v != exp:
            self.error(f"LOCK_INFO 0x{v:08x} err {err}, expected 0x{exp:08x}")
        await self.check_global_regs()
        await self.check_chan_regs(range(self.NCH))
        for off in UNMAPPED:
            v, err, _, _ = await self.rd_raw(off)
            if not err:
                self.error(f"read of unmapped offset 0x{off:03x} answered OKAY (0x{v:08x})")
        # lock changes on channels spread over the CHG_MASK words
        chans = [c for c in (0, 3, 31, 32, 63, 64, 100, 127) if c < self.NCH]
        if self.NCH < 32:
            chans = list(range(self.NCH))
        p = ls.prof(k1=65535, lo=2, lp=3)
        n = 12
        for k, c in enumerate(chans):
            i_p, q_p = ls.prompt_sums(rng, n, 1e5 * (k + 1), None)
            self.add_stream(seq_stream(c, sig_reqs(c, i_p, q_p, p, gen=k % 16)))
        # reads under traffic (requests every 8 cycles where the channels allow)
        while any(not s.done for s in self.streams):
            c = chans[int(rng.integers(0, len(chans)))]
            await self.check_reg(lm.R_CH_BASE + lm.R_CH_STRIDE * c + lm.R_CH_LOCK,
                                 f"CH_LOCK {c} under traffic")
        await self.wait_streams()
        await self.check_global_regs()
        mask = self.model.chg_mask
        if mask != sum(1 << c for c in chans):
            self.error(f"test: model CHG_MASK 0x{mask:x}, expected the bits of {chans}")
        # write-one-to-clear with byte strobes: clear byte 0 of each word, then everything
        for j in range(4):
            await self.wr(lm.R_CHG_MASK + 4 * j, 0xFFFF_FFFF, strb=0x1)
        await self.check_global_regs()
        for j in range(4):
            await self.wr(lm.R_CHG_MASK + 4 * j, 0)  # writing 0 clears nothing
        await self.check_global_regs()
        for j in range(4):
            await self.wr(lm.R_CHG_MASK + 4 * j, 0xFFFF_FFFF)
        await self.check_global_regs()
        if self.model.chg_mask:
            self.error("test: CHG_MASK not cleared in the model")
        self.cov("w1c_checked")
        await self.finish()
        self.need_cover(["reg_read_checked", "opt_lock_set", "pess_lock_set"])
