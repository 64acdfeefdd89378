"""Snapshot capture stopped early: an overrun at the first word (start index already
overwritten), an overrun at a stream discontinuity inside the capture, an overrun when the
writer outruns the capture (a burst of one word a cycle), an ABORT while running and an ABORT
of a TCAP capture waiting for its strobe. Each stop is checked: end code, samples kept (the
words before the overrun word), the open record padded with zero samples, status flags, the
read port's sticky overrun bit, and no record for the aborted ARMED capture.
"""

import pyuvm

from acg_env.sbuf_env import SbufTestBase, make_words
from acg_model import sbuf as sbm


@pyuvm.test()
class SbufSnapStop(SbufTestBase):
    SEED = 1821
    WATCHDOG_CYCLES = 400000

    def kept_words(self, since):
        """Words the snapshot port delivered before its first overrun word, streams accepted
        from cycle `since` on."""
        r = self.bench.readers[self.bench.snap_port]
        kept = 0
        for cmd, acc, taken, _ in r.done:
            if acc < since:
                continue
            for t in taken:
                if t[2]:
                    return kept
                kept += 1
        return kept

    async def body(self):
        b = self.bench
        n = self.cfg["sbuf_words"]
        port = b.snap_port
        snap_id = 0
        b.write_words(0, make_words(self.rng, n + 200, 1000, 160))
        await self.wait_writer()
        await self.cycles(4)
        # Overrun at the first word: the start index was overwritten before the START.
        w = 8 * len(b.bands[0].words)
        sidx = w - 8 * (n + 100)
        c0, mark = await self.snap_start(sbm.MODE_SIDX, 0, 20, sidx=sidx)
        snap_id += 1
        await self.snap_wait()
        s = await self.snap_check(self.snap_expect(snap_id, sbm.MODE_SIDX, 20, sidx, c1=c0,
                                                   end=sbm.END_OVERRUN, samples=0), mark)
        ovr = await self.rd(sbm.RD_OVERRUN)
        if not (ovr >> port) & 1:
            self.error(f"RD_OVERRUN 0x{ovr:x}: snapshot port bit not set")
        await self.wr(sbm.RD_OVERRUN, 1 << port)
        # Overrun at a discontinuity inside the capture (37 words after the start).
        w = 8 * len(b.bands[0].words)
        b.write_words(0, make_words(self.rng, 80, 10 ** 6, 160, disc_at=(37,)))
        await self.wait_writer()
        await self.cycles(4)
        sidx = w + 3
        c0, mark = await self.snap_start(sbm.MODE_SIDX, 0, 30, sidx=sidx)
        snap_id += 1
        await self.snap_wait()
        exp = self.snap_expect(snap_id, sbm.MODE_SIDX, 30, sidx, c1=c0, end=sbm.END_OVERRUN,
                               samples=8 * self.kept_words(c0))
        s = await self.snap_check(exp, mark)
        if s and s["samples"] != 8 * 36:
            self.error(f"discontinuity: {s['samples']} samples kept, expected {8 * 36}")
        # Overrun when the writer outruns the capture: start close to the overwrite point,
        # then a burst of one word a cycle.
        w = 8 * len(b.bands[0].words)
        sidx = w - 8 * (n - 40)
        b.write_words(0, make_words(self.rng, 3000, 2 * 10 ** 6, 160))
        c0, mark = await self.snap_start(sbm.MODE_SIDX, 0, 600, sidx=sidx)
        snap_id += 1
        await self.snap_wait()
        await self.snap_check(self.snap_expect(snap_id, sbm.MODE_SIDX, 600, sidx, c1=c0,
                                               end=sbm.END_OVERRUN,
                                               samples=8 * self.kept_words(c0)), mark)
        await self.wait_writer()
        # ABORT while running (following a slow writer).
        b.wr_prob[0] = 1.0 / 40
        b.write_words(0, make_words(self.rng, 400, 3 * 10 ** 6, 160))
        c0, mark = await self.snap_start(sbm.MODE_NOW, 0, 200)
        snap_id += 1
        start = b.bands[0].w_at(c0)
        await self.snap_wait(sbm.ST_RUNNING)
        await self.cycles(3000)
        await self.swr(sbm.SNAP_CMD, sbm.CMD_ABORT)
        await self.snap_wait()
        s = await self.snap_check(self.snap_expect(snap_id, sbm.MODE_NOW, 200, start, c1=c0,
                                                   end=sbm.END_ABORTED, aborted=True), mark)
        if s and not 0 < s["samples"] < 16 * 200:
            self.error(f"abort: {s['samples']} samples, expected a partial capture")
        await self.wait_writer()
        b.wr_prob[0] = 1.0
        # ABORT of a TCAP capture waiting for its strobe: no record, DONE with ABORTED.
        c0, mark = await self.snap_start(sbm.MODE_TCAP, 0, 5)
        snap_id += 1
        await self.cycles(50)
        await self.swr(sbm.SNAP_CMD, sbm.CMD_ABORT)
        st = await self.snap_wait()
        want = sbm.ST_DONE | (1 << 9) | (snap_id << 16)
        if st != want:
            self.error(f"aborted ARMED capture: SNAP_STATUS 0x{st:08x}, expected 0x{want:08x}")
        await self.cycles(20)
        if len(b.rec_beats) != mark:
            self.error("aborted ARMED capture presented records")
        # ABORT while idle/done is ignored.
        await self.swr(sbm.SNAP_CMD, sbm.CMD_ABORT)
        st2 = await self.srd(sbm.SNAP_STATUS)
        if st2 != want:
            self.error(f"ABORT in DONE changed SNAP_STATUS to 0x{st2:08x}")
        b.snap_en = 0
