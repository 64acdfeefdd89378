"""Snapshot capture with a slow ring: the record staging's output is taken in 5 % of the
cycles, so the staging fills and drops records whole; the snapshot unit never stalls its read
port (no overrun) and counts the drops: the end record's DROPS and SNAP_DROP equal the header
and data records presented minus those that left the staging, every record that left the
staging is one that was presented, unchanged, and DROPPED is set. A second capture with the
staging taken every cycle drops none.
"""

import pyuvm

from acg_env.sbuf_env import SbufTestBase, make_words
from acg_model import sbuf as sbm


@pyuvm.test()
class SbufSnapDrop(SbufTestBase):
    SEED = 1831
    WATCHDOG_CYCLES = 300000

    async def body(self):
        b = self.bench
        n = self.cfg["sbuf_words"]
        b.write_words(0, make_words(self.rng, n - 100, 1000, 160))
        await self.wait_writer()
        await self.cycles(4)
        snap_id = 0
        for prob, blocks in ((0.05, 300), (1.0, 90)):
            b.stage_ready_prob = prob
            w = 8 * len(b.bands[0].words)
            sidx = w - 8 * (2 * blocks + 20)
            c0, mark = await self.snap_start(sbm.MODE_SIDX, 0, blocks, sidx=sidx)
            snap_id += 1
            await self.snap_wait()
            b.stage_ready_prob = 1.0
            s = await self.snap_check(self.snap_expect(snap_id, sbm.MODE_SIDX, blocks, sidx,
                                                       c1=c0), mark)
            if not s:
                continue
            print(f"SBUF SNAP DROP ({self.cfg_name}): staging taken with probability {prob}: "
                  f"{s['data_records']} data records, {s['drops_seen']} records dropped")
            if prob < 1.0 and s["drops_seen"] == 0:
                self.error("slow staging: no record dropped (the test does not exercise drops)")
            if prob >= 1.0 and s["drops_seen"] != 0:
                self.error(f"staging taken every cycle: {s['drops_seen']} records dropped")
        b.snap_en = 0
