"""Top level, closed-loop GPS L1 C/A tracking end to end: one satellite with Doppler and data
bits (one bit every four 33-chip epochs) on RF port 0 at 81.84 Msps, front end decimating by
20 to 4.092 Msps; loop profile 0, ring 0 and one channel (dual-LFSR C/A code, 33-chip epochs,
start with a carrier error of 150 Hz and a code error of 0.1 chip) programmed through
AXI4-Lite; the block tracks for the whole stream; half-way through, a host shadow commit
(loop words of the window, CMD.UPDATE) turns on carrier aiding (AID_EN, AID_FW = 120 Hz),
issued between two EPOCH_CNT reads well away from a boundary, so it applies to the epoch after
the open one (shadow rule); a shadow write while UPD_PENDING must be refused. Every epoch
record in ring 0 (cocotbext-axi memory) is compared bit for bit with dv/acg_model/top.py (band
samples from the front-end model of the RF codes sent, lane, loop engine, NCO write-back rule
with the host commit, quiet lock unit). Also
checked: the channel's EPOCH_CNT and LAST_TAG, the engine's REC_CNT, a ring-0 threshold
event, no error interrupt, no drop. Measurements (line TOP_TRK_MEAS): lane busy fraction,
epoch close to NCO write-back latency, ring-0 write-data utilization with coalescing
(BURST.LEN 16, timeout 30000 bus cycles).
"""

import pyuvm

from acg_env import top_trk_stim as stim
from acg_env.top_trk_env import R_DROP, RING0, TopTrkTestBase
from acg_model import signal as sg
from acg_model import top as tm
from acg_model import trk as trkm

N_EPOCHS = {"main": 12, "small": 12}
CHAN = 3
PRN = 5


@pyuvm.test()
class TopTrkL1ca(TopTrkTestBase):
    SEED = 6101
    WATCHDOG_CYCLES = 150000
    RING = tm.RingSetup(base=0x1_2340_0000, size_log2=16, burst_len=16, burst_tmo=30000,
                        irq_count=2, irq_tmo=4000)

    async def body(self):
        tm.self_check()
        self.require_tracking()
        cfg = self.cfg
        n_ep = N_EPOCHS[self.cfg_name]
        port = stim.make_port(self.cfg_name, cfg, 0, 20, seed=3)
        sat = stim.with_bits(sg.gps_l1ca(PRN, code_phase=211.4, doppler_hz=1800.0,
                                         cn0_dbhz=60), 132, 64, seed=7)
        sidx = 100
        ch = stim.l1ca_channel(CHAN, 0, port, cfg, sat, PRN, sidx)
        self.ch_setup = ch
        eps = ch.lane.epoch_samples
        sig, si, sq = stim.rf_stream(port, [sat], sidx + (n_ep + 1) * eps + 24, cfg,
                                     seed=11)
        prof = stim.profile(port.fs, 33 / sg.CHIP_L1)
        def model_of():
            return tm.ChannelModel(ch, self.hw, [prof] * trkm.nprof(cfg["num_chan"]),
                                   cfg["num_chan"])

        exp = {CHAN: model_of().run(si, sq)}
        if len(exp[CHAN]) < n_ep:
            self.error(f"model: {len(exp[CHAN])} epochs for {n_ep}")
        self.applied = None
        aid = ch.trk.copy()
        aid.aid_en = 1
        aid.aid_fw = int(round(120.0 / port.fs * 2 ** 32))

        async def update():
            await self.host_update(CHAN, aid, n_ep // 2)

        got, wr = await self.run_tracking([(port, sig)], [ch], prof,
                                          wait_epochs={CHAN: len(exp[CHAN]) - 2},
                                          during=update)
        if self.applied is not None:
            exp = {CHAN: model_of().run(si, sq, updates=[tm.HostUpdate(trk=aid,
                                                                       epoch=self.applied)])}
        nxt = self.check_records(exp, got, stim.min_records(exp, 2))
        n = nxt[CHAN]
        await self.check_chan_counts(CHAN, n, exp[CHAN])
        rec = await self.rd(tm.TRK_GLB + trkm.GLB_REC_CNT)
        if rec != n:
            self.error(f"REC_CNT {rec}, {n} records in ring 0")
        irq = await self.rd(tm.IRQ_STATUS)
        if irq & 0xFFFF_0000:
            self.error(f"error interrupt status 0x{irq:08x}")
        if not irq & (1 << tm.IRQB_RING_THRESH):
            self.error("no ring-0 threshold event")
        drop = await self.rd(RING0 + R_DROP)
        if drop:
            self.error(f"ring 0 DROP 0x{drop:08x}")
        m = await self.measure(f"l1ca {self.cfg_name}")
        if m["beats"] < 8 * n:
            self.error(f"{m['beats']} W beats for {n} records")
        e_p = [abs(trkm.sgn(trkm.unpack_record(e.beats)["e_p"], 16)) for e in exp[CHAN][-6:]]
        self.logger.info(f"TOP_TRK_L1CA: {n} records bit-exact in ring 0 (WR_IDX 0x{wr:x}); "
                         f"model |E_P| of the last epochs {e_p}")

    async def host_update(self, chan, trk_cfg, epoch):
        """Shadow commit of a running channel through the window: once EPOCH_CNT has reached
        'epoch' and the write-back is long past (2,000 core cycles), write the loop words
        of the shadow bank and CMD.UPDATE between two EPOCH_CNT reads. With no boundary
        between the reads (an epoch lasts 13,200 core cycles) the request was answered
        before the next boundary capture, so the commit applies to the epoch after the one
        open (channel chapter, shadow rule)."""
        await self.wait_epoch_cnt(chan, epoch, limit=400000)
        await self.cycles("clk_core", 2000)
        v1 = await self.rd(tm.chan_addr(chan, tm.CH_EPOCH_CNT))
        for off, val in tm.shadow_writes(self.ch_setup.lane, trk_cfg, self.cfg["num_fingers"]):
            if off >= tm.CH_LOOP_CTRL:
                await self.wr(tm.chan_addr(chan, off), val)
        await self.wr(tm.chan_addr(chan, tm.CH_CMD), tm.CMD_UPDATE)
        st = await self.rd(tm.chan_addr(chan, tm.CH_STATUS))
        v2 = await self.rd(tm.chan_addr(chan, tm.CH_EPOCH_CNT))
        if v1 != v2:
            self.error(f"the update raced a boundary (EPOCH_CNT {v1} then {v2})")
            return
        if not st & tm.STATUS_UPD_PENDING:
            self.error(f"STATUS 0x{st:08x} without UPD_PENDING after CMD.UPDATE")
        # A shadow write while the request is pending is refused (err) and changes nothing.
        v, resp = await self.axil.read32(tm.chan_addr(chan, tm.CH_AID_FW))
        resp_w = await self.axil.write32(tm.chan_addr(chan, tm.CH_AID_FW), 0)
        st2 = await self.rd(tm.chan_addr(chan, tm.CH_STATUS))
        if st2 & tm.STATUS_UPD_PENDING and (resp_w != 2 or not st2 & tm.STATUS_SHADOW_ERR):
            self.error(f"shadow write while UPD_PENDING answered {resp_w}, STATUS 0x{st2:08x}")
        await self.wait_epoch_cnt(chan, v1 + 2, limit=400000)
        st3 = await self.rd(tm.chan_addr(chan, tm.CH_STATUS))
        if st3 & (tm.STATUS_UPD_PENDING | tm.STATUS_APPLY):
            self.error(f"STATUS 0x{st3:08x}: update still pending two boundaries later")
        await self.wr(tm.chan_addr(chan, tm.CH_STATUS), tm.STATUS_SHADOW_ERR)
        self.applied = v1 + 1
        self.logger.info(f"host update (AID_EN, AID_FW) answered with EPOCH_CNT {v1}: first "
                         f"epoch with it {self.applied}; AID_FW read 0x{v:08x} (resp {resp})")
