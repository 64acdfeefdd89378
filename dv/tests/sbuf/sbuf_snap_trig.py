"""Snapshot capture triggers and time mapping (TMAP DECIM = 20, GDELAY = 37): MODE TIME with a
start time in the future (the capture waits, ARMED, for the writer), in the buffer's past, and
before the segment start (start index = segment base); MODE SIDX with a start index before the
current segment (TTAG_VALID = 0, samples still valid); MODE TCAP with a negative offset, a
strobe before the START ignored and the capture ARMED until the strobe. Start indices and time
tags are computed by the model from the band's segment base and TMAP; the header's first beat
comes c0 + 124 (c0 + 57 for a time before the segment) cycles after the START.
"""

import pyuvm

from acg_env.sbuf_env import SbufTestBase, make_words
from acg_model import sbuf as sbm

DECIM = 20
GDELAY = 37


@pyuvm.test()
class SbufSnapTrig(SbufTestBase):
    SEED = 1811
    WATCHDOG_CYCLES = 400000

    def seg(self):
        return sbm.seg_at(self.bench.bands[0], self.bench.cycle)

    async def time_capture(self, snap_id, t, blocks, mode=sbm.MODE_TIME):
        seg_sidx, seg_time = self.seg()
        start = sbm.map_time(t, seg_sidx, seg_time, DECIM, GDELAY)
        c0, mark = await self.snap_start(mode, 0, blocks, stime=t)
        return start, c0, mark

    async def body(self):
        b = self.bench
        n = self.cfg["sbuf_words"]
        self.tmap = (DECIM, GDELAY)
        await self.wr(sbm.BAND + sbm.TMAP, (GDELAY << 16) | DECIM)
        b.write_words(0, make_words(self.rng, n // 4, 5000, 8 * DECIM))
        await self.wait_writer()
        await self.cycles(4)
        snap_id = 0
        seg_sidx, seg_time = self.seg()
        # TIME in the future: 300 samples after the writer, between two sample instants
        w = 8 * len(b.bands[0].words)
        t = seg_time + (w + 300 - seg_sidx) * DECIM - GDELAY - 7
        start, c0, mark = await self.time_capture(snap_id + 1, t, 25)
        snap_id += 1
        await self.cycles(400)
        st = await self.srd(sbm.SNAP_STATUS)
        if st & 3 != sbm.ST_ARMED:
            self.error(f"future start: SNAP_STATUS 0x{st:08x}, expected ARMED")
        b.wr_prob[0] = 1.0 / 40
        b.write_words(0, make_words(self.rng, 200, 10 ** 6, 8 * DECIM))
        await self.snap_wait()
        exp = self.snap_expect(snap_id, sbm.MODE_TIME, 25, start, trig=t, c1=c0)
        if not seg_time + (start - seg_sidx) * DECIM - GDELAY >= t > exp["ttag"] - DECIM:
            self.error("model: time tag not within one DECIM after the start time")
        await self.snap_check(exp, mark)
        await self.wait_writer()
        b.wr_prob[0] = 1.0
        # TIME in the past (in the buffer), exactly on a sample instant
        w = 8 * len(b.bands[0].words)
        t = seg_time + (w - 1000 - seg_sidx) * DECIM - GDELAY
        start, c0, mark = await self.time_capture(snap_id + 1, t, 30)
        snap_id += 1
        if start != w - 1000:
            self.error(f"model: time on a sample instant maps to {start}, expected {w - 1000}")
        await self.snap_wait()
        if b.rec_beats[mark][0] - c0 != 124:
            self.error(f"header beat in c0 + {b.rec_beats[mark][0] - c0}, specified c0 + 124")
        await self.snap_check(self.snap_expect(snap_id, sbm.MODE_TIME, 30, start, trig=t,
                                               c1=c0), mark)
        # TIME before the segment start: the segment base
        t = seg_time - 5000
        start, c0, mark = await self.time_capture(snap_id + 1, t, 3)
        snap_id += 1
        if start != seg_sidx:
            self.error(f"model: early time maps to {start}, expected the segment base")
        await self.snap_wait()
        if b.rec_beats[mark][0] - c0 != 57:
            self.error(f"header beat in c0 + {b.rec_beats[mark][0] - c0}, specified c0 + 57")
        await self.snap_check(self.snap_expect(snap_id, sbm.MODE_TIME, 3, start, trig=t,
                                               c1=c0), mark)
        # New segment; SIDX before it (TTAG_VALID = 0) ending before the segment start
        old_w = 8 * len(b.bands[0].words)
        b.write_words(0, make_words(self.rng, 100, 9 * 10 ** 6, 8 * DECIM, disc_at=(0,)))
        await self.wait_writer()
        await self.cycles(4)
        sidx = old_w - 8 * 40
        c0, mark = await self.snap_start(sbm.MODE_SIDX, 0, 10, sidx=sidx)
        snap_id += 1
        await self.snap_wait()
        exp = self.snap_expect(snap_id, sbm.MODE_SIDX, 10, sidx, c1=c0)
        if exp["ttag_valid"]:
            self.error("model: start before the segment should have TTAG_VALID = 0")
        await self.snap_check(exp, mark)
        # TCAP: a strobe before the START is ignored; then a strobe with a negative offset
        seg_sidx, seg_time = self.seg()
        await self.tcap(123)
        await self.cycles(100)
        w = 8 * len(b.bands[0].words)
        offset = -3 * DECIM * 8
        cap = seg_time + (w - 400 - seg_sidx) * DECIM + 11
        c0, mark = await self.snap_start(sbm.MODE_TCAP, 0, 15, stime=offset & sbm.TIME_MASK)
        snap_id += 1
        await self.cycles(300)
        st = await self.srd(sbm.SNAP_STATUS)
        if st & 3 != sbm.ST_ARMED or len(b.rec_beats) != mark:
            self.error(f"TCAP before the strobe: SNAP_STATUS 0x{st:08x}, "
                       f"{len(b.rec_beats) - mark} record beats")
        await self.tcap(cap)
        t = cap + offset
        start = sbm.map_time(t, seg_sidx, seg_time, DECIM, GDELAY)
        await self.snap_wait()
        await self.snap_check(self.snap_expect(snap_id, sbm.MODE_TCAP, 15, start, trig=t),
                              mark)
        b.snap_en = 0
