"""Top level, snapshot capture on host triggers (MODE SIDX and NOW), checked sample by sample.

Port 0 (decimation 4, 20.46 Msps) streams two GPS L1 C/A satellites with noise; ring 3 takes
the snapshot records (cocotbext-axi memory). Checked against the sample-buffer chapter
(section Snapshot capture), the formats chapter (section Snapshot records) and
dv/acg_model/snap.py on the band samples of the front-end model of the RF codes sent:
1. MODE SIDX, S = 200 (samples already in the buffer), BLOCKS = 40 (640 samples: two full
   data records and one of 160 samples): header (MODE, BAND, SNAP_ID 1, BLOCKS, START_SIDX,
   TTAG from the band's segment and TMAP, DECIM), data records (SEQ, FIRST_SIDX, every
   sample), end record (complete, SAMPLES, DROPS 0, RECORDS 3) bit-exact; SNAP_STATUS DONE
   with TTAG_VALID, SNAP_START, SNAP_TTAG, SNAP_SAMPLES, SNAP_DROP;
2. MODE NOW while the stream runs, BLOCKS = 31: S equals the write index in the cycle the
   START write was applied, which lies between the write index read before and after that
   write, and is a multiple of 8; every record bit-exact against the model at that S;
   SNAP_ID 2;
3. MODE SIDX with S 1,500 samples ahead of the writer, BLOCKS = 16: STATE reads ARMED while
   the writer has not reached S + 240, then the capture completes bit-exact (SNAP_ID 3);
4. a START while a capture is RUNNING or ARMED is ignored (SNAP_ID unchanged).
Prints TOP_PWR_MEAS: capture durations in bus cycles."""

import pyuvm
from cocotb.triggers import RisingEdge

from acg_env.top_snap_env import TopSnapTestBase
from acg_model import snap as snm

N_BAND = 6400


@pyuvm.test()
class TopSnapHost(TopSnapTestBase):
    SEED = 8101

    async def capture(self, name, snap_id, mode, blocks, si, sq, sidx=0, since=0,
                      during=None):
        await self.program_capture(mode, blocks, sidx=sidx)
        w0 = await self.widx()
        t0 = self.axi_mon.cycle
        await self.start_capture()
        w1 = await self.widx()
        if during is not None:
            await during()
        st = await self.wait_done()
        dur = self.axi_mon.cycle - t0
        await self.wait_dma_idle(20000)
        s_reg, t_reg, n_reg, d_reg = await self.start_regs()
        seg_sidx, seg_time, decim, gdelay = await self.segment()
        s = sidx if mode == snm.MODE_SIDX else s_reg
        if mode == snm.MODE_NOW and not (w0 <= s <= w1 and s % 8 == 0):
            self.error(f"{name}: MODE NOW start index {s}, write index {w0} before and {w1} "
                       f"after the START write")
        if s_reg != s:
            self.error(f"{name}: SNAP_START {s_reg}, {s} expected")
        ttag, tv = snm.start_ttag(s, seg_sidx, seg_time, decim, gdelay)
        c = snm.Capture(snap_id=snap_id, mode=mode, band=0, blocks=blocks, start=s, ttag=ttag,
                        ttag_valid=tv, decim=decim)
        exp = snm.records(c, si, sq, self.cfg["smp_bits"])
        got, wr = await self.read_ring3(since)
        n = self.check_capture(name, exp, got)
        await self.check_status(name, snap_id, snm.STATUS_TTAG_VALID if tv else 0, c.samples)
        if t_reg != ttag or d_reg != 0:
            self.error(f"{name}: SNAP_TTAG 0x{t_reg:x} (0x{ttag:x} expected), SNAP_DROP "
                       f"{d_reg}")
        self.logger.info(f"{name}: S {s}, {n} samples compared, {len(got)} records, "
                         f"{dur} bus cycles from START to DONE seen, STATUS 0x{st:08x}")
        return wr, dur

    async def body(self):
        snm.self_check()
        port, sig, si, sq = self.make_stream(N_BAND, seed=17)
        await self.start_ring3()
        await self.start_port(port)
        self.send(0, sig)
        await self.wait_widx(1200)
        meas = []
        wr, d = await self.capture("SIDX in buffer", 1, snm.MODE_SIDX, 40, si, sq, sidx=200)
        meas.append(d)
        wr, d = await self.capture("NOW", 2, snm.MODE_NOW, 31, si, sq, since=wr)
        meas.append(d)
        ahead = (await self.widx()) + 1500

        async def armed_and_restart():
            st = await self.snap_rd(snm.SNAP_STATUS)
            if snm.status_state(st) != snm.ST_ARMED:
                self.error(f"capture ahead of the writer: SNAP_STATUS 0x{st:08x}, ARMED "
                           f"expected")
            await self.start_capture()  # ignored: not IDLE or DONE
            st2 = await self.snap_rd(snm.SNAP_STATUS)
            if snm.status_id(st2) != 3:
                self.error(f"START while ARMED changed SNAP_ID: 0x{st2:08x}")

        wr, d = await self.capture("SIDX ahead", 3, snm.MODE_SIDX, 16, si, sq, sidx=ahead,
                                   since=wr, during=armed_and_restart)
        meas.append(d)
        await self.drain_driver(40)
        drop = await self.ring3_drop()
        if drop:
            self.error(f"ring 3 DROP 0x{drop:08x}")
        irq = await self.rd(0x00100)
        if irq & 0xFFFF_0000:
            self.error(f"error interrupt status 0x{irq:08x}")
        self.check_sent(0, sig)
        for _ in range(10):
            await RisingEdge(self.dut.clk_bus)
        self.logger.info(f"TOP_PWR_MEAS snap_host {self.cfg_name}: START to DONE {meas} bus "
                         f"cycles (640, 496, 256 samples), ring 3 WR_IDX 0x{wr:x}")
