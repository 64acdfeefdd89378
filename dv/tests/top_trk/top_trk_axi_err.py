"""Top level: SLVERR on the epoch ring's address range while a channel tracks.

A GPS L1 C/A channel tracks as in top_trk_l1ca. Ring 0 (BURST.LEN 8, no coalescing wait: one
8-beat burst per record) has an error region on ring offsets 0x200 .. 0x3FF of the memory, so
the first burst of record 4 answers SLVERR. Checked against the DMA chapter: the ring stops
(STATUS.STATE = STOP, ERR), logs ERR_ADDR = that burst's address with RESP = SLVERR, raises
RING_ERR (IRQ_STATUS bit 16) and the ERROR line; WR_IDX stays at the last committed record
(0x200) and records 0 .. 3 are bit-exact; while stopped the ring drops and counts the
arriving records (DROP.RING) and issues no burst; tracking goes on: the channel's EPOCH_CNT
and the engine's REC_CNT keep growing. The error region is then removed and the ring restarted
(CTRL.RESTART): the records written from WR_IDX on are later epochs of the same channel,
bit-exact, which shows that the loop write-backs went on while the ring was stopped.
"""

import pyuvm

from acg_agents.axi_mem import RESP_SLVERR
from acg_env import top_trk_stim as stim
from acg_env.top_trk_env import (R_COMMIT, R_CTRL, R_DROP, R_ERR_HI, R_ERR_LO, R_WR_IDX, RING0,
                                 TopTrkTestBase)
from acg_model import signal as sg
from acg_model import top as tm
from acg_model import trk as trkm

CHAN = 1
PRN = 19
N_EPOCHS = 16
ERR_LO = 0x200
ERR_HI = 0x400


@pyuvm.test()
class TopTrkAxiErr(TopTrkTestBase):
    SEED = 6501
    WATCHDOG_CYCLES = 200000
    RING = tm.RingSetup(base=0x2_0000_0000, size_log2=14, burst_len=8, burst_tmo=0)

    async def body(self):
        self.require_tracking()
        cfg = self.cfg
        port = stim.make_port(self.cfg_name, cfg, 0, 20, seed=3)
        sat = stim.with_bits(sg.gps_l1ca(PRN, code_phase=611.1, doppler_hz=-2500.0,
                                         cn0_dbhz=60), 132, 64, seed=8)
        ch = stim.l1ca_channel(CHAN, 0, port, cfg, sat, PRN, 64)
        eps = ch.lane.epoch_samples
        sig, si, sq = stim.rf_stream(port, [sat], 64 + (N_EPOCHS + 1) * eps + 24, cfg,
                                     seed=21)
        prof = stim.profile(port.fs, 33 / sg.CHIP_L1)
        exp = {CHAN: tm.ChannelModel(ch, self.hw, [prof] * trkm.nprof(cfg["num_chan"]),
                                     cfg["num_chan"]).run(si, sq)}
        base = self.RING.base
        self.mem.add_error_region(base + ERR_LO, base + ERR_HI, RESP_SLVERR)
        await self.wr(tm.IRQ_ENABLE, 0xFFFF_00F0)
        await self.start_ring0()
        await self.wr_list(tm.profile_writes(0, prof))
        enable = await self.program_port(port)
        await self.start_channel(ch)
        await self.wr(*enable)
        self.send(0, sig)
        # Ring stop: wait for the error interrupt (record 4 closes about 0.2 ms after the
        # stream start).
        for _ in range(6000):
            if int(self.dut.irq.value) >> 3 & 1:
                break
            await self.cycles("clk_bus", 50)
        else:
            self.error("no ERROR interrupt")
        cnt_at_stop = await self.rd(tm.chan_addr(CHAN, tm.CH_EPOCH_CNT))
        n_bursts = len(self.axi_mon.aw)
        # Let a few more epochs close while the ring is stopped.
        await self.wait_epoch_cnt(CHAN, cnt_at_stop + 4, limit=200000)
        status = await self.ring_status()
        if status & 3 != 3 or not status & 8:
            self.error(f"ring 0 STATUS 0x{status:08x}, STOP with ERR expected")
        lo = await self.rd(RING0 + R_ERR_LO)
        hi = await self.rd(RING0 + R_ERR_HI)
        if lo != (base + ERR_LO) & 0xFFFF_FFFF or hi != (((base + ERR_LO) >> 32) & 0xFF
                                                        | RESP_SLVERR << 16 | 1 << 31):
            self.error(f"ERR_LO 0x{lo:08x} ERR_HI 0x{hi:08x}, expected address "
                       f"0x{base + ERR_LO:x} SLVERR valid")
        wr_idx = await self.rd(RING0 + R_WR_IDX)
        if wr_idx != ERR_LO:
            self.error(f"WR_IDX 0x{wr_idx:x} after the error, 0x{ERR_LO:x} expected")
        irq = await self.rd(tm.IRQ_STATUS)
        if not irq & (1 << tm.IRQB_RING_ERR):
            self.error(f"IRQ_STATUS 0x{irq:08x} without RING_ERR of ring 0")
        if len(self.axi_mon.aw) != n_bursts:
            self.error("bursts issued by the stopped ring")
        # Every closed epoch gives a record: REC_CNT reaches the EPOCH_CNT read first within
        # the engine's close-to-record latency (a few hundred core cycles, a few register
        # reads), and never passes the EPOCH_CNT read after it.
        cnt = await self.rd(tm.chan_addr(CHAN, tm.CH_EPOCH_CNT))
        for _ in range(20):
            recs = await self.rd(tm.TRK_GLB + trkm.GLB_REC_CNT)
            if recs >= cnt:
                break
        cnt_after = await self.rd(tm.chan_addr(CHAN, tm.CH_EPOCH_CNT))
        drop = await self.rd(RING0 + R_DROP)
        if not (cnt >= cnt_at_stop + 4 and cnt <= recs <= cnt_after and drop >> 16 >= 3):
            self.error(f"after the stop: EPOCH_CNT {cnt} then {cnt_after} (at stop "
                       f"{cnt_at_stop}), REC_CNT {recs}, DROP 0x{drop:08x}")
        got, _ = await self.read_ring0()
        self.check_records(exp, got, {CHAN: ERR_LO // 128})
        # Restart: the ring resumes at WR_IDX; later epochs follow.
        self.mem.clear_error_regions()
        await self.wr(RING0 + R_CTRL, 3)
        await self.drain_driver(40)
        await self.wait_epoch_cnt(CHAN, len(exp[CHAN]) - 2)
        await self.wait_dma_idle()
        got, wr_end = await self.read_ring0()
        nxt = self.check_records(exp, got, {CHAN: len(exp[CHAN]) - 2},
                                 gaps={CHAN: [ERR_LO // 128]})
        commit = await self.rd(RING0 + R_COMMIT)
        after = got[ERR_LO // 128:]
        if not after:
            self.error("no record after the restart")
        self.logger.info(f"TOP_TRK_AXI_ERR: ring stopped at 0x{ERR_LO:x} with EPOCH_CNT "
                         f"{cnt_at_stop}; DROP 0x{drop:08x}; after the restart {len(after)} "
                         f"records from epoch {tm.record_key(after[0])[2] if after else None}"
                         f" to {nxt[CHAN] - 1}, COMMIT {commit}, WR_IDX 0x{wr_end:x}")
        self.check_sent(0, sig)
