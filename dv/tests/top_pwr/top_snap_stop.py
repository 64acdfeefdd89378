"""Top level, snapshot captures that stop: on an overrun word (a stream discontinuity inside
the capture) and on a software abort (in ARMED and in RUNNING).

Port 0 streams at 20.46 Msps. Checked against the sample-buffer chapter (Overrun and abort,
End, Status) and dv/acg_model/snap.py:
1. Abort in ARMED after the header: a capture far ahead of the writer, ABORT: header and an
   end record with END = 2, SAMPLES 0, RECORDS 0; SNAP_STATUS DONE with ABORTED;
2. Abort in RUNNING: a capture that follows the writer, ABORT once about 1,000 samples are
   in: the end record's SAMPLES (a multiple of 8, between the samples read before and the
   write index at the abort) equals SNAP_SAMPLES, the data records hold exactly those samples
   (padded), END = 2;
3. Overrun: a MODE SIDX capture of 1,600 samples starting ahead of the writer; once the writer
   is 700 samples into it the port is disabled and enabled again (a new stream: its first
   word has disc = 1 and starts a new segment at the write index W_stop where the old stream
   ended). The capture stops at that word: the samples before W_stop are in data records
   bit-exact (the open record padded with zero samples to its length), the end record has
   END = 1 and SAMPLES = W_stop - S, SNAP_STATUS has OVERRUN, IRQ_STATUS has SBUF_OVERRUN and
   RD_OVERRUN has the snapshot port's bit (port num_lanes + 1);
4. a capture after the stops, of old-stream samples still in the buffer (before the new
   segment: TTAG_VALID = 0, SEG_SIDX = W_stop), completes bit-exact.
Prints TOP_PWR_MEAS: SAMPLES of the stopped captures."""

import pyuvm
from cocotb.triggers import RisingEdge

from acg_env.top_snap_env import TopSnapTestBase
from acg_model import fe as fem
from acg_model import sbuf as sbm
from acg_model import snap as snm
from acg_model import top as tm

N_BAND = 6000


@pyuvm.test()
class TopSnapStop(TopSnapTestBase):
    SEED = 8301

    async def check_stopped(self, name, snap_id, blocks, s, end, samples, si, sq, since,
                            flag):
        seg = await self.segment()
        # the start index lies in the segment of the old stream: its time tag uses that
        # segment's base, read before the restart
        seg_sidx, seg_time, decim, gdelay = self.seg_before or seg
        ttag, tv = snm.start_ttag(s, seg_sidx, seg_time, decim, gdelay)
        c = snm.Capture(snap_id=snap_id, mode=snm.MODE_SIDX, band=0, blocks=blocks, start=s,
                        ttag=ttag, ttag_valid=tv, decim=decim)
        exp = snm.records(c, si, sq, self.cfg["smp_bits"], end=end, samples=samples)
        got, wr = await self.read_ring3(since)
        self.check_capture(name, exp, got)
        await self.check_status(name, snap_id, flag | (snm.STATUS_TTAG_VALID if tv else 0),
                                samples)
        return wr

    async def body(self):
        snm.self_check()
        port, sig, si, sq = self.make_stream(N_BAND, seed=29)
        await self.start_ring3()
        enable = await self.start_port(port)
        self.send(0, sig)
        await self.wait_widx(800)
        self.seg_before = None
        meas = []
        # 1. abort in ARMED (after the header)
        s = (await self.widx()) + 3000
        await self.program_capture(snm.MODE_SIDX, 50, sidx=s)
        await self.start_capture()
        for _ in range(600):
            await RisingEdge(self.dut.clk_bus)
        await self.snap_wr(snm.SNAP_CMD, snm.CMD_ABORT)
        await self.wait_done()
        await self.wait_dma_idle(20000)
        wr = await self.check_stopped("abort ARMED", 1, 50, s, snm.END_ABORT, 0, si, sq, 0,
                                      snm.STATUS_ABORTED)
        # 2. abort in RUNNING
        s = (await self.widx()) + 80
        await self.program_capture(snm.MODE_SIDX, 200, sidx=s)
        await self.start_capture()
        await self.wait_widx(s + 1000)
        n_lo = await self.snap_rd(snm.SNAP_SAMPLES)
        await self.snap_wr(snm.SNAP_CMD, snm.CMD_ABORT)
        w_ab = await self.widx()
        await self.wait_done()
        await self.wait_dma_idle(20000)
        n = await self.snap_rd(snm.SNAP_SAMPLES)
        if not (n_lo <= n <= w_ab - s and n % 8 == 0):
            self.error(f"abort RUNNING: SAMPLES {n}, between {n_lo} and {w_ab - s} and a "
                       f"multiple of 8 expected")
        wr = await self.check_stopped("abort RUNNING", 2, 200, s, snm.END_ABORT, n, si, sq, wr,
                                      snm.STATUS_ABORTED)
        meas.append(n)
        # 3. overrun on a discontinuity: the port restarted inside the capture
        s = (await self.widx()) + 400
        blocks = 100
        self.seg_before = await self.segment()
        await self.program_capture(snm.MODE_SIDX, blocks, sidx=s)
        await self.start_capture()
        await self.wait_widx(s + 700)
        await self.wr(tm.FE_BASE + fem.CTRL, enable[1] & ~fem.CTRL_EN)
        for _ in range(200):
            await RisingEdge(self.dut.clk_core)
        w_stop = await self.widx()
        await self.wr(*enable)
        await self.wait_done()
        await self.wait_dma_idle(20000)
        samples = w_stop - s
        wr = await self.check_stopped("overrun", 3, blocks, s, snm.END_OVERRUN, samples, si, sq,
                                      wr, snm.STATUS_OVERRUN)
        meas.append(samples)
        irq = await self.rd(tm.IRQ_STATUS)
        if not irq & (1 << tm.IRQB_SBUF_OVERRUN):
            self.error(f"IRQ_STATUS 0x{irq:08x} without SBUF_OVERRUN")
        ro = await self.rd(tm.SBUF_BASE + sbm.RD_OVERRUN)
        port_bit = 1 << (self.cfg["num_lanes"] + 1)
        if not ro & port_bit:
            self.error(f"RD_OVERRUN 0x{ro:08x} without the snapshot port's bit")
        # 4. a capture afterwards of samples of the old stream (still in the buffer, before
        # the current segment: TTAG_VALID = 0) completes bit-exact
        seg_sidx, _, decim, _ = await self.segment()
        if seg_sidx != w_stop:
            self.error(f"SEG_SIDX {seg_sidx} after the restart, {w_stop} expected")
        c = snm.Capture(snap_id=4, mode=snm.MODE_SIDX, band=0, blocks=10, start=64,
                        decim=decim)
        await self.program_capture(snm.MODE_SIDX, 10, sidx=64)
        await self.start_capture()
        await self.wait_done()
        await self.wait_dma_idle(20000)
        got, _ = await self.read_ring3(wr)
        self.check_capture("after the stops", snm.records(c, si, sq, self.cfg["smp_bits"]), got)
        await self.check_status("after the stops", 4, 0, c.samples)
        self.logger.info(f"TOP_PWR_MEAS snap_stop {self.cfg_name}: abort in RUNNING after "
                         f"{meas[0]} samples, overrun capture stopped after {meas[1]}")
