"""Top-level full-load tracking environment: the top-level tracking environment
(top_trk_env.TopTrkTestBase) with many channels started at once, a steady-state measurement
window, a monitor of each lane's slot sequence through the hierarchy, and record checks that
need no model (well-formed records, no gap, monotonic time tags per channel).

Lane slot monitor (core clock, sampled in the read-only phase). Lane signals below
dut.u_top.g_lane[l].u_lane (lane chapter, slot control): end_now (the active slot ends at
stage 1 in this cycle), swap and nxt_ovr (the next slot becomes active; for a NORMAL slot its
first word enters in this cycle), nxt_full (a granted next slot is held), grant_valid_i
(a grant is offered), busy_o (the lane's busy status that the scheduler counts). The idle
gap of a back-to-back pair is swap cycle - end cycle - 1, counted when at the end cycle a
next slot was held or offered; each idle cycle is attributed to the swap conditions that were
false in it (drain_q, nxt_full, nxt_loaded, cg_nxt_ready, cmd_sent_q, credit_q,
first_in_flight), or to the next slot's first buffer word not yet valid (sb_data).
"""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from acg_env.smp_env import ClockTimes, now_ps, sleep_until_change, to_sample_point
from acg_env.top_trk_env import R_DROP, RING0, CloseToWbMonitor, TopTrkTestBase
from acg_model import sched as schm
from acg_model import top as tm
from acg_model import trk as trkm


class LaneSlotMonitor:
    """Per-lane slot gaps and busy cycles inside the measurement window (self.on)."""

    def __init__(self, dut, lanes):
        self.dut = dut
        self.lanes = lanes
        self.on = False
        self.win_cycles = 0
        self.busy = [0] * len(lanes)
        self.words = [0] * len(lanes)
        self.gaps = [[] for _ in lanes]
        self.slots = [0] * len(lanes)
        self._end = [None] * len(lanes)
        # Idle cycles of back-to-back pairs by the swap condition that held the next slot
        # back (lane chapter, slot sequence): name -> cycles.
        self.cause = [dict() for _ in lanes]
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        clk = self.dut.clk_core
        cyc = 0
        while True:
            await RisingEdge(clk)
            await ReadOnly()
            cyc += 1
            on = self.on
            if on:
                self.win_cycles += 1
            for k, ln in enumerate(self.lanes):
                if on:
                    self.busy[k] += int(ln.busy_o.value)
                    self.words[k] += int(ln.word_o.value)
                if int(ln.swap.value) and not int(ln.nxt_ovr.value):
                    self.slots[k] += 1
                    if self._end[k] is not None and on:
                        self.gaps[k].append(cyc - self._end[k] - 1)
                    self._end[k] = None
                elif self._end[k] is not None and on:
                    self._blame(k, ln)
                if int(ln.end_now.value):
                    waiting = int(ln.nxt_full.value) or int(ln.grant_valid_i.value)
                    self._end[k] = cyc if waiting else None

    def _blame(self, k, ln):
        terms = [("drain", int(ln.drain_q.value)), ("no_grant", not int(ln.nxt_full.value)),
                 ("ctx_load", not int(ln.nxt_loaded.value)),
                 ("codegen", not int(ln.cg_nxt_ready.value)),
                 ("sb_cmd", not int(ln.cmd_sent_q.value)),
                 ("credit", int(ln.credit_q.value) == 0),
                 ("pipe", int(ln.first_in_flight.value))]
        why = [n for n, v in terms if v]
        key = "+".join(why) if why else "sb_data"
        self.cause[k][key] = self.cause[k].get(key, 0) + 1

    def gap_stats(self, k):
        g = self.gaps[k]
        if not g:
            return None
        return min(g), sum(g) / len(g), max(g), len(g)


class CloseWbByChan:
    """Epoch close accepted by the loop engine (each lane's close_valid_o and close_ready_i) to
    the NCO write-back of the same channel (nco_wb_o), per channel: close cycles and
    latencies in core cycles (the pairing of CloseToWbMonitor, kept by channel; sampled as
    CloseToWbMonitor samples, asleep while no close is offered and no write-back is valid)."""

    def __init__(self, dut, lanes, trk, test=None):
        self.dut = dut
        self.lanes = lanes
        self.trk = trk
        self._clk = ClockTimes(test, "clk_core")
        self._t_start = now_ps()
        self.open = {}
        self.closes = {}  # chan -> [close cycle]
        self.lat = {}  # chan -> [close-to-write-back cycles]
        self.wbs = []  # (write-back cycle, channel, its close's cycle), in order
        self._task = cocotb.start_soon(self._run())

    @property
    def cycle(self):
        return self._clk.edges(self._t_start, now_ps())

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
                        c = CloseToWbMonitor.close_chan(int(ln.close_o.value), len(ln.close_o))
                        self.open.setdefault(c, []).append(cycle)
                        self.closes.setdefault(c, []).append(cycle)
            f = CloseToWbMonitor.wb_fields(int(self.trk.nco_wb_o.value))
            if f["valid"]:
                active = True
                q = self.open.get(f["chan"])
                if q:
                    t = q.pop(0)
                    self.lat.setdefault(f["chan"], []).append(cycle - t)
                    self.wbs.append((cycle, f["chan"], t))
            if active:
                await RisingEdge(clk)
                await ReadOnly()
            else:
                await sleep_until_change(starts)
                await to_sample_point(self._clk)

    def worst(self):
        """(latency, channel, epoch index) of the largest close-to-write-back time."""
        best = None
        for c, v in self.lat.items():
            for e, x in enumerate(v):
                if best is None or x > best[0]:
                    best = (x, c, e)
        return best

    def update_gaps(self):
        """Cycles between consecutive write-backs whose second message had closed (been
        accepted by the loop engine) by the first one's write-back: the engine was busy with
        it, so each gap is one update's share of the engine (its cycles per update)."""
        return [b[0] - a[0] for a, b in zip(self.wbs, self.wbs[1:]) if b[2] <= a[0]]

    def windows(self, chans):
        """Per epoch index e (while every channel has one): the cycles from the first to the
        last close of epoch e over the channels."""
        n = min(len(self.closes.get(c, [])) for c in chans)
        return [max(self.closes[c][e] for c in chans) - min(self.closes[c][e] for c in chans)
                for e in range(n)]


def check_records_plain(got, chans):
    """Model-free checks of ring-0 records: the record type and length, a running channel,
    its generation, no overrun or configuration-error flag, EPOCH_CNT 0, 1, 2, ... per channel
    in ring order (no dropped record), FIRST only on epoch 0, TAG_SIDX strictly increasing
    per channel and each epoch starting at the previous boundary (CODE_STEP/CAR_FW of a record
    equal to the previous record's *_NEXT words, the NCO write-back rule with no override).
    Returns (errors, records per channel)."""
    errs = []
    by = {c.chan: c for c in chans}
    last = {}
    cnt = {c.chan: 0 for c in chans}
    for n, beats in enumerate(got):
        r = trkm.unpack_record(beats)
        c = r["chan"]
        where = f"record {n} (chan {c})"
        if r["type"] != trkm.REC_TYPE_EPOCH or r["len_m1"] != trkm.REC_BEATS - 1:
            errs.append(f"{where}: type {r['type']} len_m1 {r['len_m1']}")
            continue
        if c not in by:
            errs.append(f"{where}: channel not running")
            continue
        if r["gen"] != by[c].gen or r["band"] != by[c].lane.band:
            errs.append(f"{where}: gen {r['gen']} band {r['band']}")
        if r["overrun"] or r["cfg_err"] or r["ovr"]:
            errs.append(f"{where}: overrun {r['overrun']} override {r['ovr']} cfg_err "
                        f"{r['cfg_err']}")
        if r["epoch_cnt"] != cnt[c]:
            errs.append(f"{where}: EPOCH_CNT {r['epoch_cnt']}, {cnt[c]} expected (a record "
                        f"lost or repeated)")
        if r["first"] != (1 if r["epoch_cnt"] == 0 else 0):
            errs.append(f"{where}: FIRST {r['first']} at EPOCH_CNT {r['epoch_cnt']}")
        p = last.get(c)
        if p is None:
            if r["tag_sidx"] <= by[c].next_sidx:
                errs.append(f"{where}: TAG_SIDX {r['tag_sidx']} not after the start sample "
                            f"{by[c].next_sidx}")
        else:
            if r["tag_sidx"] <= p["tag_sidx"]:
                errs.append(f"{where}: TAG_SIDX {r['tag_sidx']} after {p['tag_sidx']}")
            if r["car_fw"] != p["car_fw_next"] or r["code_step"] != p["code_step_next"]:
                errs.append(f"{where}: CAR_FW/CODE_STEP are not the previous record's "
                            f"write-back words")
        last[c] = r
        cnt[c] = r["epoch_cnt"] + 1
    return errs, cnt


class TopLoadTestBase(TopTrkTestBase):
    """Many channels on the top level, steady-state measurement window."""

    async def start_all(self, bands, profs, ring):
        await self.wr(tm.IRQ_ENABLE, 0xFFFF_00F0)
        await self.start_ring0(ring)
        for k, p in profs.items():
            await self.wr_list(tm.profile_writes(k, p))
        enables = [await self.program_port(bd.port) for bd in bands]
        for bd in bands:
            for ch in bd.chans:
                await self.wr_list(tm.chan_start_writes(ch, self.cfg["num_fingers"]))
        # Spot check of the channel windows: state and generation of every channel.
        for bd in bands:
            for ch in bd.chans:
                st = await self.rd(tm.chan_addr(ch.chan, tm.CH_STATUS))
                if tm.status_state(st) != tm.ST_RUN or tm.status_gen(st) != ch.gen:
                    self.error(f"channel {ch.chan} after START: STATUS 0x{st:08x}")
        return enables

    async def measure_window(self, start_ps, stop_ps):
        """Scheduler counters cleared at start_ps and read at stop_ps (simulation time), the
        lane monitor counting over the same window. Returns the register readings."""
        from cocotb.triggers import Timer
        from cocotb.utils import get_sim_time
        now = get_sim_time("ps")
        if start_ps > now:
            await Timer(start_ps - now, unit="ps")
        await self.wr(tm.SCHED_BASE + schm.R_CNT_CLR, 1)
        self.slot_mon.on = True
        now = get_sim_time("ps")
        if stop_ps > now:
            await Timer(stop_ps - now, unit="ps")
        # CYCLE_LO read copies BUSY and WORDS (scheduler chapter, counters).
        cyc = await self.rd(tm.SCHED_BASE + schm.R_CYCLE_LO)
        self.slot_mon.on = False
        nl = self.cfg["num_lanes"]
        busy = [await self.rd(tm.SCHED_BASE + schm.R_BUSY_LO + 0x10 * k) for k in range(nl)]
        words = [await self.rd(tm.SCHED_BASE + schm.R_WORDS_LO + 0x10 * k) for k in range(nl)]
        return dict(cycles=cyc, busy=busy, words=words)

    async def error_state(self):
        """Overrun counters, error interrupt status, ring-0 drop count."""
        ovr = await self.rd(tm.SCHED_BASE + schm.R_OVERRUNS)
        irq = await self.rd(tm.IRQ_STATUS)
        drop = await self.rd(RING0 + R_DROP)
        stall = await self.rd(tm.TRK_GLB + trkm.GLB_STALL_CNT)
        return dict(overruns=ovr, irq=irq, drop=drop, stall=stall)

    async def wait_closes_settled(self, quiet=4000, limit=200000):
        """Wait until the loop engine's CLOSE_CNT has not changed for 'quiet' core cycles
        (the last boundaries of the stream are processed and their records handed to the
        DMA)."""
        last = await self.rd(tm.TRK_GLB + trkm.GLB_CLOSE_CNT)
        waited = 0
        while waited < limit:
            await self.cycles("clk_core", quiet)
            waited += quiet
            v = await self.rd(tm.TRK_GLB + trkm.GLB_CLOSE_CNT)
            if v == last:
                return v
            last = v
        self.error(f"CLOSE_CNT still changing after {limit} core cycles")
        return last
