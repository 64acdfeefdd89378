"""Top level, reset under traffic while a snapshot capture runs.

Port 0 streams at 20.46 Msps; a MODE SIDX capture of 3,200 samples follows the writer (STATE
RUNNING). Once about 600 of its samples are in, every reset input is asserted with QREQn high
and the stream stopped. Checked after the release (sample-buffer chapter, Status and
Registers; register map; power chapter, reset of gated units):
- SNAP_STATUS 0 (IDLE, SNAP_ID 0), SNAP_SAMPLES and SNAP_DROP 0, ring 3 OFF, QCH_STATUS
  0x0000_0418, CG_EN 0x7F, no interrupt status;
- a new stream and a new capture (MODE NOW) complete with SNAP_ID 1 and every record
  bit-exact against dv/acg_model/snap.py on the new stream's band samples (nothing of the
  interrupted capture is left: no stale record, no stale command on the snapshot port).
Prints TOP_PWR_MEAS: samples of the interrupted capture at the reset."""

import pyuvm

from acg_env.top_pwr_env import CG_ALL, CG_EN, QCH_STATUS, QCH_STATUS_RUN_IDLE, TopPwrTestBase
from acg_env.top_snap_env import RING3, TopSnapTestBase
from acg_model import snap as snm
from acg_model import top as tm


@pyuvm.test()
class TopPwrResetSnap(TopSnapTestBase, TopPwrTestBase):
    SEED = 8501
    RING3_B = tm.RingSetup(base=0x1_8800_0000, size_log2=16, burst_len=16, burst_tmo=0,
                           irq_count=1, irq_tmo=0)

    async def body(self):
        snm.self_check()
        port, sig, si, sq = self.make_stream(4000, seed=37)
        await self.start_ring3()
        await self.start_port(port)
        self.send(0, sig)
        await self.wait_widx(600)
        s = (await self.widx()) + 64
        await self.program_capture(snm.MODE_SIDX, 200, sidx=s)
        await self.start_capture()
        await self.wait_widx(s + 600)
        st = await self.snap_rd(snm.SNAP_STATUS)
        n_at = await self.snap_rd(snm.SNAP_SAMPLES)
        if snm.status_state(st) != snm.ST_RUNNING:
            self.error(f"capture not RUNNING before the reset: SNAP_STATUS 0x{st:08x}")
        await self.reset_under_traffic()
        for off, name in ((snm.SNAP_STATUS, "SNAP_STATUS"), (snm.SNAP_SAMPLES, "SNAP_SAMPLES"),
                          (snm.SNAP_DROP, "SNAP_DROP")):
            v = await self.snap_rd(off)
            if v:
                self.error(f"after reset: {name} 0x{v:08x}")
        r = await self.rd(RING3 + 0x04)
        if r & 3:
            self.error(f"after reset: ring 3 STATUS 0x{r:08x}, OFF expected")
        q = await self.rd(QCH_STATUS)
        cg = await self.rd(CG_EN)
        irq = await self.rd(tm.IRQ_STATUS)
        if q != QCH_STATUS_RUN_IDLE or cg != CG_ALL or irq:
            self.error(f"after reset: QCH_STATUS 0x{q:08x}, CG_EN 0x{cg:08x}, IRQ_STATUS "
                       f"0x{irq:08x}")
        # a new stream and capture
        port2, sig2, si2, sq2 = self.make_stream(3000, seed=39)
        await self.start_ring3(self.RING3_B)
        await self.start_port(port2)
        self.send(0, sig2)
        await self.wait_widx(500)
        await self.program_capture(snm.MODE_NOW, 30)
        w0 = await self.widx()
        await self.start_capture()
        w1 = await self.widx()
        await self.wait_done()
        await self.wait_dma_idle(20000)
        s2, t2, _, _ = await self.start_regs()
        if not (w0 <= s2 <= w1):
            self.error(f"MODE NOW after reset: S {s2}, write index {w0} .. {w1}")
        seg_sidx, seg_time, decim, gdelay = await self.segment()
        ttag, tv = snm.start_ttag(s2, seg_sidx, seg_time, decim, gdelay)
        c = snm.Capture(snap_id=1, mode=snm.MODE_NOW, band=0, blocks=30, start=s2, ttag=ttag,
                        ttag_valid=tv, decim=decim)
        got, wr = await self.read_ring3()
        n = self.check_capture("after reset", snm.records(c, si2, sq2, self.cfg["smp_bits"]),
                               got)
        await self.check_status("after reset", 1, snm.STATUS_TTAG_VALID if tv else 0,
                                c.samples)
        await self.drain_driver(40)
        self.check_sent(0, sig2)
        self.logger.info(f"TOP_PWR_MEAS reset_snap {self.cfg_name}: reset with {n_at} samples "
                         f"of the capture in; after it {n} samples compared bit-exact")
