"""Locked entries and the full ring: under JQ_CTRL.HOLD every entry is submitted; JQ_STATUS.FULL
reads 1 and the pending count is JQ_DEPTH; any further submit or descriptor write answers err
(JQ_REFUSED counts it) and leaves the entry unchanged (words read back). Writes to a RUNNING
descriptor (the engine holds the job) answer err (cp_jobq_write_running); the job delivered is
the one submitted; JQ_STATUS names the running entry and JOB_ID. Also reserved bits read back
as 0 and byte-strobed writes of a free entry."""

import pyuvm

from acg_env.jobq_env import JobqTestBase
from acg_model import jobq as jm

MASK32 = (1 << 32) - 1


@pyuvm.test()
class JobqLocked(JobqTestBase):
    SEED = 7303
    WATCHDOG_CYCLES = 200000

    async def readback(self, e):
        for w in range(16):
            v = await self.rd(jm.desc_addr(e, w))
            exp = self.model.read(e, w)
            if w == 15:
                v &= 0xF3
            if v != exp:
                self.error(f"entry {e} word {w} reads 0x{v:08x}, expected 0x{exp:08x}")

    async def scenario(self):
        rng = self.rng
        g = jm.GLB_BASE
        # byte-strobed writes and reserved bits of a free entry
        for w in range(15):
            for _ in range(2):
                v = int(rng.integers(0, 1 << 32))
                strb = int(rng.integers(1, 16))
                if w == 0:
                    v &= ~1
                self.model.write(1, w, v, strb)
                await self.wr(jm.desc_addr(1, w), v, strb)
        await self.readback(1)
        # full ring
        await self.wr(g + jm.GLB_CTRL, 1)
        self.model.hold = 1
        for e in range(self.D):
            await self.submit(e)
        st = await self.rd(g + jm.GLB_STATUS)
        if not st >> 1 & 1 or (st >> 24 & 0x1F) != self.D:
            self.error(f"JQ_STATUS 0x{st:08x} with a full ring (FULL, pending {self.D})")
        for _ in range(3 * self.D):
            e = int(rng.integers(0, self.D))
            w = int(rng.integers(0, 16))
            v = int(rng.integers(0, 1 << 32)) | (1 if w == 0 else 0)
            exp = self.model.write(e, w, v)
            if exp != 1:
                self.error("model: full ring write not refused")
            await self.wr(jm.desc_addr(e, w), v, exp_err=1)
        await self.readback(int(rng.integers(0, self.D)))
        await self.check_globals()
        await self.wr(g + jm.GLB_CTRL, 0)
        self.model.hold = 0
        await self.wait_idle()
        st = await self.rd(g + jm.GLB_STATUS)
        if st & 0x3:
            self.error(f"JQ_STATUS 0x{st:08x} after the ring drained")
        # writes to the RUNNING entry
        for _ in range(4):
            self.engine_hold = True
            e = int(rng.choice(self.free_entries()))
            words = await self.submit(e)
            for _ in range(2000):
                await self.wait_cycles(1)
                if self.run is not None:
                    break
            for _ in range(6):
                w = int(rng.integers(0, 16))
                exp = self.model.write(e, w, int(rng.integers(0, 1 << 32)))
                if exp:
                    self.cov("cp_jobq_write_running")
                await self.wr(jm.desc_addr(e, w), int(rng.integers(0, 1 << 32)), exp_err=exp)
            st = await self.rd(g + jm.GLB_STATUS)
            exp_st = 1 | e << 8 | jm.bits(words[0], 16, 8) << 16
            if st & 0x1FFFFF01 != exp_st:
                self.error(f"JQ_STATUS 0x{st:08x} while entry {e} runs: BUSY, ENTRY, JOB_ID, "
                           f"pending 0 expected (0x{exp_st:08x})")
            s15 = await self.rd(jm.desc_addr(e, 15))
            if s15 & 3 != jm.RUNNING:
                self.error(f"entry {e} word 15 0x{s15:x} while running")
            self.engine_hold = False
            await self.wait_idle()
        await self.check_globals()
        await self.check_states()
        self.require_cover(["cp_jobq_write_running"])
