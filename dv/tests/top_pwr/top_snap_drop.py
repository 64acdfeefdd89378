"""Top level, snapshot records dropped when the ring-3 staging is full.

Port 0 streams at 20.46 Msps. A MODE SIDX capture of 2,400 samples (ten data records of 16
beats) is taken from samples already in the buffer, so that records come faster than a
throttled AXI4 memory (AWREADY and WREADY low in 90% of the cycles) lets the DMA write them:
the ring-3 staging fills and whole records are dropped (results DMA chapter, record port).
Checked against the sample-buffer chapter (Dropped records, End) and dv/acg_model/snap.py:
- at least one data record is dropped, and every record that reaches ring 3 is bit-exact
  against the model's record of its type and SEQ, in order (header, data in increasing SEQ,
  end);
- the end record (if not dropped itself) has END = 0, SAMPLES = 2,400, RECORDS = 10 and DROPS
  = the header and data records missing from ring 3; SNAP_DROP equals that count and
  SNAP_STATUS has DROPPED; the DMA's ring-3 DROP.STAGE equals SNAP_DROP plus one if the end
  record itself was dropped; REC_DROP is raised in IRQ_STATUS;
- with the memory at full speed again a second capture completes with no drop, bit-exact.
Prints TOP_PWR_MEAS: records dropped."""

import pyuvm

from acg_env.top_snap_env import TopSnapTestBase
from acg_model import snap as snm
from acg_model import top as tm

N_BAND = 5000
BLOCKS = 150


@pyuvm.test()
class TopSnapDrop(TopSnapTestBase):
    SEED = 8401

    async def body(self):
        snm.self_check()
        port, sig, si, sq = self.make_stream(N_BAND, seed=31)
        await self.start_ring3()
        await self.start_port(port)
        self.send(0, sig)
        await self.wait_widx(3000)
        seg_sidx, seg_time, decim, gdelay = await self.segment()
        s = 256
        ttag, tv = snm.start_ttag(s, seg_sidx, seg_time, decim, gdelay)
        c = snm.Capture(snap_id=1, mode=snm.MODE_SIDX, band=0, blocks=BLOCKS, start=s,
                        ttag=ttag, ttag_valid=tv, decim=decim)
        self.mem.set_backpressure(aw=0.9, w=0.9)
        await self.program_capture(snm.MODE_SIDX, BLOCKS, sidx=s)
        await self.start_capture()
        st = await self.wait_done()
        self.mem.unblock()
        await self.wait_dma_idle(40000)
        got, wr = await self.read_ring3()
        drop_reg = await self.snap_rd(snm.SNAP_DROP)
        exp_all = {k: b for k, b in snm.records(c, si, sq, self.cfg["smp_bits"],
                                                drops=drop_reg)}
        seen = []
        last = -2
        end_seen = False
        for typ, beats in got:
            f = snm.rec_fields(beats)
            key = {snm.TYPE_HDR: "hdr", snm.TYPE_END: "end"}.get(typ, ("data", f.get("seq")))
            if key not in exp_all:
                self.error(f"ring 3: record type 0x{typ:02x} {f} not expected")
                continue
            order = -1 if key == "hdr" else (1 << 32 if key == "end" else key[1])
            if order <= last:
                self.error(f"ring 3: record {key} out of order")
            last = order
            end_seen = end_seen or key == "end"
            seen.append(key)
            if beats != exp_all[key]:
                bad = [b for b, (x, y) in enumerate(zip(beats, exp_all[key])) if x != y]
                self.error(f"ring 3: record {key} differs from the model in beats {bad[:8]}")
        n_data = c.n_records()
        missing = 1 + n_data - sum(1 for k in seen if k != "end")
        if missing < 1:
            self.error("no record dropped: the staging never filled, the case is not reached")
        if drop_reg != missing:
            self.error(f"SNAP_DROP {drop_reg}, {missing} header and data records missing")
        if not st & snm.STATUS_DROPPED:
            self.error(f"SNAP_STATUS 0x{st:08x} without DROPPED")
        dma_drop = (await self.ring3_drop()) & 0xFFFF
        if dma_drop != drop_reg + (0 if end_seen else 1):
            self.error(f"ring 3 DROP.STAGE {dma_drop}, SNAP_DROP {drop_reg}, end record "
                       f"{'in ring 3' if end_seen else 'dropped'}")
        irq = await self.rd(tm.IRQ_STATUS)
        if not irq & (1 << tm.IRQB_REC_DROP):
            self.error(f"IRQ_STATUS 0x{irq:08x} without REC_DROP")
        # a second capture at full speed
        await self.wr(tm.IRQ_STATUS, 0xFFFF_FFFF)
        c2 = snm.Capture(snap_id=2, mode=snm.MODE_SIDX, band=0, blocks=40, start=1024,
                         ttag=snm.start_ttag(1024, seg_sidx, seg_time, decim, gdelay)[0],
                         ttag_valid=tv, decim=decim)
        await self.program_capture(snm.MODE_SIDX, 40, sidx=1024)
        await self.start_capture()
        await self.wait_done()
        await self.wait_dma_idle(20000)
        got2, _ = await self.read_ring3(wr)
        self.check_capture("full speed", snm.records(c2, si, sq, self.cfg["smp_bits"]), got2)
        await self.check_status("full speed", 2, snm.STATUS_TTAG_VALID if tv else 0,
                                c2.samples)
        self.logger.info(f"TOP_PWR_MEAS snap_drop {self.cfg_name}: {missing} of {1 + n_data} "
                         f"header and data records dropped at a full ring-3 staging, end "
                         f"record {'kept' if end_seen else 'dropped'}")
