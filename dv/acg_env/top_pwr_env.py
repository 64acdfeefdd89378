"""Top-level power-control environment (dv/tb/acg_tb_top.sv, Q-Channel checker on): the
top-level tracking environment plus a Q-Channel controller driving QREQn on the bus clock
(one change a cycle, as the checker requires), a monitor of the device outputs (cycle of every
QACCEPTn, QDENY and QACTIVE change), the global power registers (CG_EN, QCH_STATUS,
QCH_DENY_COUNT and the quiesce controls), the core-domain power controller (PWR_CTRL), the
short-code tracking run of top_pwr_stim, and the record checks across idle gaps: records of
each channel in epoch order, bit-exact against dv/acg_model/top.py with the gaps of
dv/acg_model/pwr.py, RESUME exactly on the first epoch after each gap.

Registers are addressed by the names of the register map and the power chapter."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from acg_env import top_pwr_stim as ps
from acg_env.acq_stim import ca_job, fw_of
from acg_env.top_acq_env import TopAcqTestBase, cell_phase, res_dict, rq_for_band
from acg_env.top_trk_env import DMA_BASE, R_DROP, R_WR_IDX, RING0, TopTrkTestBase
from acg_model import acq as am
from acg_model import jobq as jm
from acg_model import pwr as pwrm
from acg_model import sbuf as sbm
from acg_model import top as tm
from acg_model import trk as trkm

# Global registers (register map, 0x00000 block)
CG_EN = 0x00010
QCH_STATUS = 0x00014
QCH_DENY_COUNT = 0x00018
QCH_CTRL = 0x0001C  # [0] ABORT: a running acquisition job is aborted instead of denying
QCH_TMO = 0x00020  # bus cycles from Q_REQUEST to a denial when the sequence has not completed
QCH_CTRL_ABORT = 1 << 0
CG_ALL = 0x7F
# Answer to an access of a unit whose clock is gated (register map, CG_EN): SLVERR within a
# few bus cycles, the register not reached.
GATED_RESP = 2
GATED_LIMIT = 64
CGB_FE, CGB_SBUF, CGB_LANE0, CGB_LANE1, CGB_ACQ, CGB_TRK, CGB_DMA = range(7)

Q_RUN, Q_REQUEST, Q_STOPPED, Q_EXIT, Q_DENIED, Q_CONTINUE = range(6)
QCH_QREQN = 1 << 3
QCH_QACCEPTN = 1 << 4
QCH_QDENY = 1 << 5
QCH_QACTIVE = 1 << 6
QCH_QUIESCE = 1 << 7
QCH_DMA_QUIESCE = 1 << 8
QCH_CORE_DONE = 1 << 9
QCH_DMA_IDLE = 1 << 10
QCH_JOB_RUNNING = 1 << 11
QCH_ACC_COUNT = 0x00024
QCH_REQ_CYCLES = 0x00028
# QCH_STATUS values of the register map: Q_RUN with the block idle; Q_STOPPED with the block
# idle (QACTIVE adds 0x40)
QCH_STATUS_RUN_IDLE = 0x0000_0418
QCH_STATUS_STOPPED_IDLE = 0x0000_0782
DENY_NONE, DENY_JOB, DENY_RING_FULL, DENY_TIMEOUT = range(4)
# PWR_STATUS [6] WORK_PENDING (power chapter, power-controller registers)
PWR_STATUS_WORK_PENDING = 1 << 6


DMA_STATUS = DMA_BASE + 0x004


def deny_cause(st):
    """QCH_STATUS.DENY_CAUSE of the last denial."""
    return (st >> 12) & 3


class QchMonitor:
    """Bus-clock cycle of every change of QACCEPTn, QDENY and QACTIVE, and of QREQn as
    driven: lists of (cycle, value)."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.events = {"qreqn": [], "qacceptn": [], "qdeny": [], "qactive": []}
        self._last = {}
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk_bus)
            await ReadOnly()
            self.cycle += 1
            for name in self.events:
                try:
                    v = int(getattr(d, name).value)
                except ValueError:
                    v = -1
                if self._last.get(name) != v:
                    self.events[name].append((self.cycle, v))
                    self._last[name] = v

    def last(self, name):
        ev = self.events[name]
        return ev[-1] if ev else (None, None)


class QuiesceProbe:
    """Read-only probes of the quiesce path below u_top (design nets, never written): the
    scheduler's park request and acknowledge, one channel's slot-open and open-epoch flags
    (scheduler chapter, Park: OPEN set by a slot end that did not close an epoch), the loop
    engine's busy_o (core clock); the Q-Channel device state, the DMA's idle_o and full_drop_o
    (bus clock). Keeps (time in ps, name, value) at every change. A missing net fails the
    test: the check cannot run without it."""

    CORE = {"park": "sched_park", "parked": "sched_parked", "trk_busy": "trk_busy"}
    BUS = {"dma_idle": "dma_idle", "full_drop": "dma_full_drop"}

    def __init__(self, dut, chan):
        top = dut.u_top
        self.dut = dut
        self.chan = chan
        try:
            self.core = {k: getattr(top, v) for k, v in self.CORE.items()}
            self.bus = {k: getattr(top, v) for k, v in self.BUS.items()}
            self.core["slot_open"] = top.u_sched.slot_open_q
            self.core["open"] = top.u_sched.open_q
            self.bus["qch_state"] = top.u_regs.u_qch.state_q
        except AttributeError as exc:
            raise AssertionError(f"quiesce probe: net not found below u_top ({exc})") from exc
        self.events = []
        self.now = {}
        self._tasks = [cocotb.start_soon(self._run(dut.clk_core, self.core)),
                       cocotb.start_soon(self._run(dut.clk_bus, self.bus))]

    def _value(self, name, h):
        try:
            v = int(h.value)
        except ValueError:
            return -1
        if name in ("slot_open", "open"):
            v = (v >> self.chan) & 1
        return v

    async def _run(self, clk, nets):
        while True:
            await RisingEdge(clk)
            await ReadOnly()
            t = get_sim_time("ps")
            for name, h in nets.items():
                v = self._value(name, h)
                if self.now.get(name) != v:
                    self.now[name] = v
                    self.events.append((t, name, v))

    async def wait_rise(self, name, limit, clk=None):
        """Wait (cycles of clk, core by default) for a rise of a probed flag; returns the
        cycles waited or None at the limit."""
        clk = clk or self.dut.clk_core
        nets = self.core if name in self.core else self.bus
        last = self._value(name, nets[name])
        for n in range(limit):
            await RisingEdge(clk)
            await ReadOnly()
            v = self._value(name, nets[name])
            if v == 1 and last == 0:
                return n + 1
            last = v
        return None

    def since(self, t0, name=None):
        return [e for e in self.events if e[0] >= t0 and (name is None or e[1] == name)]

    def drops_in_state(self, t0, state):
        """full_drop_o pulses after t0 seen in a bus cycle with the device in state."""
        cur = None
        out = []
        for t, n, v in sorted(self.since(0), key=lambda e: (e[0], e[1] != "qch_state")):
            if n == "qch_state":
                cur = v
            elif n == "full_drop" and v == 1 and t >= t0 and cur == state:
                out.append(t)
        return out


class TopPwrTestBase(TopTrkTestBase):
    """Top level with power control: Q-Channel controller and monitor, power registers,
    short-code tracking runs with idle gaps."""

    WATCHDOG_CYCLES = 300000
    RING = tm.RingSetup(base=0x0_5000_0000, size_log2=16, burst_len=8, burst_tmo=0,
                        irq_count=1, irq_tmo=0)

    async def release_resets(self):
        await super().release_resets()
        self.qmon = QchMonitor(self.dut)

    # ---- Q-Channel controller ----------------------------------------------------------------
    async def set_qreqn(self, v):
        """Drive QREQn after a bus falling edge (sampled at the next rising edge)."""
        await FallingEdge(self.dut.clk_bus)
        self.dut.qreqn.value = v

    async def wait_q(self, cond, limit):
        """Wait (bus cycles) until cond(qacceptn, qdeny) holds; returns the cycles waited or
        None at the limit."""
        d = self.dut
        for n in range(limit):
            await RisingEdge(d.clk_bus)
            await ReadOnly()
            if cond(int(d.qacceptn.value), int(d.qdeny.value)):
                return n + 1
        return None

    async def quiesce(self, limit=200000):
        """QREQn low, then wait for the device's answer. Returns ('accept' | 'deny' | None,
        bus cycles from QREQn low to the answer)."""
        await self.set_qreqn(0)
        n = await self.wait_q(lambda a, dn: a == 0 or dn == 1, limit)
        await RisingEdge(self.dut.clk_bus)
        if n is None:
            return None, None
        return ("accept" if int(self.dut.qacceptn.value) == 0 else "deny"), n

    async def exit_quiesce(self, limit=200):
        """QREQn high; wait until the device is back in Q_RUN (QACCEPTn high, QDENY low)."""
        await self.set_qreqn(1)
        n = await self.wait_q(lambda a, dn: a == 1 and dn == 0, limit)
        if n is None:
            self.error(f"device not back in Q_RUN {limit} bus cycles after QREQn high")
        return n

    async def qch_state(self):
        return (await self.rd(QCH_STATUS)) & 7

    async def expect_qch_state(self, want, what):
        st = await self.rd(QCH_STATUS)
        if st & 7 != want:
            self.error(f"{what}: QCH_STATUS 0x{st:08x}, STATE {want} expected")
        return st

    # ---- reset under traffic -----------------------------------------------------------------
    async def reset_under_traffic(self):
        """Assert every reset input while traffic runs, with QREQn driven high (the controller
        holds QREQn high during the bus-domain reset, register map), the RF queue flushed;
        release as at the start. The memory, the AXI4-Lite agent and the monitors follow the
        reset inputs themselves."""
        self.rf.drv.flush()
        await self.assert_resets()
        self.dut.qreqn.value = 1
        self.dut.rf_valid.value = 0
        for _ in range(self.RESET_CYCLES):
            await RisingEdge(self.dut.clk_smp)
        for rst, clk in self.RESETS.items():
            clk_h = getattr(self.dut, clk)
            await FallingEdge(clk_h)
            getattr(self.dut, rst).value = 1
        for clk in ("clk_smp", "clk_core", "clk_bus"):
            for _ in range(4):
                await RisingEdge(getattr(self.dut, clk))
        self.rf.mon.clear()

    async def check_after_reset(self, chans):
        """Reset values of the power, clock-gate and Q-Channel registers, the channels FREE,
        ring 0 OFF, no interrupt status."""
        st = await self.rd(QCH_STATUS)
        if st != QCH_STATUS_RUN_IDLE:
            self.error(f"after reset: QCH_STATUS 0x{st:08x}, 0x{QCH_STATUS_RUN_IDLE:08x} "
                       f"expected")
        if int(self.dut.qacceptn.value) != 1 or int(self.dut.qdeny.value) != 0:
            self.error("after reset: QACCEPTn low or QDENY high")
        v = await self.rd(pwrm.PWR_BASE + pwrm.PWR_CTRL)
        if v != 0:
            self.error(f"after reset: PWR_CTRL 0x{v:08x}")
        v = await self.rd(CG_EN)
        if v != CG_ALL:
            self.error(f"after reset: CG_EN 0x{v:08x}, 0x{CG_ALL:08x} expected")
        for c in chans:
            s = await self.rd(tm.chan_addr(c, tm.CH_STATUS))
            if tm.status_state(s) != tm.ST_FREE:
                self.error(f"after reset: channel {c} STATUS 0x{s:08x}, FREE expected")
        r = await self.rd(RING0 + 0x04)
        if r & 3:
            self.error(f"after reset: ring 0 STATUS 0x{r:08x}, OFF expected")
        irq = await self.rd(tm.IRQ_STATUS)
        if irq:
            self.error(f"after reset: IRQ_STATUS 0x{irq:08x}")

    # ---- power controller --------------------------------------------------------------------
    async def widx(self, band=0):
        """Write sample index W of a band (sample-buffer band registers)."""
        base = tm.SBUF_BASE + sbm.BAND + sbm.BAND_STRIDE * band
        lo = await self.rd(base + sbm.WIDX_LO)
        hi = await self.rd(base + sbm.WIDX_HI)
        return hi << 32 | lo

    async def quiesce_gap(self, w_accept, w_before_exit, w_after_exit, eps):
        """G of the last propagation (PWR_GAP) checked against the gap the test saw: the
        write index after the accept (w_accept, at or after the park point B) and before and
        after the QREQn rise. G = k with k the reference epochs passed since B, so
        (w_before_exit - w_accept) / EPS <= G and (G - 1) EPS <= w_after_exit - B, where B
        lies at most one epoch before w_accept (the drain after the park is shorter)."""
        g = (await self.rd(pwrm.PWR_BASE + pwrm.PWR_GAP)) & 0xFFFF
        lo = (w_before_exit - w_accept) // eps
        hi = (w_after_exit - w_accept) // eps + 3
        if not lo <= g <= hi:
            self.error(f"PWR_GAP {g} outside [{lo}, {hi}] for write indices {w_accept} at "
                       f"the accept, {w_before_exit} .. {w_after_exit} at the exit (EPS {eps})")
        return g

    async def duty_cycle(self, en, r=1, g=1):
        await self.wr(pwrm.PWR_BASE + pwrm.PWR_CTRL, pwrm.pwr_ctrl(en, r, g) if en else 0)

    # ---- short-code tracking run -------------------------------------------------------------
    async def start_short_run(self, run, irq_enable=0xFFFF_00F0, ring=None, before_enable=None,
                              send=True):
        """Program ring 0, profile 0, the code slots, port 0 and the channels of a
        ShortCodeRun, enable the port and (send) send the stream (returns at once)."""
        self.run_plan = run
        await self.wr(tm.IRQ_ENABLE, irq_enable)
        # reference channel and its epoch length: the duty cycle and the quiesce gap count
        await self.wr(pwrm.PWR_BASE + pwrm.PWR_REF, pwrm.pwr_ref(run.setups[0].chan, 0))
        await self.wr(pwrm.PWR_BASE + pwrm.PWR_REF_EPS, run.eps)
        await self.start_ring0(ring)
        await self.wr_list(tm.profile_writes(0, run.prof))
        for slot, chips in run.code_slots():
            await self.wr_list(tm.code_ram_writes(slot, chips, self.cfg["code_chips"]))
        enable = await self.program_port(run.port)
        for s in run.setups:
            await self.start_channel(s)
        await self.clear_counters()
        if before_enable is not None:
            await before_enable()
        await self.wr(*enable)
        if send:
            self.send(0, run.sig)

    async def epoch_cnts(self):
        return {s.chan: await self.rd(tm.chan_addr(s.chan, tm.CH_EPOCH_CNT))
                for s in self.run_plan.setups}

    async def wait_all_epochs(self, n, limit=400000):
        for s in self.run_plan.setups:
            await self.wait_epoch_cnt(s.chan, n, limit=limit)

    async def settle(self, rounds=20, gap=6000):
        """Poll the channels' EPOCH_CNT until no epoch closes for 'gap' core cycles (the end
        of the stream), then wait for the DMA to be idle."""
        last = None
        for _ in range(rounds):
            v = await self.epoch_cnts()
            if v == last:
                break
            last = v
            for _ in range(gap):
                await RisingEdge(self.dut.clk_core)
        await self.wait_dma_idle()
        return last

    def split_by_chan(self, got):
        out = {}
        for b in got:
            c, _, _ = tm.record_key(b)
            out.setdefault(c, []).append(b)
        return out

    def check_resume_flags(self, got, gaps):
        """RESUME set exactly on the records of the epochs in gaps[chan] with a gap of at least
        one epoch (a gap of 0 propagates nothing and sets no RESUME)."""
        for b in got:
            f = trkm.unpack_record(b)
            c, ep = f["chan"], f["epoch_cnt"]
            want = int(gaps.get(c, {}).get(ep, 0) > 0)
            if f["resume"] != want:
                self.error(f"channel {c} epoch {ep}: RESUME {f['resume']}, {want} expected")

    async def check_commit_counts(self, n_ring):
        """The engine's REC_CNT equals the records in ring 0, no drop, no error event."""
        rec = await self.rd(tm.TRK_GLB + trkm.GLB_REC_CNT)
        if rec != n_ring:
            self.error(f"REC_CNT {rec}, {n_ring} records in ring 0")
        drop = await self.rd(RING0 + R_DROP)
        if drop:
            self.error(f"ring 0 DROP 0x{drop:08x}")
        irq = await self.rd(tm.IRQ_STATUS)
        if irq & 0xFFFF_0000:
            self.error(f"error interrupt status 0x{irq:08x}")

    async def ring0_wr_idx(self):
        return await self.rd(RING0 + R_WR_IDX)


def gaps_from_resume(got, g):
    """{chan: {epoch: G}} from the RESUME records of ring 0 (duty cycle: G is fixed by
    PWR_CTRL; the epochs are where each channel parked)."""
    return {c: {k: g for k in lst} for c, lst in ps.resume_epochs(got).items()}


class TopPwrAcqTestBase(TopPwrTestBase, TopAcqTestBase):
    """Power-control tests with acquisition jobs (ring 1): a C/A search job around one
    satellite, its RUNNING state, and the checks of a normal and an aborted job's record."""

    def make_job(self, jid, port, sat, si, sq, prn, start, coh, noncoh, dstep):
        cfg = self.cfg
        S, N = cfg["acq_sections"], cfg["acq_taps"]
        P = cfg["fe_taps_per_phase"]
        job = ca_job(prn, port.fs, job_id=jid, log2_spc=0, group=S.bit_length() - 1,
                     dop_centre=0, dop_step=fw_of(dstep, port.fs), coh=coh, noncoh=noncoh,
                     dop_passes=1, det_thr=3 * 256, conf_thr=0, verify_en=0, map_dump=0,
                     start_sidx=start, phase_start=0, phase_count=1023)
        want = cell_phase(sat, port, P, start, job)
        if S * N < 1023:
            # a 256-phase window with the satellite 100 phases in
            job.phase_start = int(want - 100) % 1023
            job.phase_count = 256
        job.rq_shift = rq_for_band(si, sq, cfg["smp_bits"], job, start, 4 * coh * N)
        job.check_fields()
        return job

    async def wait_running(self, entry, limit=20000):
        """Poll the descriptor's STATUS until its state is RUNNING (True), or DONE or the
        limit (an error: the case was not reached)."""
        st = 0
        for _ in range(limit // 20):
            st = await self.rd(jm.desc_addr(entry, 15))
            if st & 3 == jm.RUNNING:
                return True
            if st & 3 == jm.DONE:
                break
            for _ in range(20):
                await RisingEdge(self.dut.clk_bus)
        self.error(f"descriptor {entry} never seen RUNNING (STATUS 0x{st:08x})")
        return False

    def check_normal(self, name, got, words, r):
        """A completed job's record against the engine and job-queue models (CYC_JOB from the
        record, bounded as in the top-level acquisition test)."""
        N = self.cfg["acq_taps"]
        cyc_busy = r.blocks * N
        cyc_job = jm.bits(got[7], 32, 32)
        if not cyc_busy <= cyc_job <= 4 * cyc_busy + 4000:
            self.error(f"{name}: CYC_JOB {cyc_job} outside [{cyc_busy}, {4 * cyc_busy + 4000}]")
        # SRCH_STALL depends on timing: the record's own field
        exp = jm.record(words, res_dict(r, cyc_busy, cyc_job, jm.record_srch_stall(got)), None)
        return self.check_record(name, got, exp)

    def check_aborted(self, got, job):
        """An aborted job's record (acquisition chapter: STATUS 5 gives STATUS, START_SIDX,
        CYC_BUSY, CYC_JOB and BLOCKS only, every other field 0)."""
        N = self.cfg["acq_taps"]
        st = jm.record_status(got)
        busy, blocks = jm.bits(got[7], 0, 32), jm.bits(got[7], 64, 32)
        if st != jm.ST_ABORT:
            self.error(f"aborted job record STATUS {st}, 5 expected")
        sidx = jm.bits(got[0], 48, 48)
        if sidx != job.start_sidx:
            self.error(f"aborted job record START_SIDX {sidx}, {job.start_sidx} expected")
        if busy != blocks * N:
            self.error(f"aborted job record CYC_BUSY {busy}, BLOCKS {blocks} x {N} expected")
        b0_mask = (0xFF | 0xF << 8 | 0xFF << 16 | 0xF << 24 | jm.MASK48 << 48)
        if got[0] & ~b0_mask & ((1 << 128) - 1):
            self.error(f"aborted job record beat 0 0x{got[0]:032x}: fields other than the "
                       f"type, length, JOB_ID, STATUS and START_SIDX set")
        nb = am.res_beats(self.cfg["acq_sections"])
        if len(got) != nb or jm.bits(got[0], 8, 4) != nb - 1:
            self.error(f"aborted job record of {len(got)} beats, LEN_M1 "
                       f"{jm.bits(got[0], 8, 4)}: {nb} beats expected")
        for b in list(range(1, 7)) + list(range(8, len(got))):
            if got[b]:
                self.error(f"aborted job record beat {b} 0x{got[b]:032x}, 0 expected")
        if got[7] >> 96:
            self.error(f"aborted job record beat 7 0x{got[7]:032x}: HO_CP_FRAC set")
