"""Top level: interrupt registers and outputs.

IRQ_SET (W1S) sets status bits, only the defined ones (mask 0xFFFF_01F1), and reads 0;
IRQ_STATUS is write-one-to-clear with byte strobes (a strobed-off byte clears nothing);
IRQ_PENDING = IRQ_STATUS AND IRQ_ENABLE; IRQ_LINES and the irq outputs follow the documented
functions of IRQ_PENDING (JOB_DONE bit 0, RING_THRESH OR of [7:4], LOCK_CHANGE bit 8, ERROR
OR of the bits in 0xFFFF_0000). Random sequences of set, clear and enable writes are checked
against a Python model after every write.
"""

import pyuvm

from acg_env.regs_env import (A_IRQ_ENABLE, A_IRQ_LINES, A_IRQ_PENDING, A_IRQ_SET,
                              A_IRQ_STATUS, IRQ_DEFINED, RegsTestBase, irq_lines)


@pyuvm.test()
class RegsIrq(RegsTestBase):
    SEED = 303

    async def check_model(self, status, enable, what):
        await self.expect_read(A_IRQ_STATUS, status, f"IRQ_STATUS {what}")
        await self.expect_read(A_IRQ_ENABLE, enable, f"IRQ_ENABLE {what}")
        await self.expect_read(A_IRQ_PENDING, status & enable, f"IRQ_PENDING {what}")
        lines = irq_lines(status & enable)
        await self.expect_read(A_IRQ_LINES, lines, f"IRQ_LINES {what}")
        await self.cycles(2)
        if int(self.dut.irq.value) != lines:
            self.error(f"irq outputs 0b{int(self.dut.irq.value):04b}, expected 0b{lines:04b} "
                       f"({what})")

    async def body(self):
        rng = self.rng
        status, enable = 0, 0
        await self.expect_write(A_IRQ_SET, 0xFFFF_FFFF, "IRQ_SET all")
        status = IRQ_DEFINED
        await self.expect_read(A_IRQ_SET, 0, "IRQ_SET reads 0")
        await self.check_model(status, enable, "after setting all, none enabled")
        await self.expect_write(A_IRQ_ENABLE, 0xFFFF_FFFF, "IRQ_ENABLE all")
        enable = IRQ_DEFINED
        await self.check_model(status, enable, "all set and enabled")
        await self.expect_write(A_IRQ_STATUS, 0xFFFF_FFFF, "W1C all")
        status = 0
        await self.check_model(status, enable, "after clearing all")
        # one line at a time
        for bit in (0, 4, 5, 6, 7, 8, 16, 19, 20, 23, 24, 25, 26, 27):
            await self.expect_write(A_IRQ_SET, 1 << bit, f"IRQ_SET bit {bit}")
            await self.check_model(1 << bit, enable, f"bit {bit} set")
            await self.expect_write(A_IRQ_STATUS, 1 << bit, f"W1C bit {bit}")
            await self.check_model(0, enable, f"bit {bit} cleared")
        # random sequences with byte strobes
        for k in range(40):
            op = int(rng.integers(0, 3))
            v = int(rng.integers(0, 2 ** 32))
            strb = int(rng.integers(1, 16))
            mask = sum(0xFF << 8 * b for b in range(4) if (strb >> b) & 1)
            lanes = [b for b in range(4) if (strb >> b) & 1]
            lo, hi = min(lanes), max(lanes)
            bmask = sum(0xFF << 8 * b for b in range(lo, hi + 1))
            data = bytes((v >> 8 * b) & 0xFF for b in range(lo, hi + 1))
            addr = (A_IRQ_SET, A_IRQ_STATUS, A_IRQ_ENABLE)[op]
            rsp = await self.axil.master.write(addr + lo, data)
            if int(rsp.resp):
                self.error(f"interrupt register write answered {int(rsp.resp)}")
            del mask
            if op == 0:
                status |= v & bmask & IRQ_DEFINED
            elif op == 1:
                status &= ~(v & bmask)
            else:
                enable = (enable & ~bmask) | (v & bmask & IRQ_DEFINED)
            await self.check_model(status, enable, f"step {k}")
        await self.check_axil_counts()
