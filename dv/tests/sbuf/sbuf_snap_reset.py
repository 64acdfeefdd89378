"""Snapshot capture and reset under traffic: both resets (core and sample domain, together, as
the time-capture crossing requires) are asserted while a capture is running with the writer
and the staging busy; afterwards every snapshot register reads its reset value (STATE IDLE,
SNAP_ID 0), no record beat appears, and a new capture (SNAP_ID 1 again) is correct record by
record; a time-capture strobe sent just before the reset leaves no event behind (a TCAP
capture after the reset stays ARMED until its own strobe).
"""

import pyuvm
from cocotb.triggers import FallingEdge, Timer

from acg_env.sbuf_env import SbufTestBase, make_words
from acg_model import sbuf as sbm


@pyuvm.test()
class SbufSnapReset(SbufTestBase):
    SEED = 1851
    WATCHDOG_CYCLES = 300000

    async def body(self):
        b = self.bench
        n = self.cfg["sbuf_words"]
        b.write_words(0, make_words(self.rng, n // 2, 1000, 160))
        await self.wait_writer()
        b.wr_prob[0] = 1.0 / 20
        b.write_words(0, make_words(self.rng, 2000, 10 ** 6, 160))
        w = 8 * len(b.bands[0].words)
        b.stage_ready_prob = 0.3
        await self.snap_start(sbm.MODE_SIDX, 0, 200, sidx=w - 8 * 300)
        await self.snap_wait(sbm.ST_RUNNING)
        await self.cycles(200)
        await self.tcap(777)
        # Reset both domains in the middle of the capture.
        await Timer(700, unit="ps")
        self.dut.rst_n.value = 0
        self.dut.rst_smp_n.value = 0
        await self.cycles(3)
        b.reset_models()
        b.snap_en = 0
        b.rec_beats = []
        b.stage_beats = []
        b.stage_ready_prob = 1.0
        b.readers[b.snap_port].streams = []
        await FallingEdge(self.dut.clk_smp)
        self.dut.rst_smp_n.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await self.cycles(10)
        for off in (sbm.SNAP_CTRL, sbm.SNAP_BLOCKS, sbm.SNAP_SIDX_LO, sbm.SNAP_TIME_LO,
                    sbm.SNAP_STATUS, sbm.SNAP_START_LO, sbm.SNAP_TTAG_LO, sbm.SNAP_SAMPLES,
                    sbm.SNAP_DROP):
            v = await self.srd(off)
            if v != 0:
                self.error(f"after reset: snapshot register 0x{off:02x} = 0x{v:08x}")
        if b.rec_beats:
            self.error(f"{len(b.rec_beats)} record beats after the reset")
        # A TCAP capture stays ARMED: the strobe before the reset left no event.
        b.write_words(0, make_words(self.rng, n // 2, 5000, 160))
        await self.wait_writer()
        c0, mark = await self.snap_start(sbm.MODE_TCAP, 0, 4)
        await self.cycles(200)
        st = await self.srd(sbm.SNAP_STATUS)
        if st != (sbm.ST_ARMED | (1 << 16)):
            self.error(f"TCAP after reset: SNAP_STATUS 0x{st:08x}, expected ARMED, SNAP_ID 1")
        await self.swr(sbm.SNAP_CMD, sbm.CMD_ABORT)
        await self.snap_wait()
        # A new capture is correct.
        w = 8 * len(b.bands[0].words)
        sidx = w - 8 * 500 + 1
        c0, mark = await self.snap_start(sbm.MODE_SIDX, 0, 33, sidx=sidx)
        await self.snap_wait()
        await self.snap_check(self.snap_expect(2, sbm.MODE_SIDX, 33, sidx, c1=c0), mark)
        b.snap_en = 0
