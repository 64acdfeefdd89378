"""Engine registers: ACQ_INFO of the configuration, the reset value of every register, write
and read back of ACQ_CAR_AID [23:0] and of every ACQ_GRP_L2 g (1 <= g < S: [13:0] INIT,
[29:16] OUT) and of ACQ_SEC_CODE 0 .. 3 (all 32 bits), err = 1 for offsets that map to nothing (including ACQ_GRP_L2 0 and S), and
ACQ_STATUS idle."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_model import acq as am

BASE = am.ACQ_BASE


@pyuvm.test()
class AcqRegs(AcqTestBase):
    SEED = 7101
    WATCHDOG_CYCLES = 60000

    async def run_test(self):
        rng = self.rng
        info = await self.rd(BASE + am.ACQ_INFO)
        exp = am.acq_info(self.hw)
        if info != exp:
            self.error(f"ACQ_INFO 0x{info:08x}, expected 0x{exp:08x}")
        for off, e, mask in ((am.ACQ_STATUS, 0, 0xFFFFFFFF), (am.ACQ_CAR_AID, am.CAR_AID_RESET,
                                                              0xFFFFFF),
                             (am.ACQ_JOBS, 0, 0xFFFFFFFF), (am.ACQ_CYC_BUSY, 0, 0xFFFFFFFF),
                             (am.ACQ_CYC_JOB, 0, 0xFFFFFFFF), (am.ACQ_CYC_WAIT, 0, 0xFFFFFFFF)):
            v = await self.rd(BASE + off)
            if v & mask != e:
                self.error(f"register 0x{off:03x} after reset 0x{v:x}, expected 0x{e:x}")
        for g in range(1, self.S):
            v = await self.rd(BASE + am.ACQ_GRP_L2 + 4 * g)
            if v & 0x3FFF3FFF != 0:
                self.error(f"ACQ_GRP_L2 {g} after reset 0x{v:x}, expected 0")
        for w in range(4):
            v = await self.rd(BASE + am.ACQ_SEC_CODE + 4 * w)
            if v != 0:
                self.error(f"ACQ_SEC_CODE {w} after reset 0x{v:x}, expected 0")
        # write and read back
        aid = int(rng.integers(0, 1 << 32))
        await self.wr(BASE + am.ACQ_CAR_AID, aid)
        v = await self.rd(BASE + am.ACQ_CAR_AID)
        if v & 0xFFFFFF != aid & 0xFFFFFF:
            self.error(f"ACQ_CAR_AID reads 0x{v:x}, wrote 0x{aid:x} ([23:0] kept)")
        vals = {}
        for g in range(1, self.S):
            vals[g] = int(rng.integers(0, 1 << 32))
            await self.wr(BASE + am.ACQ_GRP_L2 + 4 * g, vals[g])
        for g in range(1, self.S):
            v = await self.rd(BASE + am.ACQ_GRP_L2 + 4 * g)
            if v & 0x3FFF3FFF != vals[g] & 0x3FFF3FFF:
                self.error(f"ACQ_GRP_L2 {g} reads 0x{v:x}, wrote 0x{vals[g]:x}")
        secv = [int(rng.integers(0, 1 << 32)) for _ in range(4)]
        for w in range(4):
            await self.wr(BASE + am.ACQ_SEC_CODE + 4 * w, secv[w])
        for w in range(4):
            v = await self.rd(BASE + am.ACQ_SEC_CODE + 4 * w)
            if v != secv[w]:
                self.error(f"ACQ_SEC_CODE {w} reads 0x{v:x}, wrote 0x{secv[w]:x}")
        # unmapped offsets
        for off in (0x00C, 0x020, 0x03C, 0x050, 0x0FC, am.ACQ_GRP_L2, am.ACQ_GRP_L2 + 4 * self.S, 0x400,
                    0x7FFC):
            for write in (False, True):
                _, err = await self.reg.access(BASE + off, write, 0x1234)
                if not err:
                    self.error(f"{'write' if write else 'read'} of unmapped offset 0x{off:03x} "
                               f"answered err = 0")
        v = await self.rd(BASE + am.ACQ_STATUS)
        if v & 0xF:
            self.error(f"ACQ_STATUS 0x{v:x} while idle (BUSY/WAIT/SEARCH/VERIFY set)")
