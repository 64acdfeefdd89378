"""Read-port cancel (sample-buffer chapter, Read ports, Cancel): random streams on every read
port, a random writer, and cancels at random points of a stream's life: with a command still
offered, while the distance is computed, while a stream waits for samples the writer has not
written (some commands start far ahead of the writer and can end only by a cancel), while
words are delivered with backpressure, and with the next stream already accepted. In a cancel
cycle cmd_ready must be low; in the next cycle the port must be idle (no word, cmd_ready
high); the words taken before the cancel must be a correct prefix of their stream; every
stream after a cancel is checked in full. The overrun counters count only words taken
outside cancel cycles; RD_BUSY is 0 at the end."""

import pyuvm

from acg_env.sbuf_env import SbufTestBase, make_words
from acg_model import sbuf as sbm

WAIT_CANCEL = 300  # cycles a stream may wait without a word before the test cancels it


@pyuvm.test()
class SbufCancel(SbufTestBase):
    SEED = 1409
    WATCHDOG_CYCLES = 400000

    def gen_cmd(self, r, cyc):
        if self.stop_gen:
            return None
        rng = r.rng
        b = self.bench
        n = self.cfg["sbuf_words"]
        band = int(rng.integers(0, b.np))
        w = b.bands[band].w_at(cyc)
        remaining = 8 * len(b.wr_queue[band])
        kind = rng.random()
        far = 0.7 <= kind < 0.85
        words = int(rng.integers(1, 49))
        if kind < 0.5:
            start = w - int(rng.integers(8, max(9, int(0.8 * 8 * n))))
        elif kind < 0.7:
            start = w + int(rng.integers(-64, 64))
            words = int(rng.integers(1, 17))
        elif kind < 0.85:
            # never written by this test's writer: ends only by a cancel
            start = w + remaining + int(rng.integers(64, 1 << 20))
        else:
            start = w - 8 * n + int(rng.integers(-80, 300))
        start = max(0, start)
        if not far and start + 8 * words + 64 > w + remaining:
            start = max(0, w - 8 * words - int(rng.integers(0, 400)))
            if start + 8 * words > w:
                words = max(1, (w - start) // 8)
        r.ready_prob = float(rng.choice([1.0, 0.8, 0.5, 0.2]))
        return sbm.ReadCmd(band, start, words), int(rng.integers(0, 4))

    def cancel_fn(self, r, cyc):
        b = self.bench
        if r.streams:
            s = r.streams[0]
            c = s.cmd
            # no word yet and the first word's samples not written: waiting for the writer
            waiting = (not s.taken and c.band < b.np and
                       b.bands[c.band].w_at(cyc) < c.start + 8)
            if waiting:
                if cyc - s.accept > WAIT_CANCEL:
                    self.n_wait += 1
                    return True
                return False
            if s.taken and r.rng.random() < 0.005:
                self.n_mid += 1
                return True
            if len(r.streams) > 1 and r.rng.random() < 0.02:
                self.n_two += 1
                return True
            if not s.taken and r.rng.random() < 0.01:
                self.n_early += 1
                return True
        elif r.offer is not None and r.rng.random() < 0.2:
            # an offer with no stream open is taken within a cycle or two: at 0.05 a cycle
            # some seeds saw only two such cancels, below the case's floor of three
            self.n_offer += 1
            return True
        elif self.idle_cancel and r.rng.random() < 0.005:
            self.n_idle += 1
            return True
        return False

    async def body(self):
        b = self.bench
        n = self.cfg["sbuf_words"]
        total = 2 * n + 500 if self.cfg_name == "small" else n + n // 2
        self.stop_gen = False
        self.idle_cancel = True
        self.n_wait = self.n_mid = self.n_two = self.n_early = self.n_offer = self.n_idle = 0
        for band in range(b.np):
            b.write_words(band, make_words(self.rng, total, 3000 + band, 160))
            b.wr_prob[band] = 1.0
        await self.cycles(n // 3)
        for band in range(b.np):
            b.wr_prob[band] = 0.5 + 0.1 * band
        for r in b.readers:
            r.gen = self.gen_cmd
            r.cancel_fn = self.cancel_fn
            r.early = r.port % 2 == 0
        await self.wait_writer()
        self.stop_gen = True
        self.idle_cancel = False
        await self.wait_idle()
        full = sum(len(r.done) for r in b.readers)
        cut = sum(len(r.cancelled) for r in b.readers)
        self.logger.info(f"{full} streams delivered whole, {cut} ended by a cancel; cancels: "
                         f"{self.n_wait} waiting for samples, {self.n_early} before the first "
                         f"word, {self.n_mid} delivering, {self.n_two} with two streams open, "
                         f"{self.n_offer} with only an offer, {self.n_idle} idle")
        if (full < 40 or self.n_wait < 3 or self.n_mid < 5 or self.n_two < 2 or
                self.n_offer < 3):
            self.error("too little coverage of the cancel points")
        ovr = [sum(1 for d in r.done if d[2][-1][2]) for r in b.readers]
        for r in b.readers:
            await self.check_reg(sbm.RD_OVR_COUNT + 4 * r.port, ovr[r.port],
                                 f"RD_OVR_COUNT_{r.port}")
        await self.check_reg(sbm.RD_BUSY, 0, "RD_BUSY")
