"""Top level, QACTIVE and PWR_STATUS.WORK_PENDING with an acquisition job pending (power
chapter, Quiesce: QACTIVE is the registered OR of the synchronized work_pending and NOT idle_o
of the DMA, high while any channel runs, a job is pending or running, or a record is staged or
in flight; register map, Q-Channel).

No channel runs; one GPS L1 C/A satellite (PRN 7) on RF port 0, decimated by 20, is in the
buffer before the jobs; search jobs as in top_pwr_qch_job (one Doppler pass, one non-coherent
sum) with their records on ring 1. Checked:
0. with nothing to do and the DMA idle: QACTIVE low, QCH_STATUS 0x0000_0418, WORK_PENDING 0;
1. Q_RUN, JQ_CTRL.HOLD = 1, job 0x61 submitted (JQ_PENDING shows entry 0): QACTIVE rises
   within QACTIVE_BOUND bus cycles of the submit's answer and stays high while the job waits
   (HOLD_BUS bus cycles) and then runs, up to its record being in memory (ring-1 WR_IDX);
   QCH_STATUS.QACTIVE and WORK_PENDING read 1 while it waits; the record is in memory when
   the last AXI write response of the job's record arrives, and QACTIVE falls only after it;
   once the DMA is idle, QACTIVE and WORK_PENDING are 0 again; the record bit-exact against
   the engine and job-queue models;
2. a quiesce accepted with nothing pending (Q_STOPPED, QACTIVE low, QCH_STATUS
   0x0000_0782), then job 0x62 submitted: it stays PENDING (no job starts in a quiesce),
   QACTIVE rises within QACTIVE_BOUND bus cycles and stays high (QCH_STATUS 0x0000_07C2,
   WORK_PENDING 1) for HOLD_BUS bus cycles; after the exit the job runs, QACTIVE is high until
   its record is written and low afterwards; record bit-exact.
Prints TOP_PWR_MEAS: bus cycles from the submit's answer to QACTIVE high."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from acg_env import top_trk_stim as stim
from acg_env.top_acq_env import RING1, desc_words, rec_bytes
from acg_env.top_pwr_env import (PWR_STATUS_WORK_PENDING, QCH_QACTIVE, QCH_STATUS,
                                 QCH_STATUS_RUN_IDLE, QCH_STATUS_STOPPED_IDLE,
                                 TopPwrAcqTestBase)
from acg_model import acq as am
from acg_model import jobq as jm
from acg_model import pwr as pwrm
from acg_model import signal as sg
from acg_env.top_trk_env import R_WR_IDX
from acg_model import top as tm

START = 64
COH = {"main": 2, "small": 4}
NONCOH = 1
DSTEP = {"main": 1000.0, "small": 2000.0}
PRN = 7
QACTIVE_BOUND = 100  # bus cycles from a submit's answer to QACTIVE high (the synchronizers)
IDLE_BOUND = 200  # bus cycles from the DMA idle seen to QACTIVE low
HOLD_BUS = 3000  # bus cycles a job is held pending


@pyuvm.test()
class TopPwrQchPending(TopPwrAcqTestBase):
    SEED = 7451

    async def work_bits(self, what, want):
        """QCH_STATUS.QACTIVE and PWR_STATUS.WORK_PENDING both equal to want."""
        q = await self.rd(QCH_STATUS)
        p = await self.rd(pwrm.PWR_BASE + pwrm.PWR_STATUS)
        if bool(q & QCH_QACTIVE) != want or bool(p & PWR_STATUS_WORK_PENDING) != want:
            self.error(f"{what}: QCH_STATUS 0x{q:08x}, PWR_STATUS 0x{p:08x}: QACTIVE and "
                       f"WORK_PENDING {int(want)} expected")
        return q

    async def watch(self):
        """Sim time (ps) of every QACTIVE change and of every AXI write response (B), sampled
        at each bus clock edge."""
        d = self.dut
        self.q_changes = []
        self.b_times = []
        last = None
        while True:
            await RisingEdge(d.clk_bus)
            await ReadOnly()
            t = get_sim_time("ps")
            v = int(d.qactive.value)
            if v != last:
                self.q_changes.append((t, v))
                last = v
            if int(d.m_axi_bvalid.value) and int(d.m_axi_bready.value):
                self.b_times.append(t)

    async def wait_qactive(self, what):
        """Bus cycles until the QACTIVE pin is high (None at the bound, an error); the time
        of that edge in self.t_hi."""
        for n in range(QACTIVE_BOUND):
            if int(self.dut.qactive.value) == 1:
                self.t_hi = get_sim_time("ps")
                return n
            await RisingEdge(self.dut.clk_bus)
        self.error(f"{what}: QACTIVE low {QACTIVE_BOUND} bus cycles after the submit")
        self.t_hi = get_sim_time("ps")
        return None

    def check_held(self, what, t0, t1=None):
        """QACTIVE never low between times t0 and t1 (now by default)."""
        t1 = get_sim_time("ps") if t1 is None else t1
        falls = [t for t, v in self.q_changes if t0 < t <= t1 and v != 1]
        if falls:
            self.error(f"{what}: QACTIVE fell at {falls[:4]} ps (high from {t0} to {t1} ps "
                       f"expected)")

    async def wait_qactive_low(self, what):
        for _ in range(IDLE_BOUND):
            if int(self.dut.qactive.value) == 0:
                return
            await RisingEdge(self.dut.clk_bus)
        self.error(f"{what}: QACTIVE still high {IDLE_BOUND} bus cycles after the DMA idle")

    async def run_held_job(self, name, n_fin, limit, t_hi):
        """The held job runs (HOLD cleared or the quiesce left): QACTIVE high from t_hi until
        the last write response of its record, low once the DMA is idle."""
        n_b = len(self.b_times)
        await self.wait_finished(n_fin, limit)
        await self.wait_dma_idle(20000)
        wr1 = await self.rd(RING1 + R_WR_IDX)
        if wr1 != n_fin * rec_bytes(self.cfg):
            self.error(f"{name}: ring-1 WR_IDX 0x{wr1:x} once JQ_FINISHED = {n_fin}")
        if len(self.b_times) == n_b:
            self.error(f"{name}: no AXI write response for the job's record")
            return
        self.check_held(f"{name}, from the submit to the record's last write response", t_hi,
                        self.b_times[-1])
        await self.wait_qactive_low(name)
        await self.work_bits(f"{name}: record written, DMA idle", False)

    async def body(self):
        am.self_check()
        cfg = self.cfg
        N = cfg["acq_taps"]
        d = self.dut
        cocotb.start_soon(self.watch())
        port = stim.make_port(self.cfg_name, cfg, 0, 20, seed=3)
        sat = sg.gps_l1ca(PRN, code_phase=300.25, doppler_hz=2000.0, cn0_dbhz=57.0)
        mp = COH[self.cfg_name] * N
        n_band = START + 4 * mp * NONCOH + 64
        sig, si, sq = stim.rf_stream(port, [sat], n_band, cfg, seed=29)
        band = am.BandSamples(si, sq, cfg["smp_bits"])
        jobs = {jid: self.make_job(jid, port, sat, si, sq, PRN, START, COH[self.cfg_name],
                                   NONCOH, DSTEP[self.cfg_name]) for jid in (0x61, 0x62)}
        model = am.AcqModel(cfg)
        res = {jid: model.run_job(j, band) for jid, j in jobs.items()}
        words = {jid: desc_words(j) for jid, j in jobs.items()}
        await self.start_ring1()
        writes, enable = tm.fe_writes(port, cfg["fe_taps_per_phase"])
        await self.wr_list(writes)
        await self.wr(*enable)
        self.send(0, sig)
        await self.drain_driver(40)
        for _ in range(400):
            await RisingEdge(d.clk_core)
        limit = 40 * COH[self.cfg_name] * NONCOH * N * 4 + 40000
        meas = []
        # 0. nothing to do
        if int(d.qactive.value):
            self.error("QACTIVE high with no channel, no job and the DMA idle")
        st = await self.work_bits("idle", False)
        if st != QCH_STATUS_RUN_IDLE:
            self.error(f"idle: QCH_STATUS 0x{st:08x}, 0x{QCH_STATUS_RUN_IDLE:08x} expected")
        # 1. a job held by JQ_CTRL.HOLD
        await self.wr(jm.GLB_BASE + jm.GLB_CTRL, 1)
        if int(d.qactive.value):
            self.error("QACTIVE high with JQ_CTRL.HOLD set and nothing submitted")
        await self.submit(0, words[0x61])
        n = await self.wait_qactive("HOLD, one job pending")
        meas.append(n)
        t_hi = self.t_hi
        pend = await self.rd(jm.GLB_BASE + jm.GLB_PENDING)
        if pend != 1:
            self.error(f"HOLD: JQ_PENDING 0x{pend:x}, entry 0 expected")
        await self.work_bits("HOLD, one job pending", True)
        await self.cycles("clk_bus", HOLD_BUS)
        await self.work_bits(f"HOLD, one job pending after {HOLD_BUS} bus cycles", True)
        st0 = await self.rd(jm.desc_addr(0, 15))
        if st0 & 3 != jm.PENDING:
            self.error(f"HOLD: entry 0 word 15 0x{st0:08x}, PENDING expected")
        self.check_held("HOLD, one job pending", t_hi)
        await self.wr(jm.GLB_BASE + jm.GLB_CTRL, 0)
        await self.run_held_job("HOLD job", 1, limit, t_hi)
        # 2. a quiesce accepted, then a job submitted
        ans, n_acc = await self.quiesce(limit=4000)
        if ans != "accept":
            self.error(f"quiesce with nothing pending: answer {ans} after {n_acc} bus cycles")
            await self.exit_quiesce()
            return
        st = await self.rd(QCH_STATUS)
        if st != QCH_STATUS_STOPPED_IDLE:
            self.error(f"stopped, nothing pending: QCH_STATUS 0x{st:08x}, "
                       f"0x{QCH_STATUS_STOPPED_IDLE:08x} expected")
        await self.submit(1, words[0x62])
        n = await self.wait_qactive("Q_STOPPED, one job pending")
        meas.append(n)
        t_hi = self.t_hi
        st = await self.work_bits("Q_STOPPED, one job pending", True)
        if st != QCH_STATUS_STOPPED_IDLE | QCH_QACTIVE:
            self.error(f"Q_STOPPED, one job pending: QCH_STATUS 0x{st:08x}, "
                       f"0x{QCH_STATUS_STOPPED_IDLE | QCH_QACTIVE:08x} expected")
        await self.cycles("clk_bus", HOLD_BUS)
        st1 = await self.rd(jm.desc_addr(1, 15))
        if st1 & 3 != jm.PENDING:
            self.error(f"Q_STOPPED: entry 1 word 15 0x{st1:08x}, PENDING expected")
        await self.work_bits(f"Q_STOPPED, one job pending after {HOLD_BUS} bus cycles", True)
        self.check_held("Q_STOPPED, one job pending", t_hi)
        await self.exit_quiesce()
        await self.run_held_job("job submitted in Q_STOPPED", 2, limit, t_hi)
        # records
        recs, wr = await self.read_ring1()
        if len(recs) != 2:
            self.error(f"ring 1: {len(recs)} records (WR_IDX 0x{wr:x}), 2 expected")
        for got in recs:
            jid = jm.bits(got[0], 16, 8)
            if jid not in jobs:
                self.error(f"ring 1: record of JOB_ID 0x{jid:02x}")
                continue
            self.check_normal(f"job 0x{jid:02x}", got, words[jid], res[jid])
        self.logger.info(f"TOP_PWR_MEAS qch_pending {self.cfg_name}: submit answer to QACTIVE "
                         f"high {meas} bus cycles (HOLD, Q_STOPPED); quiesce accepted after "
                         f"{n_acc} bus cycles")
