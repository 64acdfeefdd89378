"""Top level: SLVERR for addresses that map to nothing, in every domain, and for a domain
held in reset.

Bus domain: unmapped offsets of the global and interrupt blocks, the gaps 0x00200 and
0x02000 - 0x0FFFF, and an unmapped DMA offset. Sample domain: an unmapped front-end offset,
ports beyond the configuration, the gap 0x14000 - 0x17FFF, an unmapped time-base offset and
the gap above 0x19000. Core domain: an unmapped sample-buffer offset, an unmapped
snapshot-capture offset (0x21FFC), the gap 0x22000 - 0x3FFFF, band blocks beyond the
configuration, the gaps 0x49000 and 0xA0000 - 0xFFFFF. Each read must
answer SLVERR with RDATA = 0, each write SLVERR, and a write must change nothing (SCRATCH and
a front-end register keep their values). Then the core and the sample domain are each held in
reset: their registers answer SLVERR (no hang), and after release they answer normally.
"""

import pyuvm

from acg_env.regs_env import (A_SCRATCH, FE_BASE, FE_DECIM, FE_STRIDE, SB_BAND,
                              SB_BAND_STRIDE, SB_BASE, SB_CONFIG, SB_CONFIG_DOC, SLVERR,
                              RegsTestBase)


@pyuvm.test()
class RegsErrors(RegsTestBase):
    SEED = 304

    def unmapped(self):
        p = self.p
        bus = [0x00030, 0x000FC, 0x00114, 0x001FC, 0x00200, 0x00FFC, 0x01008, 0x01FFC,
               0x02000, 0x0FFFC]
        # front end: 0x054 .. 0x0B4 and 0x180 .. 0x1BF hold the interference registers (front-end
        # chapter, 12.2), so the probes are the first offsets after those ranges
        smp = [FE_BASE + 0x0B8, FE_BASE + 0x0FC, FE_BASE + 0x1C0, 0x14000, 0x17FFC, 0x18014,
               0x18FFC, 0x19000, 0x1FFFC]
        smp += [FE_BASE + FE_STRIDE * q for q in range(p["ports"], 4)]
        core = [SB_BASE + 0x00C, SB_BASE + 0x1FFC, SB_BASE + 0x2000, SB_BASE + 0x1FFFC, 0x49000,
                0x5FFFC, 0xA0000, 0xFFFFC]
        core += [SB_BASE + SB_BAND + SB_BAND_STRIDE * b for b in range(p["ports"], 4)]
        core += [SB_BASE + SB_BAND + 0x24]
        return [("bus", a) for a in bus] + [("sample", a) for a in smp] + \
            [("core", a) for a in core]

    async def body(self):
        await self.expect_write(A_SCRATCH, 0xA5A5_5A5A, "SCRATCH")
        await self.expect_write(FE_BASE + FE_DECIM, 9, "DECIM")
        for dom, addr in self.unmapped():
            await self.expect_read(addr, 0, f"{dom} unmapped read", resp=SLVERR)
            await self.expect_write(addr, 0xFFFF_FFFF, f"{dom} unmapped write", resp=SLVERR)
        await self.expect_read(A_SCRATCH, 0xA5A5_5A5A, "SCRATCH after unmapped writes")
        await self.expect_read(FE_BASE + FE_DECIM, 9, "DECIM after unmapped writes")

        # a domain held in reset answers SLVERR; after release it answers again
        for dom, rst, addr, val in (("core", "rst_core_n", SB_BASE + SB_CONFIG,
                                     SB_CONFIG_DOC[self.cfg]),
                                    ("sample", "rst_smp_n", FE_BASE + FE_DECIM, 4)):
            getattr(self.dut, rst).value = 0
            await self.cycles(40)
            for _ in range(3):
                await self.expect_read(addr, 0, f"{dom} domain in reset", resp=SLVERR)
                await self.expect_write(addr, 5, f"{dom} domain in reset", resp=SLVERR)
            getattr(self.dut, rst).value = 1
            await self.cycles(100)
            await self.expect_read(addr, val, f"{dom} domain after reset")
        await self.expect_read(A_SCRATCH, 0xA5A5_5A5A, "SCRATCH kept over domain resets")
        await self.check_axil_counts()
