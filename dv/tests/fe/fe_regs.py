"""Register rules of the conditioner (fe.rst section 12): reset values, response timing (next
cycle; coefficient accesses in the third cycle), unmapped offsets and out-of-range values
answered with err and no change, reserved bits, byte strobes, read-only and write-only
registers, static registers and coefficients refused while the port runs, CTRL static bits
ignored while running, FMT2 read-only in the 2-bit configuration, APPLY without effect while
disabled.
"""

import pyuvm

from acg_env.fe_env import FeTestBase
from acg_model import fe as fem
from fe.fe_reset import reset_values


@pyuvm.test()
class FeRegisters(FeTestBase):
    SEED = 909
    WATCHDOG_CYCLES = 40000

    async def body(self):
        cfg = self.cfg
        p = self.P
        small = cfg["smp_bits"] == 2
        for off, val in reset_values(cfg).items():
            await self.check_reg(off, val, f"reset value 0x{off:03x}")
            if self.fe_reg.last_wait != 1:
                self.error(f"read 0x{off:03x} answered after {self.fe_reg.last_wait} cycles")
        # Unmapped offsets (0x054 .. 0x0B4 and 0x180 .. 0x1BF are the interference registers:
        # the first offsets after each range stand in their place).
        bad = [0x038, 0x03C, 0x0B8, 0x0FC, 0x1C0, 0x7FC]
        if p < 16:
            bad += [fem.COEF + 4 * p, fem.COEF + 0x40 * 31 + 4 * 15]
        for off in bad:
            await self.rd(off, expect_err=1)
            await self.wr(off, 0xFFFF_FFFF, expect_err=1)
        # Reserved bits and field widths.
        for off, mask in ((fem.NCO_FREQ, 0xFFFF_FFFF), (fem.BLANK_THR, 0x3FF),
                          (fem.BLANK_EXT, 0xFFFF), (fem.GAIN, 0x1FFF)):
            await self.wr(off, 0xFFFF_FFFF)
            await self.check_reg(off, mask, f"0x{off:03x} written with all ones")
        # Byte strobes: only byte 1 of GAIN (SHIFT) changes.
        await self.wr(fem.GAIN, 0x0000_0000)
        await self.wr(fem.GAIN, 0x0000_0A55, wstrb=0x2)
        await self.check_reg(fem.GAIN, 0x0000_0A00, "GAIN after a byte-1 write")
        await self.wr(fem.NCO_FREQ, 0x1122_3344)
        await self.wr(fem.NCO_FREQ, 0xAABB_CCDD, wstrb=0x9)
        await self.check_reg(fem.NCO_FREQ, 0xAA22_33DD, "NCO_FREQ after a byte 0 + 3 write")
        # Out-of-range values keep the old value.
        await self.wr(fem.DECIM, 9)
        for v in (3, cfg["fe_max_decim"] + 1, 0, 0x100 | 9, 0x8000_0004):
            await self.wr(fem.DECIM, v, expect_err=1)
        await self.check_reg(fem.DECIM, 9, "DECIM after refused writes")
        await self.wr(fem.DECIM, cfg["fe_max_decim"])
        await self.check_reg(fem.DECIM, cfg["fe_max_decim"], "DECIM at its maximum")
        await self.wr(fem.BLANK_WIN, 5, expect_err=1)
        await self.wr(fem.BLANK_WIN, 0)
        await self.check_reg(fem.BLANK_WIN, 0, "BLANK_WIN")
        for off in (fem.AGC_IN_WIN, fem.AGC_OUT_WIN):
            await self.wr(off, 0, expect_err=1)
            await self.wr(off, 0x1_0001, expect_err=1)
            await self.wr(off, 0xFFFF)
            await self.check_reg(off, 0xFFFF, f"0x{off:03x}")
        # Read-only and write-only registers.
        await self.wr(fem.STATUS, 0xFFFF_FFFF)
        await self.check_reg(fem.STATUS, reset_values(cfg)[fem.STATUS], "STATUS after a write")
        await self.wr(fem.CNT_WORD, 0x55)
        await self.check_reg(fem.CNT_WORD, 0, "CNT_WORD after a write")
        await self.wr(fem.CMD, fem.CMD_APPLY)
        await self.check_reg(fem.CMD, 0, "CMD reads 0")
        st_val = await self.rd(fem.STATUS)
        if st_val & fem.STATUS_APPLY_BUSY:
            self.error("APPLY while disabled set APPLY_BUSY")
        # Coefficient window: 12-bit, sign-extended, third-cycle response.
        await self.wr(fem.COEF + 0x40 * 3 + 4 * (p - 1), 0x0000_0801)
        if self.fe_reg.last_wait != 2:
            self.error(f"COEF write answered after {self.fe_reg.last_wait} cycles")
        await self.check_reg(fem.COEF + 0x40 * 3 + 4 * (p - 1), 0xFFFF_F801, "COEF sign")
        await self.wr(fem.COEF + 0x40 * 31, 0x0000_07FF)
        await self.wr(fem.COEF + 0x40 * 31, 0x0000_1200, wstrb=0x2)
        await self.check_reg(fem.COEF + 0x40 * 31, 0x0000_02FF, "COEF byte-1 write")
        # FMT2 is read-only 1 in the 2-bit configuration.
        await self.wr(fem.CTRL, 0)
        await self.check_reg(fem.CTRL, 0x2 if small else 0, "CTRL after writing 0")
        # While the port runs: static registers and coefficients refused, CTRL writes EN only.
        await self.wr(fem.DECIM, 4)
        await self.wr(fem.CTRL, fem.CTRL_EN | fem.CTRL_MIX_EN)
        exp_ctrl = fem.CTRL_EN | fem.CTRL_MIX_EN | (fem.CTRL_FMT2 if small else 0)
        await self.check_reg(fem.CTRL, exp_ctrl, "CTRL running")
        await self.check_reg(fem.STATUS, reset_values(cfg)[fem.STATUS] | fem.STATUS_RUN,
                             "STATUS running")
        for off, v in ((fem.DECIM, 8), (fem.BLANK_WIN, 2), (fem.AGC_IN_WIN, 5),
                       (fem.AGC_OUT_WIN, 5), (fem.COEF, 1)):
            await self.wr(off, v, expect_err=1)
        await self.rd(fem.COEF, expect_err=1)
        await self.check_reg(fem.DECIM, 4, "DECIM after a refused write while running")
        await self.wr(fem.CTRL, fem.CTRL_EN | fem.CTRL_BLANK_EN)
        await self.check_reg(fem.CTRL, exp_ctrl, "CTRL static bits while running")
        await self.wr(fem.NCO_FREQ, 0x0BAD_F00D)
        await self.check_reg(fem.NCO_FREQ, 0x0BAD_F00D, "dynamic register while running")
        # The stopping write (EN = 1 before it) writes EN only: MIX_EN stays, BLANK_EN is
        # ignored.
        await self.wr(fem.CTRL, fem.CTRL_BLANK_EN)
        await self.check_reg(fem.CTRL, fem.CTRL_MIX_EN | (fem.CTRL_FMT2 if small else 0),
                             "CTRL after the stop")
