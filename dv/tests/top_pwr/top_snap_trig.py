"""Top level, snapshot capture on time triggers: MODE TIME (a sample-clock time) and MODE TCAP
(the time-capture strobe plus a signed offset), checked sample by sample.

Port 0 streams at 20.46 Msps (decimation 4; TMAP DECIM 4, GDELAY 31). Checked against the
sample-buffer chapter (Trigger modes, Time mapping, Time tag) and dv/acg_model/snap.py:
1. MODE TIME, T = SEG_TIME + 4,001 sample cycles (within the written samples) and a second
   capture with T ahead of the writer by about 2,000 sample cycles: S = map(T) = the first
   sample of the segment at or after T (exact ceiling of D / DECIM), TTAG with
   T <= TTAG < T + DECIM, TRIG_TIME = T in the header; every record bit-exact;
2. MODE TCAP with SNAP_TIME = +3,000: the capture stays ARMED until a strobe; the strobe's CAP
   (time base CAP registers) lies in the window of the front-end chapter for the strobe the
   test raised; S = map(CAP + 3,000), TRIG_TIME = CAP + 3,000; every record bit-exact;
3. MODE TCAP with a negative offset (SNAP_TIME = -2,000 as a 64-bit two's complement): the
   start lies before the strobe, on samples already in the buffer; every record bit-exact.
A strobe raised while no TCAP capture waits is discarded (a capture accepted after it waits
for the next strobe). Prints TOP_PWR_MEAS: strobe-to-header latency in bus cycles."""

import pyuvm
from cocotb.triggers import RisingEdge

from acg_env.top_snap_env import TopSnapTestBase
from acg_model import snap as snm

N_BAND = 9000
MASK64 = (1 << 64) - 1


@pyuvm.test()
class TopSnapTrig(TopSnapTestBase):
    SEED = 8201

    async def finish(self, name, snap_id, mode, blocks, t, si, sq, since):
        st = await self.wait_done()
        await self.wait_dma_idle(20000)
        seg_sidx, seg_time, decim, gdelay = await self.segment()
        s = snm.map_time(t, seg_sidx, seg_time, decim, gdelay)
        ttag, tv = snm.start_ttag(s, seg_sidx, seg_time, decim, gdelay)
        if tv and s > seg_sidx and not (t & MASK64) <= ttag < (t & MASK64) + decim:
            self.error(f"{name}: model TTAG {ttag} not in [T, T + DECIM) for T {t}")
        c = snm.Capture(snap_id=snap_id, mode=mode, band=0, blocks=blocks, start=s, ttag=ttag,
                        ttag_valid=tv, decim=decim, trig_time=t & MASK64)
        exp = snm.records(c, si, sq, self.cfg["smp_bits"])
        got, wr = await self.read_ring3(since)
        n = self.check_capture(name, exp, got)
        await self.check_status(name, snap_id, snm.STATUS_TTAG_VALID if tv else 0, c.samples)
        s_reg, t_reg, _, _ = await self.start_regs()
        if (s_reg, t_reg) != (s, ttag):
            self.error(f"{name}: SNAP_START {s_reg} SNAP_TTAG {t_reg}, {s} and {ttag} expected")
        self.logger.info(f"{name}: T {t}, S {s}, {n} samples compared, STATUS 0x{st:08x}")
        return wr

    async def body(self):
        snm.self_check()
        port, sig, si, sq = self.make_stream(N_BAND, seed=23)
        await self.start_ring3()
        await self.start_port(port)
        self.send(0, sig)
        await self.wait_widx(1600)
        seg_sidx, seg_time, decim, _ = await self.segment()
        # 1. MODE TIME, in the buffer and ahead of the writer
        t = seg_time + 4001
        await self.program_capture(snm.MODE_TIME, 20, time=t)
        await self.start_capture()
        wr = await self.finish("TIME in buffer", 1, snm.MODE_TIME, 20, t, si, sq, 0)
        w = await self.widx()
        t = seg_time + (w - seg_sidx) * decim + 2000
        await self.program_capture(snm.MODE_TIME, 16, time=t)
        await self.start_capture()
        wr = await self.finish("TIME ahead", 2, snm.MODE_TIME, 16, t, si, sq, wr)
        # a strobe with no TCAP capture waiting is discarded
        await self.strobe()
        for _ in range(200):
            await RisingEdge(self.dut.clk_bus)
        # 2. MODE TCAP, positive offset
        lat = []
        for k, (off, blocks) in enumerate(((3000, 24), (-2000, 18))):
            await self.program_capture(snm.MODE_TCAP, blocks, time=off & MASK64)
            await self.start_capture()
            for _ in range(400):
                await RisingEdge(self.dut.clk_bus)
            st = await self.snap_rd(snm.SNAP_STATUS)
            if snm.status_state(st) != snm.ST_ARMED:
                self.error(f"TCAP {off}: SNAP_STATUS 0x{st:08x} before the strobe, ARMED "
                           f"expected (an earlier strobe must be discarded)")
            t0 = self.axi_mon.cycle
            lo, hi = await self.strobe()
            cap, _ = await self.read_cap()
            if not lo <= cap <= hi:
                self.error(f"TCAP {off}: CAP {cap}, {lo} .. {hi} expected for the strobe")
            wr = await self.finish(f"TCAP {off:+d}", 3 + k, snm.MODE_TCAP, blocks,
                                   (cap + off) & MASK64, si, sq, wr)
            lat.append(self.axi_mon.cycle - t0)
        await self.drain_driver(40)
        self.check_sent(0, sig)
        drop = await self.ring3_drop()
        if drop:
            self.error(f"ring 3 DROP 0x{drop:08x}")
        self.logger.info(f"TOP_PWR_MEAS snap_trig {self.cfg_name}: strobe to capture DONE "
                         f"seen {lat} bus cycles")
