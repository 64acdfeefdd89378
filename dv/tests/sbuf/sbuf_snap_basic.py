"""Snapshot capture, basic captures: register reset values, masks and unmapped offsets; then
captures checked record by record and sample by sample against the buffer model (header in
c0 + 54,
data records of 240 samples with the last one shorter, end record, status registers): MODE
SIDX from samples already in the buffer at an unaligned start, MODE NOW of one block and of
31 blocks following a running writer, a capture of the last band (main configuration), a START
while a capture runs and a START with BLOCKS = 0 (both ignored). The snapshot read port's
streams are also checked by the read-port checker.
"""

import pyuvm

from acg_env.sbuf_env import SbufTestBase, make_words
from acg_model import sbuf as sbm


@pyuvm.test()
class SbufSnapBasic(SbufTestBase):
    SEED = 1801
    WATCHDOG_CYCLES = 300000

    async def body(self):
        b = self.bench
        n = self.cfg["sbuf_words"]
        # Registers after reset
        for off in (sbm.SNAP_CTRL, sbm.SNAP_CMD, sbm.SNAP_BLOCKS, sbm.SNAP_SIDX_LO,
                    sbm.SNAP_SIDX_HI, sbm.SNAP_TIME_LO, sbm.SNAP_TIME_HI, sbm.SNAP_STATUS,
                    sbm.SNAP_START_LO, sbm.SNAP_START_HI, sbm.SNAP_TTAG_LO, sbm.SNAP_TTAG_HI,
                    sbm.SNAP_SAMPLES, sbm.SNAP_DROP):
            v = await self.srd(off)
            if v != 0:
                self.error(f"snapshot register 0x{off:02x} = 0x{v:08x} after reset")
        for off in (0x38, 0x3C, 0x40, 0xFFC):
            await self.srd(off, expect_err=1)
            await self.swr(off, 0xFFFFFFFF, expect_err=1)
        await self.swr(sbm.SNAP_CTRL, 0xFFFFFFFF)
        await self.swr(sbm.SNAP_BLOCKS, 0xFFFFFFFF)
        await self.swr(sbm.SNAP_SIDX_HI, 0xFFFFFFFF)
        for off, want in ((sbm.SNAP_CTRL, 0x33), (sbm.SNAP_BLOCKS, 0xFFFFFF),
                          (sbm.SNAP_SIDX_HI, 0xFFFF)):
            v = await self.srd(off)
            if v != want:
                self.error(f"snapshot register 0x{off:02x} = 0x{v:08x}, expected 0x{want:x}")
        await self.swr(sbm.SNAP_STATUS, 0xFFFFFFFF)  # read-only: ignored
        await self.swr(sbm.SNAP_BLOCKS, 0)
        await self.swr(sbm.SNAP_CMD, sbm.CMD_START)  # BLOCKS = 0: ignored
        v = await self.srd(sbm.SNAP_STATUS)
        if v != 0:
            self.error(f"START with BLOCKS = 0 changed SNAP_STATUS to 0x{v:08x}")
        # Band samples and time mapping
        self.tmap = (20, 37)
        for band in range(b.np):
            await self.wr(sbm.BAND + sbm.BAND_STRIDE * band + sbm.TMAP, (37 << 16) | 20)
            b.write_words(band, make_words(self.rng, n // 2, 1000 + 7 * band, 160))
        await self.wait_writer()
        await self.cycles(4)
        snap_id = 0
        # MODE SIDX, unaligned, from the buffer, 40 blocks (records of 15, 15 and 10 beats)
        w = 8 * len(b.bands[0].words)
        sidx = w - 8 * 600 + 5
        c0, mark = await self.snap_start(sbm.MODE_SIDX, 0, 40, sidx=sidx)
        snap_id += 1
        await self.snap_wait()
        if b.rec_beats[mark][0] - c0 != 54:
            self.error(f"header beat in c0 + {b.rec_beats[mark][0] - c0}, specified c0 + 54")
        await self.snap_check(self.snap_expect(snap_id, sbm.MODE_SIDX, 40, sidx, c1=c0), mark)
        # MODE NOW with a running writer: one block, then 31 blocks following the writer
        b.wr_prob[0] = 1.0 / 40
        b.write_words(0, make_words(self.rng, 600, 10 ** 6, 160))
        for blocks in (1, 31):
            c0, mark = await self.snap_start(sbm.MODE_NOW, 0, blocks)
            snap_id += 1
            start = b.bands[0].w_at(c0)
            if blocks == 31:
                await self.snap_wait(sbm.ST_RUNNING)
                # START while running and ABORT-free: ignored
                await self.swr(sbm.SNAP_CMD, sbm.CMD_START)
            await self.snap_wait()
            await self.snap_check(self.snap_expect(snap_id, sbm.MODE_NOW, blocks, start,
                                                   c1=c0), mark)
        await self.wait_writer()
        b.wr_prob[0] = 1.0
        # Last band (main configuration: band 3), aligned start
        band = b.np - 1
        w = 8 * len(b.bands[band].words)
        sidx = w - 8 * 300
        c0, mark = await self.snap_start(sbm.MODE_SIDX, band, 20, sidx=sidx)
        snap_id += 1
        await self.snap_wait()
        await self.snap_check(self.snap_expect(snap_id, sbm.MODE_SIDX, 20, sidx, band=band,
                                               c1=c0), mark, band=band)
        b.snap_en = 0
        if not b.rec_beats:
            self.error("no record beats seen")
