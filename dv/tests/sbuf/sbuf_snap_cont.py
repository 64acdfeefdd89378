"""Snapshot capture across a segment start at a later read command's first sample (sample-buffer
chapter, Snapshot capture: a stream discontinuity in the capture stops it with status OVERRUN
and END = 1; Reading: command k starts at S + 240 k and the commands after the first are
continuations, cont = 1; Read ports, Discontinuity).

Band 0 holds 1,200 words with a segment start at D = 8 * 600, written before each capture
(MODE SIDX, 60 blocks: four commands). For S = D - 240, D - 480 and D - 720 the segment starts
at the first sample of command 1, 2 or 3; for S = D - 248, D - 245 and D - 232 inside a
command. Each capture stops at D: END = 1, SAMPLES = 8 * ceil((D - S - 7) / 8) (the whole
words before the word that spans D or starts at it), the samples bit-exact against the
buffer model, the open record padded, SNAP_STATUS with OVERRUN, the snapshot port's RD_OVERRUN
bit. A capture with S = D (the segment base as the first command's start, cont = 0) completes.
The snapshot port's commands of each capture: cont = 0 for the first, 1 for every later one;
each stream is also checked by the read-port checker against the model."""

import pyuvm

from acg_env.sbuf_env import SbufTestBase, make_words
from acg_model import sbuf as sbm

KD = 600
BLOCKS = 60


@pyuvm.test()
class SbufSnapCont(SbufTestBase):
    SEED = 1861
    WATCHDOG_CYCLES = 400000

    def check_conts(self, name, since):
        r = self.bench.readers[self.bench.snap_port]
        cmds = [c for c, acc, _, _ in r.done if acc >= since]
        conts = [c.cont for c in cmds]
        if not cmds or conts != [0] + [1] * (len(cmds) - 1):
            self.error(f"{name}: snapshot commands (start, cont) "
                       f"{[(c.start, c.cont) for c in cmds]}: cont 0 for the first, 1 after")
        return len(cmds)

    async def body(self):
        b = self.bench
        port = b.snap_port
        b.write_words(0, make_words(self.rng, 2 * KD, 1000, 160, disc_at={KD}))
        await self.wait_writer()
        await self.cycles(4)
        d = 8 * KD
        snap_id = 0
        for s in (d - 240, d - 480, d - 720, d - 248, d - 245, d - 232, d):
            name = f"S = D - {d - s}"
            stops = s < d
            samples = 8 * -(-(d - s - 7) // 8) if stops else 16 * BLOCKS
            c0, mark = await self.snap_start(sbm.MODE_SIDX, 0, BLOCKS, sidx=s)
            snap_id += 1
            await self.snap_wait()
            end = sbm.END_OVERRUN if stops else sbm.END_COMPLETE
            summ = await self.snap_check(self.snap_expect(snap_id, sbm.MODE_SIDX, BLOCKS, s,
                                                          c1=c0, end=end, samples=samples),
                                         mark)
            n_cmd = self.check_conts(name, c0)
            ovr = await self.rd(sbm.RD_OVERRUN)
            if bool((ovr >> port) & 1) != stops:
                self.error(f"{name}: RD_OVERRUN 0x{ovr:x}, snapshot port bit {int(stops)} "
                           f"expected")
            await self.wr(sbm.RD_OVERRUN, 1 << port)
            self.logger.info(f"{name}: {n_cmd} commands, end record {summ}")
        b.snap_en = 0
