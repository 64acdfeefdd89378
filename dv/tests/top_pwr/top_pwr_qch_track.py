"""Top level, Q-Channel quiesce under tracking load, exit, and tracking across the gap.

Two channels track short-code satellites (32-chip memory codes, one code period per epoch).
Once both have closed a few epochs the controller drives QREQn low. Checked against the power
chapter (quiesce sequence) and the results DMA chapter:
- the device accepts (QACCEPTn low, QDENY never high); in Q_STOPPED: QCH_STATUS reads
  0x0000_07C2 (Q_STOPPED, the quiesce bits and QACTIVE: channels in RUN); DMA_STATUS
  is idle; every open epoch completed and every record is written: each channel's EPOCH_CNT
  equals its records in ring 0 and the engine's REC_CNT equals all of them; no epoch closes
  while stopped (EPOCH_CNT unchanged over several epoch lengths: the lanes are parked); the
  records so far are bit-exact against dv/acg_model/top.py;
- QREQn high: Q_EXIT then Q_RUN, and tracking continues without a restart: the first record
  of each channel after the gap has RESUME = 1 and equals the model's RESUME epoch for a gap
  of G = PWR_GAP reference epochs (G x 64 band samples), G checked against the write index
  seen at the accept and around the exit (the measured gap depends on bus and sample
  timing); PWR_PROP_CNT counts both channels; every later record is bit-exact against the
  model with that gap;
- the model keeps the carrier locked across the gap.
Prints TOP_PWR_MEAS: bus cycles from QREQn low to QACCEPTn low, the gap G."""

import pyuvm
from cocotb.triggers import RisingEdge

from acg_env import top_pwr_stim as ps
from acg_env.top_pwr_env import (DMA_STATUS, QCH_QACTIVE, QCH_STATUS, QCH_STATUS_STOPPED_IDLE,
                                 TopPwrTestBase)
from acg_model import pwr as pwrm
from acg_model import top as tm
from acg_model import trk as trkm

CHANS = [0, 3]
Q_AT = 8  # epochs closed by both channels before the request
HOLD_EPOCHS = 5  # epochs of band time spent in Q_STOPPED
N_EPOCHS = {"main": 40, "small": 40}


@pyuvm.test()
class TopPwrQchTrack(TopPwrTestBase):
    SEED = 7301

    async def body(self):
        self.require_tracking()
        cfg = self.cfg
        run = ps.ShortCodeRun(self.cfg_name, cfg, CHANS, N_EPOCHS[self.cfg_name], seed=51,
                              doppler=(1200.0, -2100.0), cn0=66.0)
        await self.start_short_run(run)
        await self.wait_all_epochs(Q_AT)
        ans, n_acc = await self.quiesce(limit=100000)
        if ans != "accept":
            self.error(f"quiesce under tracking: answer {ans} after {n_acc} bus cycles")
            await self.exit_quiesce()
            return
        st = await self.rd(QCH_STATUS)
        want = QCH_STATUS_STOPPED_IDLE | QCH_QACTIVE
        if st != want:
            self.error(f"stopped: QCH_STATUS 0x{st:08x}, 0x{want:08x} expected (QACTIVE: "
                       f"channels in RUN)")
        if not (await self.rd(DMA_STATUS)) & 1:
            self.error("stopped: DMA_STATUS not idle")
        cnt0 = await self.epoch_cnts()
        got0, _ = await self.read_ring0()
        by = self.split_by_chan(got0)
        for c in CHANS:
            if len(by.get(c, [])) != cnt0[c]:
                self.error(f"stopped: channel {c} EPOCH_CNT {cnt0[c]}, {len(by.get(c, []))} "
                           f"records in ring 0")
        await self.check_commit_counts(len(got0))
        w_acc = await self.widx()
        # hold: HOLD_EPOCHS epochs of band time (64 band samples = 1,280 bus cycles each)
        for _ in range(HOLD_EPOCHS * 1300):
            await RisingEdge(self.dut.clk_bus)
        cnt1 = await self.epoch_cnts()
        if cnt1 != cnt0:
            self.error(f"epochs closed while stopped: EPOCH_CNT {cnt0} then {cnt1}")
        w_bx = await self.widx()
        await self.exit_quiesce()
        w_ax = await self.widx()
        g = await self.quiesce_gap(w_acc, w_bx, w_ax, run.eps)
        props = await self.rd(pwrm.PWR_BASE + pwrm.PWR_PROP_CNT)
        if props != len(CHANS):
            self.error(f"PWR_PROP_CNT {props}, {len(CHANS)} running channels")
        await self.drain_driver(40)
        await self.settle()
        got, wr = await self.read_ring0()
        by = self.split_by_chan(got)
        gaps = {}
        for s in run.setups:
            c = s.chan
            recs = by.get(c, [])
            k_res = cnt0[c]
            if len(recs) <= k_res:
                self.error(f"channel {c}: no record after the exit ({len(recs)} records)")
            gaps[c] = {k_res: g}
        exp = run.expected(self.hw, gaps=gaps)
        nxt = self.check_records(exp, got, {c: max(1, len(v) - 3) for c, v in exp.items()})
        self.check_resume_flags(got, gaps)
        for s in run.setups:
            ok, e = ps.lock_held(exp[s.chan], 6)
            if not ok:
                self.error(f"model: channel {s.chan} |E_P| {e} (tracking lost across the gap)")
            await self.check_chan_counts(s.chan, nxt[s.chan], exp[s.chan])
        await self.check_commit_counts(len(got))
        self.logger.info(f"TOP_PWR_MEAS qch_track {self.cfg_name}: accept {n_acc} bus cycles "
                         f"after QREQn low with {len(CHANS)} channels tracking; gap G {g} "
                         f"epochs; {len(got)} records bit-exact (WR_IDX 0x{wr:x})")
        self.check_sent(0, run.sig)
        if tm.status_state(await self.rd(tm.chan_addr(CHANS[0], tm.CH_STATUS))) != tm.ST_RUN:
            self.error("channel not in RUN at the end")
