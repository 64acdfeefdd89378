"""Engine registers: ACQ_INFO of the configuration, the reset value of every register, write
and read back of ACQ_CAR_AID [23:0] and of every ACQ_GRP_L2 g (1 <= g < S: [13:0] INIT,
[29:16] OUT), of ACQ_SEC_CODE 0 .. 3 (all 32 bits) and its alias ACQ_SEC_CODE 0 w at 0x200 +
4 w (one storage: a write at either address reads back at both), of every ACQ_SEC_CODE g w
(0x200 + 16 g + 4 w, g < S) and ACQ_SEC_CFG g (1 <= g < S: [6:0] SEC_LEN, [14:8] SEC_START),
of ACQ_PEAK_CFG ([2:0] ZC, [9:8] ZB, reset 0x102) and ACQ_PEAK_FLOOR (all 32 bits, reset 0),
ACQ_SRCH_STALL reset 0, err = 1 for offsets that map to nothing (including ACQ_GRP_L2 0 and
S, ACQ_SEC_CFG 0 and S, ACQ_SEC_CODE S 0), and ACQ_STATUS idle."""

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
                             (am.ACQ_CYC_JOB, 0, 0xFFFFFFFF), (am.ACQ_CYC_WAIT, 0, 0xFFFFFFFF),
                             (am.ACQ_SRCH_STALL, 0, 0xFFFFFFFF),
                             (am.ACQ_PEAK_CFG, am.PEAK_CFG_RESET, 0x307),
                             (am.ACQ_PEAK_FLOOR, 0, 0xFFFFFFFF)):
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
        for g in range(self.S):
            for w in range(4):
                v = await self.rd(BASE + am.ACQ_SEC_CODE_G + 16 * g + 4 * w)
                if v != 0:
                    self.error(f"ACQ_SEC_CODE {g} {w} after reset 0x{v:x}, expected 0")
        for g in range(1, self.S):
            v = await self.rd(BASE + am.ACQ_SEC_CFG + 4 * g)
            if v & 0x7F7F != 0:
                self.error(f"ACQ_SEC_CFG {g} after reset 0x{v:x}, expected 0")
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
        # the group 0 alias: 0x040 + 4 w and 0x200 + 4 w are one storage
        for w in range(4):
            v = await self.rd(BASE + am.ACQ_SEC_CODE_G + 4 * w)
            if v != secv[w]:
                self.error(f"ACQ_SEC_CODE 0 {w} (0x{0x200 + 4 * w:03x}) reads 0x{v:x}, "
                           f"0x{secv[w]:x} written at 0x{0x40 + 4 * w:03x}")
        gsec = {(g, w): int(rng.integers(0, 1 << 32)) for g in range(self.S) for w in range(4)}
        for (g, w), x in gsec.items():
            await self.wr(BASE + am.ACQ_SEC_CODE_G + 16 * g + 4 * w, x)
        for (g, w), x in gsec.items():
            v = await self.rd(BASE + am.ACQ_SEC_CODE_G + 16 * g + 4 * w)
            if v != x:
                self.error(f"ACQ_SEC_CODE {g} {w} reads 0x{v:x}, wrote 0x{x:x}")
        for w in range(4):
            v = await self.rd(BASE + am.ACQ_SEC_CODE + 4 * w)
            if v != gsec[(0, w)]:
                self.error(f"ACQ_SEC_CODE {w} (0x{0x40 + 4 * w:03x}) reads 0x{v:x}, "
                           f"0x{gsec[(0, w)]:x} written at 0x{0x200 + 4 * w:03x}")
        cfgv = {g: int(rng.integers(0, 1 << 32)) for g in range(1, self.S)}
        for g, x in cfgv.items():
            await self.wr(BASE + am.ACQ_SEC_CFG + 4 * g, x)
        for g, x in cfgv.items():
            v = await self.rd(BASE + am.ACQ_SEC_CFG + 4 * g)
            if v & 0x7F7F != x & 0x7F7F:
                self.error(f"ACQ_SEC_CFG {g} reads 0x{v:x}, wrote 0x{x:x} ([6:0], [14:8] kept)")
        for off, mask in ((am.ACQ_PEAK_CFG, 0x307), (am.ACQ_PEAK_FLOOR, 0xFFFFFFFF)):
            x = int(rng.integers(0, 1 << 32))
            await self.wr(BASE + off, x)
            v = await self.rd(BASE + off)
            if v & mask != x & mask:
                self.error(f"register 0x{off:03x} reads 0x{v:x}, wrote 0x{x:x} (mask 0x{mask:x})")
        # back to the reset values (later modules of this run start from reset anyway)
        await self.wr(BASE + am.ACQ_PEAK_CFG, am.PEAK_CFG_RESET)
        await self.wr(BASE + am.ACQ_PEAK_FLOOR, 0)
        # unmapped offsets
        for off in (0x00C, 0x030, 0x03C, 0x050, 0x0FC, am.ACQ_GRP_L2, am.ACQ_GRP_L2 + 4 * self.S,
                    am.ACQ_SEC_CFG, am.ACQ_SEC_CFG + 4 * self.S,
                    am.ACQ_SEC_CODE_G + 16 * self.S, 0x400, 0x7FFC):
            for write in (False, True):
                _, err = await self.reg.access(BASE + off, write, 0x1234)
                if not err:
                    self.error(f"{'write' if write else 'read'} of unmapped offset 0x{off:03x} "
                               f"answered err = 0")
        v = await self.rd(BASE + am.ACQ_STATUS)
        if v & 0xF:
            self.error(f"ACQ_STATUS 0x{v:x} while idle (BUSY/WAIT/SEARCH/VERIFY set)")
