"""Read latency and rate. First-word latency of a single reader with the samples written and
no bank conflict (A + 7 aligned, A + 8 unaligned, sbuf.rst, cycle behaviour), and the
writer-to-reader latency (a word written in cycle t is delivered from t + 5). Then every read
port streams a long command on band 0 with data_ready high, with the writer idle and with the
writer at the fastest port rate (decimation 4: one word per 8 * 4 sample cycles = 160 core
cycles): the words per core cycle of every port (over its own first to last word) are
measured and printed, then with the writer at one word every 8 cycles (20 times the fastest
port rate, each write taking a bank cycle). With the writer idle and at one word every 160
cycles each lane must sustain one word a cycle, at least 0.98 words a cycle, in both
configurations (requirement: a lane streaming one word a cycle keeps its rate with the other
readers on the same band). In all three runs every port is also checked against its
guaranteed rate (sample-buffer chapter, read priorities), computed by the model from the
port's span and the words written in it: each lane 0.98 with two or more banks, the
single-bank lane the cycles left by the writer and the aged grants, each background port
(acquisition, snapshot) its minimum share, over its own stream and over lane 0's stream while
every port reads, so that no reader is starved.
"""

import pyuvm

from acg_env.sbuf_env import SbufTestBase, make_words
from acg_model import sbuf as sbm


@pyuvm.test()
class SbufRate(SbufTestBase):
    SEED = 1501
    WATCHDOG_CYCLES = 200000
    LANE_RATE_MIN = 0.98

    async def body(self):
        b = self.bench
        n = self.cfg["sbuf_words"]
        lanes = self.cfg["num_lanes"]
        b.write_words(0, make_words(self.rng, n, 1000, 160))
        await self.wait_writer()
        await self.cycles(4)
        w = 8 * len(b.bands[0].words)
        for off, exp in ((0, 7), (3, 8)):
            b.issue(0, sbm.ReadCmd(0, w - 800 + off, 4))
            await self.wait_idle()
            _, acc, taken, first = b.readers[0].done[-1]
            if first - acc != exp:
                self.error(f"first word (offset {off}) at A + {first - acc}, specified A + {exp}")
        # Writer to reader: read the next word as soon as it can be delivered.
        b.issue(0, sbm.ReadCmd(0, w, 1))
        await self.cycles(30)
        b.write_words(0, make_words(self.rng, 1, 99999, 160))
        await self.wait_idle()
        _, _, taken, _ = b.readers[0].done[-1]
        t_wr = b.bands[0].words[w // 8].cycle
        if taken[0][0] - t_wr != sbm.WR_TO_DATA:
            self.error(f"word written in cycle {t_wr} delivered in {taken[0][0]}, specified "
                       f"t + {sbm.WR_TO_DATA}")
        # All readers on band 0.
        length = 1500 if self.cfg_name == "main" else 800
        for phase, wr_every, check in (("writer idle", 0, True),
                                       ("writer 1 word / 160 cycles", 160, True),
                                       ("writer 1 word / 8 cycles", 8, False)):
            w = 8 * len(b.bands[0].words)
            if wr_every:
                b.wr_prob[0] = 1.0 / wr_every
                b.write_words(0, make_words(self.rng, length * 4 // wr_every + 20, 10 ** 7,
                                            160))
            marks = [len(r.done) for r in b.readers]
            for r in b.readers:
                start = w - 8 * (length + 100) - 8 * 13 * r.port + 3 * r.port
                b.issue(r.port, sbm.ReadCmd(0, start, length))
            while not all(len(r.done) > m for r, m in zip(b.readers, marks)):
                await self.cycles(1)
            rates = []
            guar = []
            for r, m in zip(b.readers, marks):
                cmd, acc, taken, first = r.done[m]
                span = taken[-1][0] - first + 1
                writes = sum(1 for wd in b.bands[0].words if first <= wd.cycle <= taken[-1][0])
                rates.append(len(taken) / span)
                guar.append(sbm.guaranteed_words(self.cfg, r.port, span, writes) / span)
                if len(taken) != length:
                    self.error(f"{phase}: port {r.port} stream of {len(taken)} words")
            names = [f"lane{k}" for k in range(lanes)] + ["acq", "snap"]
            text = ", ".join(f"{nm} {rt:.3f} (guaranteed {g:.3f})"
                             for nm, rt, g in zip(names, rates, guar))
            self.logger.info(f"read rate, words per core cycle, all ports on band 0, "
                             f"{phase}: {text}")
            print(f"SBUF READ RATE ({self.cfg_name}, {phase}): {text}")
            for k in range(lanes if check else 0):
                if rates[k] < self.LANE_RATE_MIN:
                    self.error(f"{phase}: lane {k} reads {rates[k]:.3f} words a cycle, "
                               "required one word a cycle")
            for nm, rt, g in zip(names, rates, guar):
                if rt < g:
                    self.error(f"{phase}: {nm} reads {rt:.3f} words a cycle, guaranteed "
                               f"{g:.3f}")
            # Starvation: each background port's words inside lane 0's span, while every
            # port streams (a port that only reads after the lanes finish fails here).
            _, _, ltaken, lfirst = b.readers[0].done[marks[0]]
            lo, hi = lfirst, ltaken[-1][0]
            span = hi - lo + 1
            writes = sum(1 for wd in b.bands[0].words if lo <= wd.cycle <= hi)
            conc = []
            for r, m in zip(b.readers[lanes:], marks[lanes:]):
                taken = r.done[m][2]
                n_in = sum(1 for t in taken if lo <= t[0] <= hi)
                g = sbm.guaranteed_words(self.cfg, r.port, span, writes) / span
                conc.append((n_in / span, g))
                if n_in / span < g:
                    self.error(f"{phase}: port {r.port} reads {n_in / span:.3f} words a cycle "
                               f"during lane 0's stream, guaranteed {g:.3f}")
            text = ", ".join(f"{nm} {rt:.3f} (guaranteed {g:.3f})"
                             for nm, (rt, g) in zip(names[lanes:], conc))
            print(f"SBUF READ RATE ({self.cfg_name}, {phase}, during lane 0's stream): {text}")
            await self.wait_writer()
            b.wr_prob[0] = 1.0
