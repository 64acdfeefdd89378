"""Back-to-back streams on one port: the next command is offered as soon as the previous one
is accepted (as a lane offers the next slot's stream with its grant), with every sample already
written and data_ready at the lane's pace (one word a cycle in the main configuration, one every
other cycle in the smallest, whose lane takes four samples a cycle). Every word of every stream is checked by the bench against the
model's checker rules; the test measures the idle cycles on data_o between the last word of a
stream and the first word of the next beyond the lane's pace, and checks them against the
sample-buffer chapter
(command acceptance): none when the previous stream delivers at least as many words after its
last entry request as the next stream's first-word latency (A + 7 aligned, A + 8 unaligned),
that is for aligned next streams after a stream of at least 8 words; at most one for unaligned
ones. It also checks that a port never holds more than two streams (bench). Prints the gaps
(line SBUF B2B)."""

import pyuvm

from acg_env.sbuf_env import SbufTestBase, make_words
from acg_model import sbuf as sbm


@pyuvm.test()
class SbufB2b(SbufTestBase):
    SEED = 1701
    WATCHDOG_CYCLES = 100000

    async def body(self):
        b = self.bench
        n = self.cfg["sbuf_words"]
        b.write_words(0, make_words(self.rng, n // 2, 1000, 160))
        await self.wait_writer()
        await self.cycles(4)
        w = 8 * len(b.bands[0].words)
        r = b.readers[0]
        r.early = True
        period = 1 if self.cfg["lane_smp"] == 8 else 2
        r.ready_fn = lambda cyc: cyc % period == 0
        lengths = [16, 16, 24, 48, 8, 9, 16, 32, 12, 20, 64, 16, 4, 1, 2, 16, 16]
        start = w - 8 * (n // 4)
        plan = []
        for k, words in enumerate(lengths):
            off = 0 if k % 3 else int(self.rng.integers(1, 8))
            plan.append(sbm.ReadCmd(0, start + off, words))
            start += 8 * words + 8
        mark = len(r.done)
        for c in plan:
            b.issue(0, c)
        await self.wait_idle()
        done = r.done[mark:]
        if len(done) != len(plan):
            self.error(f"{len(done)} streams finished, {len(plan)} issued")
            return
        gaps = []
        for k in range(1, len(done)):
            prev_taken = done[k - 1][2]
            first = done[k][2][0][0]
            gap = first - prev_taken[-1][0] - period
            gaps.append(gap)
            prev_words = len(prev_taken)
            aligned = plan[k].start % 8 == 0
            if prev_words >= 8:
                limit = 0 if aligned else 1
                if gap > limit:
                    self.error(f"stream {k} ({'aligned' if aligned else 'unaligned'}) after a "
                               f"{prev_words}-word stream: {gap} idle cycles, at most {limit}")
        self.logger.info(f"SBUF B2B gaps between back-to-back streams (cycles): {gaps}")
