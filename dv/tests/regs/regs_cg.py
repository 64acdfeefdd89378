"""Top level: register accesses to clock-gated units, test mode and the reset hold of CG_EN.

Register map (CG_EN, accesses to a gated unit) and power chapter (Clock gates): with a unit's
CG_EN bit at 0 every access to its range answers SLVERR with RDATA = 0 and a write changes
nothing (FE 0x10000 - 0x17FFF, SBUF 0x20000 - 0x3FFFF, ACQ 0x70000 - 0x7FFFF, TRK 0x90000 -
0x9FFFF, DMA 0x01000 - 0x01FFF); units that are never gated (global registers, time base,
channel windows, scheduler, memory-code RAM) still answer OKAY; no access hangs. Each bit is
gated alone and then all together; in each setting the gate outputs in acg_top are sampled
just after each edge of their free clock: a gate whose bit is 0 delivers no clock pulse, the
others one per cycle. Test mode with CG_EN = 0 opens every gate and passes every access. A reset of
the core domain sets CG_EN bits [6:1] back to 1 and a reset of the sample domain bit 0;
afterwards every unit answers with its reset values. CG_STATUS (the DMA's gates' state) reads
3 with CG_EN.DMA = 1 and 0 once the idle DMA's gates have closed with CG_EN.DMA = 0 (power
chapter, DMA gate), also in test mode (it shows the functional enables). Cover point:
cp_cg_gated_access.
"""

import pyuvm
from cocotb.triggers import RisingEdge, Timer

from acg_env.regs_env import (A_CG_EN, A_CG_STATUS, A_DMA_INFO, A_SCRATCH, FE_BASE, FE_DECIM, FE_STRIDE,
                              OKAY, SB_BASE, SB_CONFIG, SB_CONFIG_DOC, SLVERR, TB_BASE,
                              TB_TIME_LO, RegsTestBase)
from acg_model import jobq as jm
from acg_model import top as tm

CGB_FE, CGB_SBUF, CGB_LANE0, CGB_LANE1, CGB_ACQ, CGB_TRK, CGB_DMA = range(7)
CG_ALL = 0x7F
TRK_PCTRL = 0x90080
JQ_CTRL = jm.GLB_BASE + jm.GLB_CTRL


@pyuvm.test()
class RegsCg(RegsTestBase):
    SEED = 307

    def gated_regs(self):
        """(bit, name, address, reset value, RW value or None) of each gated unit's register
        (values from the unit chapters)."""
        p = self.p
        stage = p["stage_beats"]
        dma_info = (8 << 24) | (min(32, stage) << 16) | stage
        regs = [(CGB_FE, f"FE port {q} DECIM", FE_BASE + FE_STRIDE * q + FE_DECIM, 4, 7)
                for q in range(p["ports"])]
        regs += [(CGB_SBUF, "SBUF_CONFIG", SB_BASE + SB_CONFIG, SB_CONFIG_DOC[self.cfg], None),
                 (CGB_ACQ, "JQ_CTRL", JQ_CTRL, 0, 1),
                 (CGB_TRK, "PCTRL", TRK_PCTRL, 1, 0),
                 (CGB_DMA, "DMA_INFO", A_DMA_INFO, dma_info, None)]
        return regs

    def gates(self):
        """(CG_EN bit, free clock, gate output name, index or None) of every gate cell."""
        g = [(CGB_FE, "clk_smp", "clk_fe_g", q) for q in range(self.p["ports"])]
        g += [(CGB_LANE0 + l, "clk_core", "clk_lane_g", l) for l in range(self.p["lanes"])]
        g += [(CGB_SBUF, "clk_core", "clk_sbuf_g", None), (CGB_ACQ, "clk_core", "clk_acq_g", None),
              (CGB_ACQ, "clk_core", "clk_jobq_g", None), (CGB_TRK, "clk_core", "clk_trk_g", None),
              (CGB_DMA, "clk_core", "clk_dma_core_g", None),
              (CGB_DMA, "clk_bus", "clk_dma_bus_g", None)]
        return g

    async def check_clocks(self, cg, what, n=16):
        """Each gate output is high just after the edges of its free clock if and only if its
        bit is set (or test mode is on)."""
        await self.cycles(12)
        top = self.dut.u_top
        for bit, clk, name, idx in self.gates():
            highs = 0
            for _ in range(n):
                await RisingEdge(getattr(self.dut, clk))
                await Timer(100, unit="ps")
                v = int(getattr(top, name).value)
                highs += (v >> idx) & 1 if idx is not None else v & 1
            want = n if (cg >> bit) & 1 else 0
            if highs != want:
                self.error(f"{what}: gate {name}{'' if idx is None else f'[{idx}]'} high after "
                           f"{highs} of {n} edges of {clk}, expected {want}")

    async def check_status(self, cg, what):
        """CG_STATUS after the gates have settled: both DMA gates open with CG_EN.DMA = 1,
        both closed with CG_EN.DMA = 0 (the DMA idle in this test)."""
        await self.expect_read(A_CG_STATUS, 3 if (cg >> CGB_DMA) & 1 else 0,
                               f"{what}: CG_STATUS")

    async def ungated_ok(self, what):
        """Never-gated units answer OKAY."""
        await self.expect_read(A_SCRATCH, 0x0C0C_A5A5, f"{what}: SCRATCH")
        _, r = await self.axil.read32(TB_BASE + TB_TIME_LO)
        if r != OKAY:
            self.error(f"{what}: time base read resp {r}")
        for addr, name in ((tm.chan_addr(0, tm.CH_STATUS), "channel 0 STATUS"),
                           (tm.SCHED_BASE, "scheduler"), (tm.CODE_RAM_BASE, "code RAM")):
            _, r = await self.axil.read32(addr)
            if r != OKAY:
                self.error(f"{what}: {name} (0x{addr:05x}) read resp {r}")

    async def check_gated(self, cg, regs, what):
        """Every register reads its value if its unit is clocked, else SLVERR with 0; writes
        to gated units answer SLVERR and change nothing."""
        n = 0
        for bit, name, addr, val, rw in regs:
            if (cg >> bit) & 1:
                await self.expect_read(addr, val, f"{what}: {name} clocked")
            else:
                await self.expect_read(addr, 0, f"{what}: {name} gated", resp=SLVERR)
                if rw is not None:
                    await self.expect_write(addr, rw, f"{what}: {name} gated", resp=SLVERR)
                n += 1
        return n

    async def body(self):
        regs = self.gated_regs()
        await self.expect_write(A_SCRATCH, 0x0C0C_A5A5, "SCRATCH")
        gated = 0
        for bit in (CGB_FE, CGB_SBUF, CGB_LANE0, CGB_LANE1, CGB_ACQ, CGB_TRK, CGB_DMA):
            cg = CG_ALL & ~(1 << bit)
            await self.expect_write(A_CG_EN, cg, "CG_EN")
            await self.expect_read(A_CG_EN, cg, "CG_EN")
            gated += await self.check_gated(cg, regs, f"CG_EN 0x{cg:02x}")
            await self.ungated_ok(f"CG_EN 0x{cg:02x}")
            await self.check_clocks(cg, f"CG_EN 0x{cg:02x}")
            await self.check_status(cg, f"CG_EN 0x{cg:02x}")
        await self.expect_write(A_CG_EN, 0, "CG_EN")
        await self.check_clocks(0, "CG_EN 0")
        await self.check_status(0, "CG_EN 0")
        gated += await self.check_gated(0, regs, "CG_EN 0")
        await self.ungated_ok("CG_EN 0")

        # test mode forces every gate open: every access reaches its unit
        self.dut.test_mode.value = 1
        await self.cycles(4)
        await self.check_clocks(CG_ALL, "test mode, CG_EN 0")
        await self.check_status(0, "test mode, CG_EN 0")
        await self.check_gated(CG_ALL, regs, "test mode, CG_EN 0")
        self.dut.test_mode.value = 0
        await self.cycles(4)
        await self.check_gated(0, regs, "test mode off, CG_EN 0")

        # clocked again: the writes to gated units changed nothing
        await self.expect_write(A_CG_EN, CG_ALL, "CG_EN")
        await self.check_clocks(CG_ALL, "CG_EN 0x7F")
        await self.check_status(CG_ALL, "CG_EN 0x7F")
        await self.check_gated(CG_ALL, regs, "CG_EN 0x7F")

        # a domain reset sets its CG_EN bits back to 1
        for rst, bits in (("rst_core_n", 0x7E), ("rst_smp_n", 0x01)):
            await self.expect_write(A_CG_EN, 0, "CG_EN")
            getattr(self.dut, rst).value = 0
            await self.cycles(40)
            getattr(self.dut, rst).value = 1
            await self.cycles(100)
            await self.expect_read(A_CG_EN, bits, f"CG_EN after {rst}")
        await self.expect_write(A_CG_EN, CG_ALL, "CG_EN")
        await self.check_gated(CG_ALL, regs, "after the domain resets")
        await self.ungated_ok("after the domain resets")
        await self.check_axil_counts()
        if gated == 0:
            self.error("cover point cp_cg_gated_access: no gated access")
        self.logger.info(f"cover points: cp_cg_gated_access {gated}")
