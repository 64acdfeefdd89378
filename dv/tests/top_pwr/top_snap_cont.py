"""Top level, snapshot captures across a stream restart whose segment start X falls on the first
sample of a later read command (sample-buffer chapter, Snapshot capture: a stream discontinuity
in the capture stops it, status OVERRUN, end record with END = 1; Reading: command k reads the
samples of data record k from S + 240 k; Read ports, Discontinuity: a continuation sees a
segment start at its first sample).

Port 0 streams two GPS L1 C/A satellites at decimation 4 (20.46 Msps). CTRL.EN is written 0
and, 2,000 core cycles later, 1 again: the new stream's first word starts a segment at the
write index X where the old stream ended (SEG_SIDX reads X). Once the writer is past
X + 1,000, three MODE SIDX captures of 60 blocks (960 samples, covering X) on band 0:
S = X - 240 and S = X - 480 (X the first sample of command 1 or 2) and S = X - 248 (X inside
command 1). Each stops at X: END = 1 and SAMPLES = 8 * ceil((X - S - 7) / 8) (240, 480 and
248: every whole word before X), the data records bit-exact against dv/acg_model/snap.py on
the band samples of the old stream (the open record padded with zero samples), TTAG_VALID = 0
(S lies before the current segment), SNAP_STATUS OVERRUN and SNAP_SAMPLES, and the read
port's overrun: IRQ_STATUS.SBUF_OVERRUN and the snapshot port's RD_OVERRUN bit (both cleared
before the next capture). Prints TOP_PWR_MEAS: X and the samples of each capture."""

import pyuvm
from cocotb.triggers import RisingEdge

from acg_env.top_snap_env import TopSnapTestBase
from acg_model import fe as fem
from acg_model import sbuf as sbm
from acg_model import snap as snm
from acg_model import top as tm

N_BAND = 4400
STOP_CORE = 2000  # core cycles between CTRL.EN = 0 and CTRL.EN = 1
BLOCKS = 60
OFFSETS = (240, 480, 248)  # X - S of the captures


@pyuvm.test()
class TopSnapCont(TopSnapTestBase):
    SEED = 8501

    async def body(self):
        snm.self_check()
        port, sig, si, sq = self.make_stream(N_BAND, seed=37)
        await self.start_ring3()
        enable = await self.start_port(port)
        self.send(0, sig)
        await self.wait_widx(1600)
        seg0 = await self.segment()
        # stream restart: a new segment at X
        await self.wr(tm.FE_BASE + fem.CTRL, enable[1] & ~fem.CTRL_EN)
        for _ in range(STOP_CORE):
            await RisingEdge(self.dut.clk_core)
        x = await self.widx()
        await self.wr(*enable)
        await self.wait_widx(x + 1000)
        seg = await self.segment()
        if seg[0] != x or seg[0] == seg0[0]:
            self.error(f"SEG_SIDX {seg[0]} after the restart (before it {seg0[0]}), the write "
                       f"index X = {x} at the stop expected")
        port_bit = 1 << (self.cfg["num_lanes"] + 1)
        ring_at = 0
        meas = []
        for k, off in enumerate(OFFSETS):
            snap_id = k + 1
            s = x - off
            name = f"S = X - {off}"
            samples = 8 * -(-(off - 7) // 8)
            await self.program_capture(snm.MODE_SIDX, BLOCKS, sidx=s)
            await self.start_capture()
            await self.wait_done()
            await self.wait_dma_idle(20000)
            seg_sidx, seg_time, decim, gdelay = await self.segment()
            ttag, tv = snm.start_ttag(s, seg_sidx, seg_time, decim, gdelay)
            c = snm.Capture(snap_id=snap_id, mode=snm.MODE_SIDX, band=0, blocks=BLOCKS,
                            start=s, ttag=ttag, ttag_valid=tv, decim=decim)
            exp = snm.records(c, si, sq, self.cfg["smp_bits"], end=snm.END_OVERRUN,
                              samples=samples)
            got, ring_at = await self.read_ring3(ring_at)
            self.check_capture(name, exp, got)
            await self.check_status(name, snap_id, snm.STATUS_OVERRUN |
                                    (snm.STATUS_TTAG_VALID if tv else 0), samples)
            if tv:
                self.error(f"{name}: TTAG_VALID expected 0 for S before SEG_SIDX {seg_sidx}")
            n = await self.snap_rd(snm.SNAP_SAMPLES)
            meas.append(n)
            irq = await self.rd(tm.IRQ_STATUS)
            if not irq & (1 << tm.IRQB_SBUF_OVERRUN):
                self.error(f"{name}: IRQ_STATUS 0x{irq:08x} without SBUF_OVERRUN")
            ro = await self.rd(tm.SBUF_BASE + sbm.RD_OVERRUN)
            if not ro & port_bit:
                self.error(f"{name}: RD_OVERRUN 0x{ro:08x} without the snapshot port's bit")
            await self.wr(tm.SBUF_BASE + sbm.RD_OVERRUN, port_bit)
            await self.wr(tm.IRQ_STATUS, 1 << tm.IRQB_SBUF_OVERRUN)
        drop = await self.ring3_drop()
        if drop:
            self.error(f"ring 3 DROP 0x{drop:08x}")
        self.logger.info(f"TOP_PWR_MEAS snap_cont {self.cfg_name}: X = {x}, SAMPLES {meas} for "
                         f"S = X - {list(OFFSETS)}")
