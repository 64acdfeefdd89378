"""pyuvm test base of the top-level register tests (dv/tb/acg_tb_top.sv around acg_top).

RegsTestBase starts the three clocks (sample 12220 ps, core 2444 ps, bus 2500 ps), resets the
three domains, holds the RF ports idle, QREQn high and test mode low, and builds the AXI4-Lite
agent (cocotbext-axi AxiLiteMaster with channel-order control and backpressure) and an AXI4
memory on the write-manager port. Register addresses and documented reset values are typed in
from the register map and the unit chapters (register map; front-end conditioner, section 12;
sample buffer, registers; results DMA, section 15).
"""

import os

from cocotb.triggers import RisingEdge

from acg_agents.axi_lite import AxiLiteAgent
from acg_agents.axi_mem import AxiMemWrite
from acg_env.env_base import AcgTestBase, PERIOD_BUS_PS, PERIOD_CORE_PS, PERIOD_SAMPLE_PS

OKAY, SLVERR, DECERR = 0, 2, 3

# Configuration parameters as the register map's CONFIG_ID table lists them
CFG_PARAMS = {
    "main": dict(ports=4, smp_bits=4, chan=128, fingers=8, lanes=2, lane_smp=8, sections=16,
                 bins=8, stage_beats=64, fe_taps=16, fe_max_decim=32),
    "small": dict(ports=1, smp_bits=2, chan=8, fingers=4, lanes=1, lane_smp=4, sections=2,
                  bins=4, stage_beats=16, fe_taps=8, fe_max_decim=32),
}
CONFIG_ID_DOC = {"main": 0x077D_77FC, "small": 0x0308_3071}


def config_id(p):
    """CONFIG_ID from its documented fields."""
    v = p["ports"] & 7
    v |= int(p["smp_bits"] == 4) << 3
    v |= (p["chan"] - 1) << 4
    v |= (p["fingers"] - 1) << 12
    v |= (p["lanes"] - 1) << 16
    v |= int(p["lane_smp"] == 8) << 18
    v |= (p["sections"] - 1) << 19
    v |= (p["bins"] - 1) << 24
    return v


# Bus domain
A_ID, A_VERSION, A_CONFIG_ID, A_SCRATCH = 0x00000, 0x00004, 0x00008, 0x0000C
A_CG_EN, A_QCH_STATUS, A_QCH_DENY = 0x00010, 0x00014, 0x00018
A_QCH_CTRL, A_QCH_TMO, A_QCH_ACC, A_QCH_CYC = 0x0001C, 0x00020, 0x00024, 0x00028
A_CG_STATUS = 0x0002C  # RO: the DMA's clock gates' state (power chapter, DMA gate)
A_IRQ_STATUS, A_IRQ_ENABLE, A_IRQ_PENDING = 0x00100, 0x00104, 0x00108
A_IRQ_SET, A_IRQ_LINES = 0x0010C, 0x00110
A_DMA_INFO, A_DMA_STATUS = 0x01000, 0x01004
IRQ_DEFINED = 0xFFFF_01F1
IRQ_ERROR_MASK = 0xFFFF_0000
# Sample domain: front-end port p, time base
FE_BASE = 0x10000
FE_STRIDE = 0x1000
FE_CTRL, FE_STATUS, FE_DECIM, FE_BLANK_THR = 0x000, 0x008, 0x00C, 0x014
FE_GAIN, FE_AGC_IN_WIN, FE_AGC_OUT_WIN = 0x020, 0x028, 0x02C
TB_BASE = 0x18000
TB_TIME_LO, TB_TIME_HI, TB_CAP_LO, TB_CAP_HI, TB_CAP_CNT = 0x000, 0x004, 0x008, 0x00C, 0x010
# Core domain: sample buffer
SB_BASE = 0x20000
SB_CONFIG, SB_RD_BUSY, SB_RD_OVERRUN = 0x000, 0x004, 0x008
SB_BAND = 0x100
SB_BAND_STRIDE = 0x40
SB_TMAP = 0x1C
SB_CONFIG_DOC = {"main": 0x0008_4D4C, "small": 0x0008_0B31}


def idle_inputs(dut):
    """AXI4-Lite manager and AXI4 subordinate inputs of the testbench at their idle values."""
    for name in ("awaddr", "awprot", "awvalid", "wdata", "wstrb", "wvalid", "bready",
                 "araddr", "arprot", "arvalid", "rready"):
        getattr(dut, f"s_axil_{name}").value = 0
    for name in ("awready", "wready", "bid", "bresp", "bvalid"):
        getattr(dut, f"m_axi_{name}").value = 0


def irq_lines(pending):
    """The four interrupt outputs as functions of IRQ_PENDING (register map)."""
    return (int(bool(pending & 1)) | (int(bool(pending & 0xF0)) << 1)
            | (int(bool(pending & 0x100)) << 2) | (int(bool(pending & IRQ_ERROR_MASK)) << 3))


class RegsTestBase(AcgTestBase):
    CLOCKS = {"clk_smp": PERIOD_SAMPLE_PS, "clk_core": PERIOD_CORE_PS, "clk_bus": PERIOD_BUS_PS}
    CLOCK_OFFSETS = {"clk_core": 377, "clk_bus": 911}
    RESETS = {"rst_smp_n": "clk_smp", "rst_core_n": "clk_core", "rst_bus_n": "clk_bus"}
    WATCHDOG_CLOCK = "clk_bus"
    WATCHDOG_CYCLES = 100000
    SEED = 1

    def build_env(self):
        self.cfg = os.environ.get("ACG_CFG", "main")
        self.p = CFG_PARAMS[self.cfg]

    async def init_inputs(self):
        dut = self.dut
        dut.test_mode.value = 0
        dut.rf_valid.value = 0
        dut.rf_i.value = 0
        dut.rf_q.value = 0
        dut.time_capture.value = 0
        dut.qreqn.value = 1
        idle_inputs(dut)

    async def release_resets(self):
        """The cocotbext-axi models see a reset only on a reset edge, and the reset is already
        low when the test starts: they are built once the resets are released, and until then
        the AXI inputs are held idle."""
        await super().release_resets()
        dut = self.dut
        self.axil = AxiLiteAgent(dut, "s_axil", dut.clk_bus, dut.rst_bus_n, seed=self.SEED + 3)
        self.mem = AxiMemWrite(dut, "m_axi", dut.clk_bus, dut.rst_bus_n, seed=self.SEED + 4)
        await self.cycles(20)

    async def cycles(self, n, clk="clk_bus"):
        for _ in range(n):
            await RisingEdge(getattr(self.dut, clk))

    async def expect_read(self, addr, value, what, resp=OKAY, mask=0xFFFFFFFF):
        data, r = await self.axil.read32(addr)
        if r != resp or (data & mask) != (value & mask):
            self.error(f"{what} (0x{addr:05x}): read 0x{data:08x} resp {r}, expected "
                       f"0x{value & mask:08x} resp {resp}")
        return data

    async def expect_write(self, addr, value, what, resp=OKAY):
        r = await self.axil.write32(addr, value)
        if r != resp:
            self.error(f"{what} (0x{addr:05x}): write resp {r}, expected {resp}")

    async def check_axil_counts(self):
        """Each request got exactly one response (counters of acg_axil_chk)."""
        await self.cycles(2)
        d = self.dut
        aw, w, b = int(d.chk_axil_aw_cnt.value), int(d.chk_axil_w_cnt.value), \
            int(d.chk_axil_b_cnt.value)
        ar, r = int(d.chk_axil_ar_cnt.value), int(d.chk_axil_r_cnt.value)
        if not (aw == w == b and ar == r):
            self.error(f"AXI4-Lite handshakes: AW {aw} W {w} B {b}, AR {ar} R {r}")
        return aw, ar
