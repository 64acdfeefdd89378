"""Interference registers of the conditioner: reset values of every new register (INTF_STAT
with NN and L of the configuration), read-back of the dynamic and static registers with
reserved bits written as 1, the error answers (MODE 3, K and STEP out of range, a zero
hysteresis count, AVG over 4, MON_INT not a multiple of 32 or out of its range, MON_IDX >= N,
notch offsets of notches the configuration does not have, static writes while the port runs)
each keeping the old value, RO writes ignored with OKAY, INTF_CAUSE not settable by a write,
and CMD.DUMP without effect while the port is disabled."""

import pyuvm

from acg_env.fe_intf_env import FeIntfTestBase, default_static, shift_for
from acg_model import fe as fem
from acg_model import fe_intf as fi


@pyuvm.test()
class FeIntfRegs(FeIntfTestBase):
    SEED = 1301
    WATCHDOG_CYCLES = 60000

    async def body(self):
        nn, npts = self.nn, self.npts
        # reset values
        for off, val in sorted(fi.reset_regs(nn, npts).items()):
            await self.check_reg(off, val, f"reset 0x{off:03x}")
        # notch offsets of notches that do not exist, and the rest of the notch window
        for j in range(nn, 4):
            for k in range(4):
                off = fi.NOTCH_CTRL + fi.NOTCH_STRIDE * j + 4 * k
                await self.rd(off, expect_err=1)
                await self.wr(off, 1, expect_err=1)
        # dynamic registers with reserved bits set
        for off, val, exp in ((fi.ENG_RATIO, 0xFFFF_1234, 0x1234),
                              (fi.REL_RATIO, 0xABCD_0055, 0x0055),
                              (fi.HYST_CNT, 0xFFFF_FFFF, 0x0F0F),
                              (fi.NOTCH_CFG, 0xFFFF_E00C, 0x000C),
                              (fi.NOTCH_CFG, 0x0000_1802, 0x1802)):
            await self.wr(off, val)
            await self.check_reg(off, exp, f"0x{off:03x} after 0x{val:08x}")
        for j in range(nn):
            c = fi.NOTCH_CTRL + fi.NOTCH_STRIDE * j
            await self.wr(c, 0xFFFF_FFF6)  # MODE 2, TRACK 1
            await self.check_reg(c, 0x6, f"NOTCH_CTRL_{j}")
            await self.wr(c + 4, 0x8765_4321 + j)
            await self.check_reg(c + 4, 0x8765_4321 + j, f"NOTCH_FREQ_{j}")
            # MODE 3 is refused and keeps the old value
            await self.wr(c, 0x7, expect_err=1)
            await self.check_reg(c, 0x6, f"NOTCH_CTRL_{j} after MODE 3")
            # NOTCH_STAT, NOTCH_THETA are RO: a write answers OKAY and changes nothing
            await self.wr(c + 8, 0xFFFF_FFFF)
            await self.check_reg(c + 8, 0, f"NOTCH_STAT_{j} after a write")
            await self.wr(c + 12, 0xFFFF_FFFF)
            await self.check_reg(c + 12, 0, f"NOTCH_THETA_{j} after a write")
        # out-of-range fields: err, old value kept
        await self.wr(fi.NOTCH_CFG, 0x0C08)
        for bad in (0x0C01, 0x0C0D, 0x1908, 0x1F0F):
            await self.wr(fi.NOTCH_CFG, bad, expect_err=1)
        await self.check_reg(fi.NOTCH_CFG, 0x0C08, "NOTCH_CFG after refused writes")
        await self.wr(fi.HYST_CNT, 0x0302)
        for bad in (0x0300, 0x0002, 0x0000):
            await self.wr(fi.HYST_CNT, bad, expect_err=1)
        await self.check_reg(fi.HYST_CNT, 0x0302, "HYST_CNT after refused writes")
        await self.wr(fi.MON_CTRL, 0x41)
        await self.check_reg(fi.MON_CTRL, 0x41, "MON_CTRL")
        await self.wr(fi.MON_CTRL, 0x51, expect_err=1)
        await self.check_reg(fi.MON_CTRL, 0x41, "MON_CTRL after AVG 5")
        lo = fi.mon_int_min(npts)
        for good in (lo, (1 << 24) - 32, 0xFF00_0000 | lo):
            await self.wr(fi.MON_INT, good)
            await self.check_reg(fi.MON_INT, good & 0xFF_FFFF, f"MON_INT 0x{good:08x}")
        for bad in (lo - 32, lo + 16, (1 << 24) - 16, 0):
            await self.wr(fi.MON_INT, bad, expect_err=1)
        await self.check_reg(fi.MON_INT, lo, "MON_INT after refused writes")
        await self.wr(fi.MON_IDX, npts - 1)
        await self.check_reg(fi.MON_IDX, npts - 1, "MON_IDX N-1")
        for bad in (npts, 1023):
            if bad < 1024:
                await self.wr(fi.MON_IDX, bad, expect_err=1)
        await self.check_reg(fi.MON_IDX, npts - 1, "MON_IDX after refused writes")
        await self.wr(fi.MON_BIN, 5)  # RO: OKAY (the result RAM is not reset)
        await self.wr(fi.DET_RATIO, 0xFFFF_0123)
        await self.check_reg(fi.DET_RATIO, 0x0123, "DET_RATIO")
        await self.wr(fi.JAM_CTRL, 0xFFFF_FFFF)
        await self.check_reg(fi.JAM_CTRL, 0x000F_0FF1, "JAM_CTRL")
        await self.wr(fi.INTF_MASK, 0xFFFF_FFEA)
        await self.check_reg(fi.INTF_MASK, 0x0A, "INTF_MASK")
        # RO registers ignore writes
        for off in (fi.MON_CNT, fi.MON_RES_CNT, fi.DET_FLOOR, fi.DET_STAT, fi.DET0, fi.JAM_E,
                    fi.JAM_REF, fi.CNT_NSAT, fi.DUMP_CNT):
            await self.wr(off, 0xFFFF_FFFF)
            await self.check_reg(off, 0, f"RO 0x{off:03x} after a write")
        await self.wr(fi.INTF_STAT, 0xFFFF_FFFF)
        await self.check_reg(fi.INTF_STAT, (nn << 16) | (self.lg << 20), "INTF_STAT")
        # INTF_CAUSE is W1C: a write of ones sets nothing
        await self.wr(fi.INTF_CAUSE, 0x1F)
        await self.check_reg(fi.INTF_CAUSE, 0, "INTF_CAUSE after writing ones")
        # CMD.DUMP while disabled: no effect
        await self.wr(fem.CMD, fi.CMD_DUMP)
        await self.check_reg(fi.INTF_STAT, (nn << 16) | (self.lg << 20),
                             "INTF_STAT after DUMP while disabled")
        # static registers are refused while the port runs; dynamic ones are written
        st = default_static(self.cfg_name, 20)
        gain, shift = shift_for(self.cfg_name, st, 2.0)
        dyn = fem.FeDynamic(gain=gain, shift=shift)
        await self.wr(fi.MON_CTRL, 0x20)
        await self.wr(fi.MON_INT, 0x10000)
        await self.wr(fi.DET_RATIO, 0x100)
        await self.wr(fi.JAM_CTRL, 0x0004_0200)
        await self.program(st, dyn)
        await self.enable(st)
        for off, val, old in ((fi.MON_CTRL, 0x21, 0x20), (fi.MON_INT, lo, 0x10000),
                              (fi.DET_RATIO, 0x80, 0x100), (fi.JAM_CTRL, 0x1, 0x0004_0200)):
            await self.wr(off, val, expect_err=1)
            await self.check_reg(off, old, f"static 0x{off:03x} while running")
        await self.wr(fi.ENG_RATIO, 0x0321)
        await self.check_reg(fi.ENG_RATIO, 0x0321, "ENG_RATIO while running")
        await self.wr(fi.MON_IDX, 3)
        await self.check_reg(fi.MON_IDX, 3, "MON_IDX while running")
        await self.disable(st)
        self.logger.info(f"interference registers: reset values, ranges and error answers "
                         f"checked (NN {nn}, N {npts})")
