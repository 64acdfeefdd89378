"""Channel-scheduler unit environment (dv/tb/acg_sched_tb.sv: acg_sched alone).

SchedTestBase plays the scheduler's neighbours one cycle at a time:
- band writers: a write index W per band that grows by one word (8 samples) every
  'period' cycles, or is set by the test (writer status driven every cycle);
- channel unit: start, stop, configuration and propagation events, one a cycle;
- lanes: take grants (random or test-controlled ready), run each slot for its words (two
  cycles a buffer word when a lane word is 4 samples) after a restart time, drive busy and
  word, and report the slot end: closed when the channel's true boundary lies in the slot
  (next_sidx = the boundary), the lane's next sample otherwise; an OVERRUN grant ends as an
  overrun;
- loop engine: an NCO write-back of the channel's generation some cycles after each closing
  slot end (and, on request, stale-generation slot ends and write-backs that must be
  ignored).

Each decision (a grant seen for the first time) is checked against acg_model.sched: the
channel must be READY and a candidate, no channel that has been a candidate for the whole
decision window (refresh age plus tree and issue latency) may be earlier by the EDF rule,
and start, generation, band, kind, words and the continuation bit cont must match the model
for a write index that the band had inside that window. When the candidate set has been
stable for the window this is the exact EDF decision; such decisions are counted as exact.

Cycle loop: inputs of cycle t are driven after the rising edge that starts t, outputs are
read in its read-only phase; the model applies the inputs of cycle t after the checks of t.
"""

import os
from dataclasses import dataclass, field

from cocotb.triggers import ReadOnly, RisingEdge

from acg_env.env_base import PERIOD_CORE_PS, AcgTestBase, RegPortMaster
from acg_env.lane_env import DONE_LAYOUT, GRANT_LAYOUT, pack, unpack
from acg_model import cfg as acg_cfg
from acg_model import sched as sm

SCHED_BASE = 0x60000
WSTAT_LAYOUT = [("active", 1), ("wr_sidx", 48)]
WSTAT_W = 49
EV_LAYOUT = [("epoch_samples", 24), ("start", 48), ("band", 2), ("gen", 4), ("chan", 7),
             ("kind", 2), ("valid", 1)]
NCOWB_LAYOUT = [("no_update", 1), ("sec_reset", 1), ("phase_flip", 1), ("code_step", 32),
                ("car_fw", 32), ("gen", 4), ("chan", 7), ("valid", 1)]
GRANT_W = sum(w for _, w in GRANT_LAYOUT)
DONE_W = sum(w for _, w in DONE_LAYOUT)


@dataclass
class Slot:
    lane: int
    chan: int
    gen: int
    band: int
    start: int
    words: int
    kind: int
    decided: int
    cont: int = 0
    taken: int = -1
    first_word: int = -1
    k: int = 0  # lane words entered
    lane_words: int = 0
    closed: bool = False
    overrun: bool = False
    next_sidx: int = 0


@dataclass
class LaneModel:
    active: Slot = None
    nxt: Slot = None
    offered: Slot = None  # decision currently shown on grant_o
    taken_prev: object = False
    take_had_cand: bool = False
    restart_at: int = 0
    busy_cycles: int = 0
    word_count: int = 0
    grants: int = 0
    done_q: list = field(default_factory=list)  # (cycle, done dict)


class SchedTestBase(AcgTestBase):
    CLOCKS = {"clk_i": PERIOD_CORE_PS}
    RESETS = {"rst_ni": "clk_i"}
    WATCHDOG_CYCLES = 400000
    RESTART = 9  # cycles from a slot's take (or the previous slot's last word) to its words
    WB_DELAY = 8  # cycles from the last word to done (7 write-back beats)
    ENGINE_DELAY = (20, 200)  # cycles from a closing slot end to the NCO write-back
    READY_PROB = 1.0
    BND_ERR = 12  # largest |true boundary - estimate| in samples
    TRACE = bool(os.environ.get("SCHED_TRACE"))
    TRACE_PROBE = None

    def build_env(self):
        self.cfg_name, self.hw = acg_cfg.current()
        self.nch = self.hw["num_chan"]
        self.nl = self.hw["num_lanes"]
        self.np = self.hw["num_ports"]
        self.N = self.hw["sbuf_words"]
        self.wpc = 8 // self.hw["lane_smp"]  # lane words per buffer word
        self.model = sm.SchedModel(self.nch, self.N)
        self.reg = RegPortMaster(self.dut, "reg", self.dut.clk_i)
        # Decision window: refresh age (one refresh round: 32 cycles in the main
        # configuration, 8 in the smallest), tree and issue latency (log2(NCH) + 3), event
        # entry registers, and margin.
        self.D = sm.refresh_round(self.nch) + (self.nch - 1).bit_length() + 3 + 8
        self.cycle = 0
        self.w = [0] * self.np
        self.w_active = [0] * self.np
        self.w_hist = [[(0, 0)] for _ in range(self.np)]
        self.w_period = [0] * self.np
        self.w_next = [0] * self.np
        self.lanes = [LaneModel() for _ in range(self.nl)]
        self.ev_q = []  # channel events to drive, one a cycle
        self.wb_q = []  # (cycle, chan, gen, no_update) NCO write-backs
        self.true_bnd = [0] * self.nch
        self.cand = [False] * self.nch
        self.cand_ovr = [False] * self.nch
        self.cand_since = [0] * self.nch
        self.st_changed = [0] * self.nch
        self.cand_set = set()
        self.issue_wait = [0] * self.nl  # cycles the lane's issue stage has been empty
        self.issue_wait_max = 0  # while a candidate had been eligible for a whole window
        self.last_change = 0
        self.decisions = 0
        self.exact_decisions = 0
        self.kinds = {sm.SLOT_NORMAL: 0, sm.SLOT_OVERRUN: 0}
        self.conts = {0: 0, 1: 0}  # NORMAL grants by their cont bit
        self.prop_firsts = 0  # NORMAL grants checked as the first slot after a CHEV_PROP
        self.prop_since = set()  # channels propagated and not granted since
        self.cover = {}
        self.take_latency = []  # cycles from a take to the next decision on that lane
        self.hold = [False] * self.nl  # test-controlled: lane takes no grant
        self.lane_en = [1] * self.nl  # lane_en_i (CG_EN lane bits), test-controlled
        self.lane_en_prev = [1] * self.nl  # lane_en_i driven in the previous cycle
        self.off_decisions = 0  # new grants on a switched-off lane (errors)
        self.take_when_settled = False
        self.park = 0
        self.park_prev = 0  # park_i driven in the previous cycle (that of a new grant's decision)
        # per channel: (cycle, state, candidate) of the model just before its last CHEV_STOP
        self.stop_prev = {}
        self.ovr_evt_cycles = []
        self.overrun_ends = []
        self.slot_ends = 0
        self.ignored_sent = 0
        self.on_decision = None
        self.stop_loop = False

    async def init_inputs(self):
        d = self.dut
        d.wstat_i.value = 0
        d.chan_ev_i.value = 0
        d.grant_ready_i.value = 0
        d.done_i.value = 0
        d.nco_wb_i.value = 0
        d.lane_busy_i.value = 0
        d.lane_word_i.value = 0
        d.park_i.value = 0
        d.lane_en_i.value = (1 << self.nl) - 1
        self.reg.idle()

    def hit(self, name):
        self.cover[name] = self.cover.get(name, 0) + 1

    # ---------------------------------------------------------------- register helpers
    async def wr(self, off, val, expect_err=0):
        err = await self.reg.write(SCHED_BASE + off, val)
        if err != expect_err:
            self.error(f"write 0x{off:03x}: err {err}, expected {expect_err}")
        return err

    async def rd(self, off, expect_err=0):
        val, err = await self.reg.read(SCHED_BASE + off)
        if err != expect_err:
            self.error(f"read 0x{off:03x}: err {err}, expected {expect_err}")
        return val

    async def set_params(self, **kw):
        """Write scheduler parameters (register and model) while nothing is running."""
        p = self.model.p
        regs = dict(slot_min=sm.R_SLOT_MIN, slot_max=sm.R_SLOT_MAX,
                    ovr_margin=sm.R_OVR_MARGIN, bnd_margin=sm.R_BND_MARGIN)
        for k, v in kw.items():
            if k in regs:
                await self.wr(regs[k], v)
                setattr(p, k, v)
            elif k == "decim":
                for b, x in enumerate(v):
                    await self.wr(sm.R_BAND_DECIM + 8 * b, x)
                    p.decim[b] = x
            elif k == "t0":
                for b, x in enumerate(v):
                    await self.wr(sm.R_BAND_T0 + 8 * b, x)
                    p.t0[b] = x
        self.refresh_all()

    # ---------------------------------------------------------------- stimulus helpers
    def start_chan(self, c, gen, band, start, eps, bnd_err=None):
        self.ev_q.append(("start", c, gen, band, start, eps))
        err = self.BND_ERR if bnd_err is None else bnd_err
        self.true_bnd[c] = start + eps + int(self.rng.integers(-err, err + 1))

    def stop_chan(self, c):
        self.ev_q.append(("stop", c))

    def prop_chan(self, c, start, bnd_err=None):
        """CHEV_PROP for channel c of its current generation: START = start."""
        ch = self.model.ch[c]
        self.ev_q.append(("prop", c, ch.gen, ch.band, start, ch.eps))
        err = self.BND_ERR if bnd_err is None else bnd_err
        self.true_bnd[c] = start + ch.eps + int(self.rng.integers(-err, err + 1))

    def set_writer(self, band, w=None, period=None, active=1):
        if w is not None:
            self.set_w(band, w)
        if period is not None:
            self.w_period[band] = period
            self.w_next[band] = self.cycle + period
        self.w_active[band] = active

    def set_w(self, band, w):
        assert w % 8 == 0 and w >= self.w[band]
        self.w[band] = w
        self.w_hist[band].append((self.cycle, w))
        if len(self.w_hist[band]) > 64:
            del self.w_hist[band][:32]
        self.refresh_band(band)

    def w_window(self, band, t):
        """Write indices the band had in cycles t - D .. t - 1."""
        lo = t - self.D
        vals = []
        hist = self.w_hist[band]
        for i, (cy, w) in enumerate(hist):
            nxt = hist[i + 1][0] if i + 1 < len(hist) else None
            if (nxt is None or nxt > lo) and cy < t:
                vals.append(w)
        return vals or [hist[-1][1]]

    # ---------------------------------------------------------------- candidate tracking
    def refresh_chan(self, c, state=True):
        ch = self.model.ch[c]
        if state:
            self.st_changed[c] = self.cycle
        ok, e = self.model.candidate(c, self.w[ch.band])
        if ok != self.cand[c] or (ok and e.ovr != self.cand_ovr[c]):
            if ok:
                self.cand_set.add(c)
            else:
                self.cand_set.discard(c)
            self.cand[c] = ok
            self.cand_ovr[c] = e.ovr if ok else False
            self.cand_since[c] = self.cycle
            self.last_change = self.cycle

    def refresh_band(self, band):
        for c in range(self.nch):
            if self.model.ch[c].band == band:
                self.refresh_chan(c, state=False)

    def refresh_all(self):
        for c in range(self.nch):
            self.refresh_chan(c)
        self.last_change = self.cycle

    def park_allows(self, c):
        """Whether a grant of channel c may be decided while park_i is high (a test of the
        boundary park overrides it: a channel in the middle of an epoch)."""
        return False

    # ---------------------------------------------------------------- decision check
    def check_decision(self, lane, g):
        t = self.cycle
        m = self.model
        c = g["chan"]
        ch = m.ch[c]
        self.decisions += 1
        tag = f"cycle {t} lane {lane} grant chan {c}"
        # A CHEV_STOP driven in cycle k acts in the design in cycle k + 1, after that cycle's
        # decision (scheduler chapter: events are registered on entry; order in a cycle: slot
        # end, write-back, decision, event). A grant seen in k + 1 or k + 2 may therefore have
        # been decided before the stop: the model takes the decision first, then the stop.
        sp = self.stop_prev.get(c)
        restop = (ch.st != sm.READY and sp is not None and sp[0] >= t - 2 and
                  sp[1] == sm.READY)
        if restop:
            ch.st = sm.READY
            self.cand[c] = sp[2]
        if ch.st != sm.READY:
            self.error(f"{tag}: channel in {sm.ST_NAMES[ch.st]}, not READY")
            return None
        if not self.cand[c]:
            self.error(f"{tag}: channel not eligible (START {ch.start}, BEST {ch.best}, "
                       f"W {self.w[ch.band]})")
        for k, v in (("gen", ch.gen), ("band", ch.band), ("start", ch.start),
                     ("cont", m.grant_cont(c, g["kind"]))):
            if g[k] != v:
                self.error(f"{tag}: {k} {g[k]}, expected {v}")
        if g["kind"] == sm.SLOT_NORMAL:
            self.conts[g["cont"]] = self.conts.get(g["cont"], 0) + 1
            if c in self.prop_since:
                self.prop_firsts += 1
        self.prop_since.discard(c)
        wins = self.w_window(ch.band, t)
        terms = [m.elig(c, w) for w in wins]
        stable = True
        for x in range(self.nch):
            if x == c or not self.cand[x]:
                continue
            if self.cand_since[x] > t - self.D:
                stable = False
                continue
            ex = m.elig(x, self.w[m.ch[x].band])
            if all(m.earlier(x, ex, c, ec) for ec in terms):
                self.error(f"{tag} (key 0x{m.key(c):04x}, ovr {terms[-1].ovr}): channel {x} "
                           f"(key 0x{m.key(x):04x}, ovr {ex.ovr}) is earlier and was eligible "
                           f"for the whole window")
                break
            if not ex.ovr and not terms[-1].ovr and m.key(x) == m.key(c):
                self.hit("cp_equal_keys")
        if self.cand_since[c] > t - self.D:
            stable = False
        if stable and len(set(wins)) == 1:
            self.exact_decisions += 1
        opts = [m.slot(c, w) for w in wins]
        kind = g["kind"]
        if kind == sm.SLOT_NORMAL:
            ok_words = [wd for kd, wd in opts if kd == sm.SLOT_NORMAL]
            if g["words"] not in ok_words:
                self.error(f"{tag}: NORMAL {g['words']} words, expected {opts} "
                           f"(W in window {wins}, START {ch.start}, BEST {ch.best})")
            w_now = self.w[ch.band]
            if g["words"] < 1 or g["start"] + 8 * g["words"] > w_now:
                self.error(f"{tag}: {g['words']} words from {g['start']} exceed W {w_now}")
            if w_now - 8 * (g["start"] >> 3) > 8 * self.N:
                self.error(f"{tag}: NORMAL grant of overwritten samples (START {g['start']}, "
                           f"W {w_now})")
            if g["words"] == m.p.slot_max:
                self.hit("cp_slot_max_grant")
            if terms[-1].bnd_in and g["words"] < min(m.p.slot_max, terms[-1].avail >> 3):
                self.hit("cp_boundary_in_buffer_grant")
        elif kind == sm.SLOT_OVERRUN:
            if not any(kd == sm.SLOT_OVERRUN for kd, _ in opts):
                self.error(f"{tag}: OVERRUN grant, expected {opts} (W {wins}, START "
                           f"{ch.start})")
            self.hit("cp_overrun_at_grant")
        else:
            self.error(f"{tag}: unknown kind {kind}")
        self.kinds[kind] = self.kinds.get(kind, 0) + 1
        self.trace(f"decision lane {lane} chan {c} gen {g['gen']} start {g['start']} "
                   f"words {g['words']} kind {kind}")
        m.grant(c)
        if restop:
            m.ev_stop(c)
            self.st_changed[c] = t
        self.refresh_chan(c)
        slot = Slot(lane=lane, chan=c, gen=ch.gen, band=ch.band, start=g["start"],
                    words=g["words"], kind=kind, decided=t, cont=g["cont"])
        if self.on_decision is not None:
            self.on_decision(slot)
        return slot

    # ---------------------------------------------------------------- lane model
    def lane_step(self, l, ln):
        """Advance lane l by one cycle; returns (busy, word, done value)."""
        t = self.cycle
        busy = int(ln.active is not None or ln.nxt is not None)
        word = 0
        # start the next slot
        if ln.active is None and ln.nxt is not None and t >= ln.restart_at:
            ln.active = ln.nxt
            ln.nxt = None
            s = ln.active
            s.first_word = t
            if s.kind == sm.SLOT_OVERRUN:
                s.lane_words = 0
                s.closed = True
                s.overrun = True
                s.next_sidx = s.start
            else:
                tb = self.true_bnd[s.chan]
                end = s.start + 8 * s.words
                if s.start < tb <= end:
                    s.closed = True
                    s.next_sidx = tb
                    bw = (tb - s.start + 7) // 8
                else:
                    s.next_sidx = end
                    bw = s.words
                s.lane_words = bw * self.wpc
        s = ln.active
        if s is not None and s.first_word <= t:
            if s.k < s.lane_words:
                word = 1
                s.k += 1
            if s.k >= s.lane_words:
                # last word taken: the slot ends at stage 1, done after the write-back
                ln.done_q.append((t + self.WB_DELAY, s))
                ln.active = None
                ln.restart_at = t + self.RESTART
        ln.busy_cycles += busy
        ln.word_count += word
        done = 0
        if ln.done_q and ln.done_q[0][0] <= t:
            _, s = ln.done_q.pop(0)
            done = pack(DONE_LAYOUT, valid=1, chan=s.chan, gen=s.gen, next_sidx=s.next_sidx,
                        closed=int(s.closed), overrun=int(s.overrun))
            self.pending_done.append(s)
        return busy, word, done

    def trace(self, msg):
        if self.TRACE:
            print(f"TRACE {self.cycle}: {msg}")

    def apply_done(self, s):
        self.trace(f"done lane {s.lane} chan {s.chan} gen {s.gen} next {s.next_sidx} "
                   f"closed {int(s.closed)} overrun {int(s.overrun)} "
                   f"st {sm.ST_NAMES[self.model.ch[s.chan].st]}")
        m = self.model
        c = s.chan
        best_before = m.ch[c].best
        applied = m.slot_end(c, s.gen, s.next_sidx, s.closed, s.overrun)
        self.slot_ends += 1
        if s.overrun and applied:
            self.overrun_ends.append((self.cycle, c))
        elif s.closed and applied:
            eps = m.ch[c].eps
            self.true_bnd[c] = s.next_sidx + eps + int(
                self.rng.integers(-self.BND_ERR, self.BND_ERR + 1))
            lo, hi = self.ENGINE_DELAY
            self.wb_q.append((self.cycle + int(self.rng.integers(lo, hi + 1)), c, s.gen, 0))
            if s.next_sidx < best_before:
                self.hit("cp_estimate_high")
            elif s.next_sidx > best_before:
                self.hit("cp_estimate_low")
        self.refresh_chan(c)

    # ---------------------------------------------------------------- cycle loop
    async def run(self, cycles=None, until=None):
        """Run the cycle loop for 'cycles' cycles or until until() is true."""
        d = self.dut
        rng = self.rng
        end = None if cycles is None else self.cycle + cycles
        while True:
            if (end is not None and self.cycle >= end) or (until is not None and until()) \
                    or self.stop_loop:
                await self.idle_inputs()
                return
            await RisingEdge(d.clk_i)
            self.cycle += 1
            t = self.cycle
            # ----- band writers
            for b in range(self.np):
                if self.w_period[b] and self.w_active[b] and t >= self.w_next[b]:
                    self.w_next[b] = t + self.w_period[b]
                    self.set_w(b, self.w[b] + 8)
            ws = 0
            for b in range(self.np):
                ws |= pack(WSTAT_LAYOUT, wr_sidx=self.w[b], active=self.w_active[b]) << (
                    WSTAT_W * b)
            d.wstat_i.value = ws
            # ----- channel event
            ev = None
            evv = 0
            if self.ev_q:
                ev = self.ev_q.pop(0)
                if ev[0] == "start":
                    _, c, gen, band, start, eps = ev
                    evv = pack(EV_LAYOUT, valid=1, kind=sm.CHEV_START, chan=c, gen=gen,
                               band=band, start=start, epoch_samples=eps)
                elif ev[0] == "stop":
                    evv = pack(EV_LAYOUT, valid=1, kind=sm.CHEV_STOP, chan=ev[1],
                               gen=self.model.ch[ev[1]].gen)
                elif ev[0] == "eps":
                    _, c, gen, band, eps = ev
                    evv = pack(EV_LAYOUT, valid=1, kind=sm.CHEV_EPS, chan=c, gen=gen,
                               band=band, epoch_samples=eps)
                elif ev[0] == "prop":
                    _, c, gen, band, start, eps = ev
                    evv = pack(EV_LAYOUT, valid=1, kind=sm.CHEV_PROP, chan=c, gen=gen,
                               band=band, start=start, epoch_samples=eps)
            d.chan_ev_i.value = evv
            # ----- NCO write-back
            wbv = 0
            wb = None
            if self.wb_q:
                self.wb_q.sort()
                if self.wb_q[0][0] <= t:
                    wb = self.wb_q.pop(0)
                    wbv = pack(NCOWB_LAYOUT, valid=1, chan=wb[1], gen=wb[2],
                               no_update=wb[3], car_fw=int(rng.integers(0, 1 << 32)),
                               code_step=int(rng.integers(1, 1 << 32)))
            d.nco_wb_i.value = wbv
            # ----- lanes
            self.pending_done = []
            busy_v = word_v = done_v = 0
            ready_v = 0
            for l, ln in enumerate(self.lanes):
                busy, word, done = self.lane_step(l, ln)
                busy_v |= busy << l
                word_v |= word << l
                done_v |= done << (DONE_W * l)
                rdy = ln.nxt is None and not self.hold[l]
                if self.take_when_settled and t - self.last_change < self.D:
                    rdy = False
                if rdy and self.READY_PROB < 1.0 and rng.random() >= self.READY_PROB:
                    rdy = False
                ready_v |= int(rdy) << l
            d.lane_busy_i.value = busy_v
            d.lane_word_i.value = word_v
            d.done_i.value = done_v
            d.grant_ready_i.value = ready_v
            d.park_i.value = self.park
            en_v = sum(int(e) << l for l, e in enumerate(self.lane_en))
            d.lane_en_i.value = en_v
            # ----- outputs of this cycle
            await ReadOnly()
            gv = int(d.grant_valid_o.value)
            gall = int(d.grant_o.value)
            for l, ln in enumerate(self.lanes):
                valid = (gv >> l) & 1
                g = unpack(GRANT_LAYOUT, (gall >> (GRANT_W * l)) & ((1 << GRANT_W) - 1))
                if valid and ln.offered is None:
                    # the grant register was loaded from the decision of the previous cycle,
                    # which had that cycle's park_i
                    if self.park_prev and not self.park_allows(g["chan"]):
                        self.error(f"cycle {t}: lane {l} grant decided while parked")
                    pre_park = self.park and not self.park_prev
                    if pre_park:
                        # decided before park_i rose: checked as an unparked decision
                        self.park = 0
                        self.refresh_chan(g["chan"])
                    # the grant register was loaded at this cycle's edge, from the decision of
                    # the previous cycle, which had that cycle's lane_en_i
                    if not self.lane_en_prev[l]:
                        self.off_decisions += 1
                        self.error(f"cycle {t}: lane {l} given a grant while its lane_en_i "
                                   f"bit was 0")
                    ln.offered = self.check_decision(l, g)
                    if pre_park:
                        self.park = 1
                        self.refresh_chan(g["chan"])
                    if ln.offered is None:
                        ln.offered = Slot(lane=l, chan=g["chan"], gen=g["gen"],
                                          band=g["band"], start=g["start"], words=g["words"],
                                          kind=g["kind"], decided=t, cont=g["cont"])
                    if ln.taken_prev is not False and ln.take_had_cand:
                        self.take_latency.append(t - ln.taken_prev)
                    ln.taken_prev = False
                elif valid and ln.offered is not None:
                    o = ln.offered
                    if (g["chan"], g["gen"], g["start"], g["words"], g["kind"],
                            g["cont"]) != (o.chan, o.gen, o.start, o.words, o.kind, o.cont):
                        self.error(f"cycle {t}: lane {l} grant payload changed before taken")
                elif not valid and ln.offered is not None:
                    self.error(f"cycle {t}: lane {l} grant valid dropped before taken")
                    ln.offered = None
                if valid and (ready_v >> l) & 1 and ln.offered is not None:
                    s = ln.offered
                    s.taken = t
                    ln.offered = None
                    ln.grants += 1
                    ln.taken_prev = t
                    ln.take_had_cand = any(
                        self.cand[x] and self.cand_since[x] <= t - self.D
                        for x in range(self.nch))
                    ln.nxt = s
                    if ln.active is None:
                        ln.restart_at = max(ln.restart_at, t + self.RESTART)
            # issue latency: an empty issue stage while a candidate has waited a window
            if any(ln.offered is None for ln in self.lanes):
                waiting = bool(self.cand_set) and min(
                    self.cand_since[x] for x in self.cand_set) <= t - self.D
                for l, ln in enumerate(self.lanes):
                    if ln.offered is None and waiting and not self.park and \
                            self.lane_en[l] and self.lane_en_prev[l]:
                        self.issue_wait[l] += 1
                        self.issue_wait_max = max(self.issue_wait_max, self.issue_wait[l])
                    else:
                        self.issue_wait[l] = 0
            else:
                self.issue_wait = [0] * self.nl
            # both lanes offered the same channel
            chans = [ln.offered.chan for ln in self.lanes if ln.offered is not None]
            act = [s.chan for ln in self.lanes for s in (ln.active, ln.nxt) if s is not None]
            if len(set(chans)) != len(chans) or set(chans) & set(act):
                self.error(f"cycle {t}: a channel is in two slots ({chans}, {act})")
            if self.TRACE and self.TRACE_PROBE:
                self.TRACE_PROBE(self)
            if int(d.overrun_evt_o.value):
                self.ovr_evt_cycles.append(t)
            if t % 8 == 0:
                self.idle_check(int(d.idle_o.value))
            self.lane_en_prev = list(self.lane_en)
            self.park_prev = self.park
            # ----- the model takes this cycle's inputs
            if ev is not None:
                self.trace(f"event {ev}")
                m = self.model
                if ev[0] == "start":
                    m.ev_start(*ev[1:])
                elif ev[0] == "stop":
                    self.stop_prev[ev[1]] = (t, m.ch[ev[1]].st, self.cand[ev[1]])
                    m.ev_stop(ev[1])
                elif ev[0] == "eps":
                    m.ev_eps(*ev[1:])
                elif ev[0] == "prop":
                    _, c, gen, _band, start, eps = ev
                    if m.ev_prop(c, gen, start, eps):
                        self.prop_since.add(c)
                self.refresh_chan(ev[1])
            if wb is not None:
                self.trace(f"nco_wb chan {wb[1]} gen {wb[2]}")
                self.model.nco_wb(wb[1], wb[2])
                self.refresh_chan(wb[1])
            for s in self.pending_done:
                self.apply_done(s)

    async def idle_inputs(self):
        """Between runs of the cycle loop (register accesses, set-up) the lanes, writers and
        engine stand still: after the edge that takes the last driven cycle, every valid-only
        input, grant_ready, busy and word go low (the lanes' counts then match the design's
        counters)."""
        d = self.dut
        await RisingEdge(d.clk_i)
        d.chan_ev_i.value = 0
        d.done_i.value = 0
        d.nco_wb_i.value = 0
        d.grant_ready_i.value = 0
        d.lane_busy_i.value = 0
        d.lane_word_i.value = 0

    idle_lag = 3  # cycles the design's idle_o may lag the model

    def idle_check(self, v):
        """idle_o against the model state (a channel whose state changed in the last
        idle_lag cycles is skipped)."""
        for c in range(self.nch):
            if self.cycle - self.st_changed[c] < self.idle_lag:
                continue
            if ((v >> c) & 1) != int(self.model.idle(c)):
                self.error(f"cycle {self.cycle}: idle_o[{c}] = {(v >> c) & 1} in "
                           f"{sm.ST_NAMES[self.model.ch[c].st]}")
                self.st_changed[c] = self.cycle

    # ---------------------------------------------------------------- end of test
    async def drain(self, limit=40000):
        """Stop every channel that is not OFF (CHEV_STOP), let the lanes take the grants
        already decided and finish their slots and the engine its write-backs, until every
        channel is OFF and nothing is outstanding."""
        await self.run(until=lambda: not self.ev_q)
        for c in range(self.nch):
            if self.model.ch[c].st != sm.OFF:
                self.stop_chan(c)
        for l in range(self.nl):
            self.hold[l] = False
        self.take_when_settled = False

        def quiet():
            return all(ln.active is None and ln.nxt is None and ln.offered is None and
                       not ln.done_q for ln in self.lanes) and not self.wb_q and \
                not self.ev_q and all(ch.st == sm.OFF for ch in self.model.ch)

        start = self.cycle
        await self.run(until=lambda: quiet() or self.cycle - start > limit)
        if not quiet():
            busy = [c for c in range(self.nch) if self.model.ch[c].st != sm.OFF]
            self.error(f"drain: not finished in {limit} cycles (channels not OFF: {busy})")

    def report(self, name):
        line = (f"{name} cfg={self.cfg_name} cycles={self.cycle} decisions={self.decisions} "
                f"exact={self.exact_decisions} normal={self.kinds.get(0, 0)} "
                f"overrun={self.kinds.get(1, 0)} cont0={self.conts.get(0, 0)} "
                f"cont1={self.conts.get(1, 0)} prop_first={self.prop_firsts} "
                f"slot_ends={self.slot_ends} "
                f"issue_wait_max={self.issue_wait_max} "
                f"cover={sorted(self.cover.items())}")
        self.logger.info(line)
        print(line)
