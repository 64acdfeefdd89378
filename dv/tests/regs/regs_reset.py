"""Top level: reset values of registers in all three domains, through AXI4-Lite.

Expected values are those the register map and the unit chapters document: ID, VERSION,
CONFIG_ID (computed here from its field table and compared with the documented constant),
SCRATCH, CG_EN, QCH_STATUS, QCH_DENY_COUNT, QCH_CTRL, QCH_TMO, QCH_ACC_COUNT, QCH_REQ_CYCLES,
CG_STATUS and the interrupt registers (bus domain); DMA_INFO
and DMA_STATUS; front-end port registers and the time base (sample domain); the sample
buffer's SBUF_CONFIG, RD_BUSY and band TMAP (core domain).
"""

import pyuvm

from acg_env.regs_env import (A_CG_EN, A_CG_STATUS, A_CONFIG_ID, A_DMA_INFO, A_DMA_STATUS, A_ID,
                              A_IRQ_ENABLE, A_IRQ_LINES, A_IRQ_PENDING, A_IRQ_SET,
                              A_IRQ_STATUS, A_QCH_ACC, A_QCH_CTRL, A_QCH_CYC,
                              A_QCH_DENY, A_QCH_STATUS, A_QCH_TMO, A_SCRATCH, A_VERSION,
                              CONFIG_ID_DOC, FE_AGC_IN_WIN, FE_AGC_OUT_WIN, FE_BASE,
                              FE_BLANK_THR, FE_CTRL, FE_DECIM, FE_GAIN, FE_STATUS, FE_STRIDE,
                              SB_BAND, SB_BAND_STRIDE, SB_BASE, SB_CONFIG, SB_CONFIG_DOC,
                              SB_RD_BUSY, SB_RD_OVERRUN, SB_TMAP, TB_BASE, TB_CAP_CNT,
                              TB_CAP_HI, TB_CAP_LO, TB_TIME_HI, RegsTestBase, config_id)


@pyuvm.test()
class RegsReset(RegsTestBase):
    SEED = 301

    async def body(self):
        p = self.p
        cid = config_id(p)
        if cid != CONFIG_ID_DOC[self.cfg]:
            self.error(f"CONFIG_ID field table gives 0x{cid:08x}, the map states "
                       f"0x{CONFIG_ID_DOC[self.cfg]:08x}")
        bus = [(A_ID, 0x4143_4701, "ID"), (A_VERSION, 0x0001_0000, "VERSION"),
               (A_CONFIG_ID, cid, "CONFIG_ID"), (A_SCRATCH, 0, "SCRATCH"),
               (A_CG_EN, 0x7F, "CG_EN"), (A_QCH_STATUS, 0x418, "QCH_STATUS"),
               (A_QCH_DENY, 0, "QCH_DENY_COUNT"), (A_QCH_CTRL, 0, "QCH_CTRL"),
               (A_QCH_TMO, 0x10_0000, "QCH_TMO"), (A_QCH_ACC, 0, "QCH_ACC_COUNT"),
               (A_QCH_CYC, 0, "QCH_REQ_CYCLES"), (A_CG_STATUS, 3, "CG_STATUS"),
               (A_IRQ_STATUS, 0, "IRQ_STATUS"),
               (A_IRQ_ENABLE, 0, "IRQ_ENABLE"), (A_IRQ_PENDING, 0, "IRQ_PENDING"),
               (A_IRQ_SET, 0, "IRQ_SET"), (A_IRQ_LINES, 0, "IRQ_LINES")]
        stage = p["stage_beats"]
        dma_info = (8 << 24) | (min(32, stage) << 16) | stage
        bus += [(A_DMA_INFO, dma_info, "DMA_INFO"), (A_DMA_STATUS, 1, "DMA_STATUS")]
        for addr, val, name in bus:
            await self.expect_read(addr, val, name)
        fe_ctrl = 0x2 if p["smp_bits"] == 2 else 0x0
        fe_status = (p["fe_max_decim"] << 16) | (p["fe_taps"] << 8) \
            | (0x8 if p["smp_bits"] == 4 else 0)
        for port in range(p["ports"]):
            b = FE_BASE + FE_STRIDE * port
            for off, val, name in ((FE_CTRL, fe_ctrl, "CTRL"), (FE_STATUS, fe_status, "STATUS"),
                                   (FE_DECIM, 4, "DECIM"), (FE_BLANK_THR, 0x3FF, "BLANK_THR"),
                                   (FE_GAIN, 1, "GAIN"), (FE_AGC_IN_WIN, 0x1000, "AGC_IN_WIN"),
                                   (FE_AGC_OUT_WIN, 0x400, "AGC_OUT_WIN")):
                await self.expect_read(b + off, val, f"front-end port {port} {name}")
        for off, name in ((TB_TIME_HI, "TIME_HI"), (TB_CAP_LO, "CAP_LO"), (TB_CAP_HI, "CAP_HI"),
                          (TB_CAP_CNT, "CAP_CNT")):
            await self.expect_read(TB_BASE + off, 0, f"time base {name}")
        await self.expect_read(SB_BASE + SB_CONFIG, SB_CONFIG_DOC[self.cfg], "SBUF_CONFIG")
        await self.expect_read(SB_BASE + SB_RD_BUSY, 0, "RD_BUSY")
        await self.expect_read(SB_BASE + SB_RD_OVERRUN, 0, "RD_OVERRUN")
        for band in range(p["ports"]):
            await self.expect_read(SB_BASE + SB_BAND + SB_BAND_STRIDE * band + SB_TMAP, 1,
                                   f"band {band} TMAP")
        if int(self.dut.irq.value) != 0:
            self.error(f"irq outputs 0x{int(self.dut.irq.value):x} after reset")
        if (int(self.dut.qacceptn.value), int(self.dut.qdeny.value)) != (1, 0):
            self.error("Q-Channel not in Q_RUN after reset")
        await self.check_axil_counts()
