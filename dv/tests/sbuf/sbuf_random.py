"""Random writer and random readers on every read port: random bands (including, in the
one-band configuration, bands that do not exist), random start offsets behind the writer,
near it (waiting for samples), at the overwrite point and beyond it, random lengths and random
data_ready backpressure, with the writer wrapping the buffer several times and occasional
discontinuities; random continuation bits (cont), with some commands started exactly at a
segment start D or a few words before it (aligned or not), so that the checker sees the
continuation rule (a segment at D = start ends a stream with cont = 1 at word 0, not one with
cont = 0) under traffic. Every word of every stream is checked against the model's checker
rules, the write index every cycle, the overrun event every cycle, and the registers at the
end.
"""

import pyuvm

from acg_env.sbuf_env import SbufTestBase, make_words
from acg_model import sbuf as sbm


@pyuvm.test()
class SbufRandom(SbufTestBase):
    SEED = 1201
    WATCHDOG_CYCLES = 400000

    def gen_cmd(self, r, cyc):
        if self.stop_gen:
            return None
        rng = r.rng
        b = self.bench
        np_ = b.np
        n = self.cfg["sbuf_words"]
        band = int(rng.integers(0, np_))
        if np_ == 1 and rng.random() < 0.04:
            band = int(rng.integers(1, 4))
        w = b.bands[band].w_at(cyc) if band < np_ else 0
        remaining = 8 * len(b.wr_queue[band]) if band < np_ else 0
        kind = rng.random()
        words = int(rng.integers(1, 49))
        if kind < 0.45:
            start = w - int(rng.integers(8, max(9, int(0.9 * 8 * n))))
        elif kind < 0.6:
            start = w + int(rng.integers(-64, 64))
            words = int(rng.integers(1, 17))
        elif kind < 0.8:
            start = w - 8 * n + int(rng.integers(-80, 300))
            words = int(rng.integers(1, 65))
        elif kind < 0.9:
            start = w - 8 * n - int(rng.integers(8, 2000))
        else:
            start = w + int(rng.integers(0, 200))
            words = int(rng.integers(1, 9))
        if start < 0:
            start = int(rng.integers(0, max(1, w)))
        if band < np_ and start + 8 * words + 64 > w + remaining:
            # Would wait for samples the writer never writes: read old samples instead.
            start = max(0, w - 8 * words - int(rng.integers(0, 400)))
            if start + 8 * words > w:
                words = max(1, (w - start) // 8)
        cont = int(rng.random() < 0.5)
        if band < np_ and rng.random() < 0.3:
            # at or just before a segment start that is written and not near the overwrite
            # point: start = D - 8k, or unaligned around D
            segs = [x for x in b.bands[band].seg_starts
                    if w - 8 * n + 1024 < x and x + 8 * 17 <= w]
            if segs:
                seg = int(rng.choice(segs))
                words = int(rng.integers(1, 17))
                start = seg - 8 * int(rng.integers(0, 4))
                if rng.random() < 0.3:
                    start += int(rng.integers(-7, 8))
                start = max(0, start)
                if start == seg and seg > 0:
                    self.at_seg[cont] += 1
        r.ready_prob = float(rng.choice([1.0, 1.0, 0.8, 0.5, 0.2, 0.05]))
        return sbm.ReadCmd(band, start, words, cont), int(rng.integers(0, 6))

    async def body(self):
        b = self.bench
        n = self.cfg["sbuf_words"]
        total = 3 * n + 500 if self.cfg_name == "small" else n + n // 2
        self.stop_gen = False
        self.at_seg = [0, 0]  # commands with start = a discontinuity's segment start, by cont
        for band in range(b.np):
            disc = set(int(x) for x in self.rng.integers(n // 4, total, size=3))
            b.write_words(band, make_words(self.rng, total, 1000 + band, 160, disc))
            b.wr_prob[band] = 1.0
        await self.cycles(n // 3)
        for band in range(b.np):
            b.wr_prob[band] = 0.6 + 0.1 * band
        for r in b.readers:
            r.gen = self.gen_cmd
            # Even ports offer the next command as soon as the previous one is accepted.
            r.early = r.port % 2 == 0
        await self.wait_writer()
        self.stop_gen = True
        await self.wait_idle()
        streams = sum(len(r.done) for r in b.readers)
        ovr = [sum(1 for d in r.done if d[2][-1][2]) for r in b.readers]
        self.logger.info(f"{streams} streams, overrun words per port {ovr}, "
                         f"{b.wstat_checks} writer-status cycles checked")
        if streams < 40 or sum(ovr) < 3:
            self.error(f"too little coverage: {streams} streams, {sum(ovr)} overruns")
        self.logger.info(f"commands starting at a discontinuity: {self.at_seg[0]} with "
                         f"cont = 0, {self.at_seg[1]} with cont = 1")
        if min(self.at_seg) < 1:
            self.error(f"too little coverage: {self.at_seg} commands at a discontinuity "
                       f"(cont 0, 1)")
        for band in range(b.np):
            await self.check_band_regs(band)
        mask = 0
        for r in b.readers:
            await self.check_reg(sbm.RD_OVR_COUNT + 4 * r.port, ovr[r.port],
                                 f"RD_OVR_COUNT_{r.port}")
            if ovr[r.port]:
                mask |= 1 << r.port
        await self.check_reg(sbm.RD_OVERRUN, mask, "RD_OVERRUN")
        await self.wr(sbm.RD_OVERRUN, mask)
        await self.check_reg(sbm.RD_OVERRUN, 0, "RD_OVERRUN after write-one-to-clear")
        await self.check_reg(sbm.RD_BUSY, 0, "RD_BUSY")
