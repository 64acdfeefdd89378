"""Snapshot capture under random traffic: the writer runs at the front end's highest rate
(one word every 40 cycles, at random) on every band, every other read port streams random
commands with random backpressure, and twelve captures in random modes (NOW, SIDX, TIME),
bands, lengths (1 to 45 blocks) and unaligned start indices up to a quarter of the buffer
behind the writer run one after another with the ring-3 staging taken at random rates. Every
capture is checked record by record and sample by sample against the buffer model, its streams
by the read-port checker and its drop count against the staging; an overrun is accepted only
with the overrun word the read-port checker justified.
"""

import pyuvm

from acg_env.sbuf_env import SbufTestBase, make_words
from acg_model import sbuf as sbm

DECIM = 20
GDELAY = 37


@pyuvm.test()
class SbufSnapRandom(SbufTestBase):
    SEED = 1841
    WATCHDOG_CYCLES = 600000

    def gen_cmd(self, r, cyc):
        if self.stop_gen:
            return None
        rng = r.rng
        b = self.bench
        n = self.cfg["sbuf_words"]
        band = int(rng.integers(0, b.np))
        w = b.bands[band].w_at(cyc)
        words = int(rng.integers(1, 49))
        start = max(0, w - 8 * words - int(rng.integers(0, 4 * n)))
        r.ready_prob = float(rng.choice([1.0, 1.0, 0.7, 0.3]))
        return sbm.ReadCmd(band, start, words), int(rng.integers(0, 20))

    def kept_words(self, since):
        r = self.bench.readers[self.bench.snap_port]
        kept = 0
        for _, acc, taken, _ in r.done:
            if acc < since:
                continue
            for t in taken:
                if t[2]:
                    return kept, True
                kept += 1
        return kept, False

    async def body(self):
        b = self.bench
        n = self.cfg["sbuf_words"]
        rng = self.rng
        self.tmap = (DECIM, GDELAY)
        for band in range(b.np):
            await self.wr(sbm.BAND + sbm.BAND_STRIDE * band + sbm.TMAP, (GDELAY << 16) | DECIM)
            b.write_words(band, make_words(rng, n // 2, 1000 + band, 8 * DECIM))
        await self.wait_writer()
        for band in range(b.np):
            b.wr_prob[band] = 1.0 / 40
            b.write_words(band, make_words(rng, 20000, 10 ** 7, 8 * DECIM))
        self.stop_gen = False
        for r in b.readers[:b.snap_port]:
            r.gen = self.gen_cmd
        snap_id = 0
        ends = []
        for k in range(12):
            band = int(rng.integers(0, b.np))
            mode = int(rng.choice([sbm.MODE_NOW, sbm.MODE_SIDX, sbm.MODE_TIME]))
            blocks = int(rng.integers(1, 46))
            w = b.bands[band].w_at(b.cycle)
            sidx = w - int(rng.integers(8 * 32, 2 * n))
            seg_sidx, seg_time = sbm.seg_at(b.bands[band], b.cycle)
            t = seg_time + (sidx - seg_sidx) * DECIM - GDELAY - int(rng.integers(0, DECIM))
            b.stage_ready_prob = float(rng.choice([1.0, 0.5, 0.1]))
            c0, mark = await self.snap_start(mode, band, blocks, sidx=sidx,
                                             stime=t & sbm.TIME_MASK)
            snap_id += 1
            if mode == sbm.MODE_NOW:
                start = b.bands[band].w_at(c0)
            elif mode == sbm.MODE_SIDX:
                start = sidx
            else:
                start = sbm.map_time(t, seg_sidx, seg_time, DECIM, GDELAY)
            await self.snap_wait()
            b.stage_ready_prob = 1.0
            kept, ovr = self.kept_words(c0)
            end = sbm.END_OVERRUN if ovr else sbm.END_COMPLETE
            s = await self.snap_check(self.snap_expect(
                snap_id, mode, blocks, start, band=band, c1=c0, end=end,
                trig=t if mode == sbm.MODE_TIME else 0,
                samples=8 * kept if ovr else None), mark, band=band)
            ends.append((mode, blocks, s.get("end") if s else None, s.get("drops_seen")
                         if s else None))
        self.stop_gen = True
        b.wr_queue = [[] for _ in range(b.np)]
        await self.wait_idle()
        b.snap_en = 0
        others = sum(len(r.done) for r in b.readers[:b.snap_port])
        self.logger.info(f"captures (mode, blocks, end, drops): {ends}; {others} streams on "
                         f"the other ports")
        if others < 20:
            self.error(f"only {others} streams on the other ports")
        if sum(1 for e in ends if e[2] == sbm.END_COMPLETE) < 8:
            self.error(f"too few complete captures: {ends}")
