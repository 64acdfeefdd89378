"""Top-level tracking environment (dv/tb/acg_tb_top.sv): the sample-path environment (clocks,
resets, RF agent, AXI4-Lite agent) plus the AXI4 memory of the epoch ring (cocotbext-axi, with
error regions), a monitor of the AXI4 write channels (burst spans for the write-data
utilization), the register programming of dv/acg_model/top.py, ring-0 read-out and the
bit-exact comparison of the epoch records against the model.

Hierarchy probes. The tracking units are found below dut.u_top by their port names, which the
unit chapters fix (lane: close_valid_o, close_ready_i, wb_valid_o; channel unit: wb_valid_i,
wb_ready_o, wb_i, reg_req_i, reg_rsp_o; loop engine: nco_wb_o). Struct fields are decoded
with the proposed shared types of those chapters (first declared field most significant).
They serve the measurements and the shadow-rule test; the records are checked from memory.
"""

import cocotb
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, Timer

from acg_agents.axi_lite import AxiLiteAgent
from acg_agents.axi_mem import AxiMemWrite
from acg_env.smp_env import (ClockTimes, TopSmpTestBase, now_ps, sleep_until_change,
                             to_sample_point)
from acg_model import top as tm
from acg_model import trk as trkm

DMA_BASE = 0x01000
RING0 = DMA_BASE + 0x100
R_CTRL, R_STATUS, R_WR_IDX, R_ERR_LO, R_ERR_HI, R_DROP, R_COMMIT = (0x00, 0x04, 0x14, 0x28,
                                                                  0x2C, 0x30, 0x34)
DMA_STATUS = DMA_BASE + 0x004
CHAN_ID_W = 7
GEN_W = 4
NCO_W = 32

# Instance names tried below dut.u_top for the tracking units (first match wins).
LANE_NAMES = ["g_lane[{l}].u_lane", "u_lane[{l}]", "g_lanes[{l}].u_lane", "u_lane{l}",
              "u_lane_{l}"]
CHAN_NAMES = ["u_chan"]
TRK_NAMES = ["u_trk"]
SCHED_NAMES = ["u_sched"]


def _walk(h, path):
    for part in path.split("."):
        if "[" in part:
            name, idx = part[:-1].split("[")
            try:
                h = getattr(h, name)[int(idx)]
            except (AttributeError, IndexError, KeyError, TypeError, ValueError):
                # A generate block whose own scope holds variables (its genvar) is not an
                # array handle: find the element by its full name instead.
                h = h[part]
        else:
            h = getattr(h, part)
    return h


def probe(top, names, **fmt):
    for n in names:
        try:
            return _walk(top, n.format(**fmt))
        except (AttributeError, IndexError, KeyError, TypeError, ValueError):
            continue
    return None


def tracking_wired(top):
    """The tracking path is in acg_top: a lane and the loop engine instance exist."""
    return probe(top, TRK_NAMES) is not None and probe(top, LANE_NAMES, l=0) is not None


class _NotifyDict(dict):
    """The memory's pending responses: setdefault (a new response) sets the event."""

    def __init__(self, event):
        super().__init__()
        self.event = event

    def setdefault(self, key, default=None):
        self.event.set()
        return super().setdefault(key, default)


class TopAxiMem(AxiMemWrite):
    """AxiMemWrite (dv/acg_agents/axi_mem.py) with its two per-cycle processes made cheap:
    the bus-cycle count (rising edges since the reset release, from the clock's edge times)
    and the response release, which sleeps while no response is pending and then looks at
    every cycle as the base class does, from the edge after the response was formed. The
    memory, its checks, error regions, back-pressure, per-ID response hold (hold_b) and
    response order are the base class's."""

    def __init__(self, dut, prefix, clock, reset, test, **kw):
        self._clk_t = ClockTimes(test, "clk_bus")
        self._t_cnt = None  # start of the count (reset release); None: stopped
        self._cycle_base = 0
        self._b_event = Event()
        super().__init__(dut, prefix, clock, reset, **kw)
        self._b_pending = _NotifyDict(self._b_event)

    @property
    def _cycle(self):
        if self._t_cnt is None:
            return self._cycle_base
        return self._cycle_base + self._clk_t.edges(self._t_cnt, now_ps())

    @_cycle.setter
    def _cycle(self, v):
        self._cycle_base = v
        if self._t_cnt is not None:
            self._t_cnt = now_ps()

    def _handle_reset(self, state):
        if state:
            self._cycle_base = self._cycle
            self._t_cnt = None
        super()._handle_reset(state)
        if state:
            self._b_pending = _NotifyDict(self._b_event)

    async def _count_cycles(self):
        self._cycle_base = self._cycle
        self._t_cnt = now_ps()

    async def _process_b(self):
        while True:
            if not any(self._b_pending.values()):
                self._b_event.clear()
                await self._b_event.wait()
            await RisingEdge(self.clock)
            if self.b_channel.full():
                continue
            due = [i for i, q in self._b_pending.items()
                   if q and q[0][0] <= self._cycle and i not in self._b_held]
            if not due:
                continue
            awid = due[int(self.rng.integers(len(due)))]
            _, b = self._b_pending[awid].pop(0)
            self.b_channel.send_nowait(b)


class AxiWriteMonitor:
    """AXI4 write channels of the manager port (bus clock), sampled after the falling edge.

    Keeps every AW (cycle, id, addr, len), each W burst's first-valid and last-beat cycles
    and beat count, and every B (cycle, id, resp). Cycles are the bus clock's falling edges
    from the monitor's start (the attribute cycle: the count at the present time). While
    AWVALID, WVALID and BVALID are all low the monitor sleeps until one of them changes."""

    def __init__(self, dut, test):
        self.dut = dut
        self._clk = ClockTimes(test, "clk_bus")
        self._t_start = now_ps()
        self.aw = []
        self.w_bursts = []  # (first_valid_cycle, last_cycle, beats)
        self.b = []
        self._cur = None
        self._task = cocotb.start_soon(self._run())

    @property
    def cycle(self):
        return self._clk.edges(self._t_start, now_ps(), fall=True)

    async def _run(self):
        d = self.dut
        starts = [d.m_axi_awvalid, d.m_axi_wvalid, d.m_axi_bvalid]
        await FallingEdge(d.clk_bus)
        while True:
            cycle = self.cycle
            awv = int(d.m_axi_awvalid.value)
            wv = int(d.m_axi_wvalid.value)
            bv = int(d.m_axi_bvalid.value)
            if awv and int(d.m_axi_awready.value):
                self.aw.append((cycle, int(d.m_axi_awid.value), int(d.m_axi_awaddr.value),
                                int(d.m_axi_awlen.value)))
            if wv and self._cur is None:
                self._cur = [cycle, 0]
            if wv and int(d.m_axi_wready.value):
                self._cur[1] += 1
                if int(d.m_axi_wlast.value):
                    self.w_bursts.append((self._cur[0], cycle, self._cur[1]))
                    self._cur = None
            if bv and int(d.m_axi_bready.value):
                self.b.append((cycle, int(d.m_axi_bid.value), int(d.m_axi_bresp.value)))
            if not (awv or wv or bv):
                await sleep_until_change(starts)
                if self._clk.is_edge(now_ps(), fall=True):
                    continue
            await FallingEdge(d.clk_bus)

    def utilization(self):
        """(beats, cycles, ratio): W beats over the cycles from each burst's first WVALID to
        its WLAST handshake, summed over the bursts."""
        beats = sum(b for _, _, b in self.w_bursts)
        cyc = sum(last - first + 1 for first, last, _ in self.w_bursts)
        return beats, cyc, (beats / cyc if cyc else 0.0)


class CloseToWbMonitor:
    """Epoch close accepted by the loop engine (lane close_valid_o and close_ready_i) to the
    NCO write-back of the same channel (loop engine nco_wb_o), in core cycles. Sampled in the
    read-only phase after each core-clock edge while a close is offered or a write-back is
    valid; otherwise asleep until close_valid_o or nco_wb_o changes."""

    def __init__(self, dut, lanes, trk, num_chan, test):
        self.dut = dut
        self.lanes = lanes
        self.trk = trk
        self._clk = ClockTimes(test, "clk_core")
        self._t_start = now_ps()
        self.open = {}
        self.lat = []
        self.wb = []  # (cycle, chan, gen)
        self.nch = num_chan
        self._task = cocotb.start_soon(self._run())

    @property
    def cycle(self):
        return self._clk.edges(self._t_start, now_ps())

    @staticmethod
    def close_chan(v, width):
        # acg_epoch_close_t, least significant first: cfg_err, overrun, resume, first,
        # band (2), gen (4), chan (7): 766 bits as the lane chapter lists it. A 765-bit
        # message has no resume flag (the lane RTL package and the lane model leave it out).
        return (v >> (10 if width >= 766 else 9)) & 0x7F

    @staticmethod
    def wb_fields(v):
        # acg_nco_wb_t, least significant first: no_update, sec_reset, phase_flip,
        # code_step (32), car_fw (32), gen (4), chan (7), valid
        w = 3 + 2 * NCO_W
        return dict(valid=(v >> (w + GEN_W + CHAN_ID_W)) & 1,
                    chan=(v >> (w + GEN_W)) & 0x7F, gen=(v >> w) & 0xF,
                    no_update=v & 1)

    async def _run(self):
        clk = self.dut.clk_core
        starts = [ln.close_valid_o for ln in self.lanes] + [self.trk.nco_wb_o]
        await RisingEdge(clk)
        await ReadOnly()
        while True:
            cycle = self.cycle
            active = False
            for ln in self.lanes:
                if int(ln.close_valid_o.value):
                    active = True
                    if int(ln.close_ready_i.value):
                        c = self.close_chan(int(ln.close_o.value), len(ln.close_o))
                        self.open.setdefault(c, []).append(cycle)
            f = self.wb_fields(int(self.trk.nco_wb_o.value))
            if f["valid"]:
                active = True
                self.wb.append((cycle, f["chan"], f["gen"]))
                q = self.open.get(f["chan"])
                if q:
                    self.lat.append(cycle - q.pop(0))
            if active:
                await RisingEdge(clk)
                await ReadOnly()
            else:
                await sleep_until_change(starts)
                await to_sample_point(self._clk)


class TopTrkTestBase(TopSmpTestBase):
    """Top level with the tracking path: programming, RF stream, ring 0 read-out."""

    RING = tm.RingSetup()
    WATCHDOG_CYCLES = 400000

    async def assert_resets(self):
        """Drive each reset input high for 10 ps and then low, so that the asynchronous
        reset of every reset synchronizer sees a falling edge whatever its random initial
        state (a reset input that starts at 0 gives no edge)."""
        for rst in self.RESETS:
            getattr(self.dut, rst).value = 1
        await Timer(10, unit="ps")
        for rst in self.RESETS:
            getattr(self.dut, rst).value = 0

    async def init_inputs(self):
        d = self.dut
        d.test_mode.value = 0
        d.rf_valid.value = 0
        d.rf_i.value = 0
        d.rf_q.value = 0
        d.time_capture.value = 0
        d.qreqn.value = 1
        # AXI4 inputs idle until the memory model drives them (after the reset release).
        d.m_axi_awready.value = 0
        d.m_axi_wready.value = 0
        d.m_axi_bvalid.value = 0
        d.m_axi_bid.value = 0
        d.m_axi_bresp.value = 0
        self.axil = AxiLiteAgent(d, "s_axil", d.clk_bus, d.rst_bus_n, seed=self.SEED)

    async def release_resets(self):
        await super().release_resets()
        # The memory sees a reset only on an edge: built after the release (as the DMA tests).
        self.mem = TopAxiMem(self.dut, "m_axi", self.dut.clk_bus, self.dut.rst_bus_n, self,
                             seed=self.SEED + 7)
        self.axi_mon = AxiWriteMonitor(self.dut, self)
        self.hw = dict(lane_smp=self.cfg["lane_smp"], num_fingers=self.cfg["num_fingers"],
                       smp_bits=self.cfg["smp_bits"])

    # ---- registers -----------------------------------------------------------------------
    async def wr_list(self, writes):
        for a, v in writes:
            await self.wr(a, v)

    async def start_ring0(self, ring=None):
        self.ring = ring or self.RING
        await self.wr_list(tm.ring0_writes(self.ring, DMA_BASE))

    async def program_port(self, port):
        writes, enable = tm.fe_writes(port, self.cfg["fe_taps_per_phase"])
        await self.wr_list(writes)
        return enable

    async def start_channel(self, setup):
        await self.wr_list(tm.chan_start_writes(setup, self.cfg["num_fingers"]))
        st = await self.rd(tm.chan_addr(setup.chan, tm.CH_STATUS))
        if tm.status_state(st) != tm.ST_RUN or tm.status_gen(st) != setup.gen:
            self.error(f"channel {setup.chan} after START: STATUS 0x{st:08x} (expected RUN, "
                       f"GEN {setup.gen})")

    # ---- hierarchy -------------------------------------------------------------------------
    def require_tracking(self):
        top = self.dut.u_top
        if not tracking_wired(top):
            raise AssertionError("acg_top has no tracking path (no loop-engine or lane "
                                 "instance found below u_top): the test cannot run")
        self.lanes = [probe(top, LANE_NAMES, l=k) for k in range(self.cfg["num_lanes"])]
        self.trk_h = probe(top, TRK_NAMES)
        self.chan_h = probe(top, CHAN_NAMES)
        self.sched_h = probe(top, SCHED_NAMES)
        self.lat_mon = CloseToWbMonitor(self.dut, [x for x in self.lanes if x is not None],
                                        self.trk_h, self.cfg["num_chan"], self)

    # ---- ring 0 ------------------------------------------------------------------------------
    async def ring_status(self):
        return await self.rd(RING0 + R_STATUS)

    async def wait_dma_idle(self, limit=None):
        """Poll DMA_STATUS.IDLE; the limit (bus cycles) covers the ring's coalescing wait."""
        if limit is None:
            limit = 20000 + self.ring.burst_tmo
        for _ in range(limit // 50):
            v = await self.rd(DMA_STATUS)
            if v & 1:
                return True
            await self.cycles("clk_bus", 50)
        self.error("DMA not idle")
        return False

    async def read_ring0(self):
        """Records committed in ring 0 (offsets [0, WR_IDX)), as beat lists, ring order."""
        wr = await self.rd(RING0 + R_WR_IDX)
        base = self.ring.base
        data = self.mem.read(base, wr)
        return [tm.beats_from_bytes(data[k:k + 128]) for k in range(0, wr - wr % 128, 128)], wr

    def check_records(self, exp, got, min_per_chan, gaps=None):
        errs, nxt = tm.compare_records(exp, got, self.hw["num_fingers"], gaps)
        for e in errs:
            self.error(e)
        for c, n in nxt.items():
            if n < min_per_chan.get(c, 1):
                self.error(f"channel {c}: {n} records in ring 0, at least "
                           f"{min_per_chan.get(c, 1)} expected")
        return nxt

    # ---- RF ------------------------------------------------------------------------------------
    def check_sent(self, port, sig):
        """The RF monitor saw exactly the codes that the model used."""
        _, i, q = self.rf.mon.arrays(port)
        n = len(sig.i_code)
        if len(i) < n or list(i[-n:]) != list(sig.i_code) or list(q[-n:]) != list(sig.q_code):
            self.error(f"port {port}: RF samples seen differ from the stimulus")

    # ---- one tracking run ----------------------------------------------------------------------
    async def run_tracking(self, ports, chans, prof, code_slots=(), irq_enable=0xFFFF_00F0,
                           wait_epochs=None, sched_writes=(), during=None):
        """Program and run: ports = [(PortSetup, sig)], chans = [ChanSetup], prof = profile 0
        or {index: profile},
        code_slots = [(slot, chips)]; waits until each channel's EPOCH_CNT reaches
        wait_epochs[chan] (or the stream has ended), then until the DMA is idle. Returns the
        ring-0 records. during: coroutine function run while the stream is sent."""
        await self.wr(tm.IRQ_ENABLE, irq_enable)
        await self.start_ring0()
        profs = prof if isinstance(prof, dict) else {0: prof}
        for k, p in profs.items():
            await self.wr_list(tm.profile_writes(k, p))
        await self.wr_list(sched_writes)
        for slot, chips in code_slots:
            writes = tm.code_ram_writes(slot, chips, self.cfg["code_chips"])
            await self.wr_list(writes)
            for a, v in (writes[0], writes[len(chips) // 32 - 1]):
                got = await self.rd(a)
                if got != v:
                    self.error(f"code RAM 0x{a:05x}: read 0x{got:08x}, wrote 0x{v:08x}")
        enables = [await self.program_port(p) for p, _ in ports]
        for c in chans:
            await self.start_channel(c)
        await self.clear_counters()
        for e in enables:
            await self.wr(*e)
        for p, sig in ports:
            self.send(p.port, sig)
        if during is not None:
            await during()
        await self.drain_driver(40)
        for c, n in (wait_epochs or {}).items():
            await self.wait_epoch_cnt(c, n)
        await self.wait_dma_idle()
        for p, sig in ports:
            self.check_sent(p.port, sig)
        return await self.read_ring0()

    async def wait_epoch_cnt(self, chan, n, limit=40000):
        for _ in range(limit // 500):
            v = await self.rd(tm.chan_addr(chan, tm.CH_EPOCH_CNT))
            if v >= n:
                return v
            await self.cycles("clk_bus", 500)
        self.error(f"channel {chan}: EPOCH_CNT below {n}")
        return None

    async def check_chan_counts(self, chan, n, exp, state=tm.ST_RUN):
        """EPOCH_CNT and LAST_TAG of the channel window against the n records in ring 0."""
        cnt = await self.rd(tm.chan_addr(chan, tm.CH_EPOCH_CNT))
        if cnt != n:
            self.error(f"channel {chan}: EPOCH_CNT {cnt}, {n} records in ring 0")
        if n:
            tag = trkm.unpack_record(exp[n - 1].beats)["tag_sidx"]
            lo = await self.rd(tm.chan_addr(chan, tm.CH_LAST_TAG_LO))
            hi = await self.rd(tm.chan_addr(chan, tm.CH_LAST_TAG_HI))
            if (hi << 32 | lo) != tag:
                self.error(f"channel {chan}: LAST_TAG 0x{hi << 32 | lo:x}, expected 0x{tag:x}")
        st = await self.rd(tm.chan_addr(chan, tm.CH_STATUS))
        if tm.status_state(st) != state:
            self.error(f"channel {chan}: STATUS 0x{st:08x}, state {state} expected")
        return st

    # ---- measurements ------------------------------------------------------------------------
    async def measure(self, label):
        """Lane busy fraction (scheduler counters), engine latency registers, epoch close to
        NCO write-back (hierarchy), ring-0 write-data utilization (AXI monitor). Printed on one
        line starting with TOP_TRK_MEAS."""
        from acg_model import sched as schm
        base = tm.SCHED_BASE
        cyc = await self.rd(base + schm.R_CYCLE_LO)
        busy = [await self.rd(base + schm.R_BUSY_LO + 0x10 * k)
                for k in range(self.cfg["num_lanes"])]
        words = [await self.rd(base + schm.R_WORDS_LO + 0x10 * k)
                 for k in range(self.cfg["num_lanes"])]
        lat_max = await self.rd(tm.TRK_GLB + trkm.GLB_LAT_MAX)
        lat_last = await self.rd(tm.TRK_GLB + trkm.GLB_LAT_LAST)
        beats, wcyc, util = self.axi_mon.utilization()
        lat = getattr(self, "lat_mon", None)
        lat_h = (max(lat.lat) if lat and lat.lat else None)
        frac = [b / cyc if cyc else 0.0 for b in busy]
        self.logger.info(
            f"TOP_TRK_MEAS {label}: core cycles {cyc}, lane busy "
            f"{', '.join(f'{100 * f:.2f}%' for f in frac)}, lane words {words}; epoch close "
            f"to NCO write-back max {lat_h} cycles (hierarchy, {len(lat.lat) if lat else 0} "
            f"epochs), LAT_MAX {lat_max}, LAT_LAST {lat_last}; ring-0 W utilization "
            f"{100 * util:.1f}% ({beats} beats in {wcyc} burst cycles, "
            f"{len(self.axi_mon.w_bursts)} bursts)")
        return dict(cycles=cyc, busy=busy, words=words, lat_max=lat_max, lat_hier=lat_h,
                    util=util, beats=beats)

    async def clear_counters(self):
        from acg_model import sched as schm
        await self.wr(tm.SCHED_BASE + schm.R_CNT_CLR, 1)
        await self.wr(tm.TRK_GLB + trkm.GLB_CNT_CLR, 1)
