"""Tracking-loop engine unit environment (dv/tb/acg_trk_tb.sv: acg_trk with flat ports).

TrkTestBase plays the engine's neighbours one core cycle at a time:
- lanes: one queue of epoch-close messages per lane, offered in order with valid/ready; the
  cycle of the first offer and of the acceptance are kept;
- channel unit: answers each configuration read with the four beats (index 8, 9, 13, 14) of
  the channel's current configuration, 1 to 4 cycles after the request and with random gaps,
  all within 12 cycles; random request ready;
- lock unit: answers each lock request exactly LOCK_LAT cycles later with a response made by
  the test's policy (random flags, a false-lock correction, synchronization events, or the
  lock-unit model acg_model.lock for closed loops); drives pess_lock_i;
- channel unit and DMA: take the NCO write-backs and the 8-beat records.
Every lock request, write-back and record is checked bit-exact against the loop-engine model
(acg_model.trk): the lock request when it appears, the write-back and record with the lock
response the test sent. The records' time tags are checked monotonic per channel: above the
previous record's, or equal to it in an OVERRUN record (an epoch that took no sample).

Cycle loop: inputs of a cycle are driven just after the rising edge that starts it, outputs
are read in its read-only phase, a handshake completes when valid and ready are both high.

In the run folder each test leaves trk_errors_<test>.txt (every mismatch) and
trk_fail_<test>.jsonl (the stimulus, configuration, profile, loop state and lock response of
the first failing messages, for a replay against the model).
"""

import json
from dataclasses import asdict, dataclass

from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from acg_env.env_base import PERIOD_CORE_PS, AcgTestBase, RegPortMaster
from acg_model import cfg as acg_cfg
from acg_model import lock as lm
from acg_model import trk as tm

MASK32 = (1 << 32) - 1
# Each datapath form's schedule as the loop-engine chapter states it, checked by the
# environment on every message and by the timing cases: lock request to NCO write-back in
# cycles (the lock response comes LOCK_LAT cycles after the request in both forms), issue to
# lock request, whether the 8 record beats start in the write-back's cycle, TRK_INFO's
# initiation interval and issue-to-write-back fields, and the largest acceptance to
# write-back of a message on an idle engine. None: not stated (a check that needs it fails).
SCHEDULE = {
    "pipelined": dict(lreq_to_wb=tm.ISSUE_TO_WB - 47, issue_to_lreq=47, rec_at_wb=True,
                      info_ii=tm.TRK_II, info_lat=tm.ISSUE_TO_WB,
                      idle_acc_to_wb=13 + tm.ISSUE_TO_WB),
    # issue to lock request 71, issue to write-back 187 with the record beats from it, issue
    # interval 96, acceptance to issue at most 13 on an idle engine (section Datapath forms)
    "iterative": dict(lreq_to_wb=187 - 71, issue_to_lreq=71, rec_at_wb=True, info_ii=96,
                      info_lat=187, idle_acc_to_wb=13 + 187),
}
CLOSE_FIELDS = [("acc", 512), ("sat", 8), ("tag_sidx", 48), ("tag_cp_frac", 32),
                ("tag_cp_idx", 14), ("tag_sec_idx", 7), ("tag_car_phase", 32),
                ("car_fw", 32), ("code_step", 32), ("epoch_cnt", 32), ("chan", 7),
                ("gen", 4), ("band", 2), ("first", 1), ("resume", 1), ("overrun", 1),
                ("cfg_err", 1)]
LREQ_FIELDS = ["chan", "gen", "first", "overrun", "bs_en", "sc_en", "fl_en", "cn0_en",
               "sym_en", "i_p", "q_p", "code_corr", "sec_len", "sec_code", "sec_idx", "prof"]
WB_FIELDS = ["chan", "gen", "car_fw", "code_step", "phase_flip", "sec_reset", "no_update"]


def acc_value(acc):
    v = 0
    for f in range(tm.MAX_FINGERS):
        for c in range(2):
            v |= (acc[f][c] & MASK32) << (32 * (2 * f + c))
    return v


@dataclass
class Close:
    """One epoch-close message and everything the test learns about it."""

    msg: dict
    pess: int = 0  # pess_lock_i of the channel while the message is processed
    ready_cycle: int = 0  # first cycle in which the lane may offer it
    lane: int = 0
    offer_cycle: int = None
    accept_cycle: int = None
    cfg: tm.TrkCfg = None
    prof: tm.Profile = None
    pre: tm.Pre = None
    rsp: dict = None
    lreq_cycle: int = None
    post: tm.Post = None
    wb_cycle: int = None
    rec_beats: list = None  # the record's beats as the engine sent them
    on_wb: object = None  # callback(test, close)


class TrkTestBase(AcgTestBase):
    CLOCKS = {"clk_i": PERIOD_CORE_PS}
    RESETS = {"rst_ni": "clk_i"}
    WATCHDOG_CYCLES = 200000
    CFG_RDY_PROB = 1.0
    CFG_GAP_PROB = 0.0
    # Cycles from a configuration read to its first beat: None for 1 to 4 at random.
    CFG_DELAY = None
    PESS_FOLLOWS_RSP = False
    # pess_lock_i of a channel takes its lock response's pess_lock in the response's cycle, as
    # the lock unit's output does (the message in flight keeps the bank of its issue).
    PESS_AT_RSP = False
    # Probability per cycle that pess_lock_i of a channel with no message offered or in
    # flight toggles (a message must read only its own channel's bit, at its issue).
    PESS_IDLE_TOGGLE = 0.0

    def build_env(self):
        self.cfg_name, self.hw = acg_cfg.current()
        # Datapath form of the loop engine (acg_cfg_t.dp_iter bit DPI_TRK): both forms give
        # the same results; the schedule checks below differ (loop-engine chapter).
        self.iterative = acg_cfg.trk_iterative(self.hw)
        self.form = "iterative" if self.iterative else "pipelined"
        self.sched = SCHEDULE[self.form]
        self.NL = self.hw["num_lanes"]
        self.NCH = self.hw["num_chan"]
        self.F = self.hw["num_fingers"]
        self.NPROF = tm.nprof(self.NCH)
        tm.self_check()
        open(f"trk_fail_{type(self).__name__}.jsonl", "w").close()
        self.model = tm.TrkModel(self.NCH, self.F)
        self.reg = RegPortMaster(self.dut, "reg", self.dut.clk_i)
        self.chan_cfg = [tm.TrkCfg() for _ in range(self.NCH)]
        self.pess = [0] * self.NCH
        self.lane_q = [[] for _ in range(self.NL)]
        self.lane_cur = [None] * self.NL
        self.inflight = {}
        self.fetch_q = []  # accepted, configuration not yet read (any order of channels)
        self.beat_q = []  # (cycle, idx, data, last)
        self.rsp_q = []  # (cycle, chan, gen, rsp)
        self.rec_exp = []  # (close, beats)
        self.rec_got = []
        self.done = []
        self.cycle = 0
        self.stall_any = 0
        self.stall_sum = 0
        self.lreq_cycles = []
        self.wb_cycles = []
        self.last_tag = {}
        self.rsp_policy = lambda close: tm.quiet_rsp()
        self.lock_model = lm.LockModel(self.NCH)
        self.recs = 0
        self.stop_loop = False
        self.cover = {}
        self.failed = {}
        self.pess_pending = []
        self.prof_alt = {}
        self.failed_logged = set()
        self.failed_dumped = set()

    def error(self, msg, close=None):
        """Record a mismatch (AcgTestBase.error); with the message's stimulus, the first few
        failing messages are also logged in full for a replay against the model."""
        super().error(msg)
        if close is not None and close.msg is not None:
            key = (close.msg["chan"], close.msg["gen"], close.msg["epoch_cnt"])
            self.failed.setdefault(key, close)
            if len(self.failed) <= 50 and key not in self.failed_dumped:
                self.failed_dumped.add(key)
                rec = dict(msg=close.msg, cfg=asdict(close.cfg) if close.cfg else None,
                           pess=close.pess, prof=asdict(close.prof) if close.prof else None,
                           rsp=close.rsp, state=asdict(close.pre.state) if close.pre else None,
                           staging=[asdict(p) for p in self.model.staging], error=msg)
                with open(f"trk_fail_{type(self).__name__}.jsonl", "a") as fh:
                    fh.write(json.dumps(rec) + "\n")
            if len(self.failed) <= 6 and key not in self.failed_logged:
                self.failed_logged.add(key)
                self.logger.error(f"  stimulus of chan {key[0]} gen {key[1]} epoch {key[2]}: "
                                  f"msg {close.msg} cfg {close.cfg} pess {close.pess} "
                                  f"prof {close.prof} rsp {close.rsp} state "
                                  f"{close.pre.state if close.pre else None}")

    def check_phase(self):
        """Every mismatch goes to trk_errors_<test>.txt in the run folder, then the base
        class fails the test if there was any."""
        with open(f"trk_errors_{type(self).__name__}.txt", "w") as fh:
            fh.write("\n".join(self.errors) + "\n")
        super().check_phase()

    def cov(self, name):
        self.cover[name] = self.cover.get(name, 0) + 1

    async def init_inputs(self):
        d = self.dut
        d.close_valid_i.value = 0
        for name, _ in CLOSE_FIELDS:
            getattr(d, f"close_{name}_i").value = 0
        d.cfg_rd_ready_i.value = 0
        d.cfg_beat_valid_i.value = 0
        d.cfg_beat_last_i.value = 0
        d.cfg_beat_idx_i.value = 0
        d.cfg_beat_data_i.value = 0
        self.drive_rsp(None)
        d.pess_lock_i.value = 0
        self.reg.idle()

    # ---------------------------------------------------------------- registers
    async def wr(self, addr, data):
        err = await self.reg.write(addr, data)
        if err:
            self.error(f"register write 0x{addr:05x} answered err")

    async def rd(self, addr):
        v, err = await self.reg.read(addr)
        if err:
            self.error(f"register read 0x{addr:05x} answered err")
        return v

    async def load_profile(self, p, prof, commit=True):
        base = tm.TRK_BASE + tm.PROF_STRIDE * p
        for off, v in prof.reg_writes():
            await self.wr(base + off, v)
        self.model.staging[p] = prof.copy()
        if commit:
            await self.wr(base + tm.PROF_COMMIT, 1)
            self.model.commit(p)

    async def check_state_readback(self, chans):
        for c in chans:
            exp = self.model.state[c].readback()
            for w in range(8):
                got = await self.rd(tm.STATE_RB_BASE + tm.STATE_RB_STRIDE * c + 4 * w)
                if got != exp[w]:
                    name = ["A_LO", "A_HI", "V_LO", "V_HI", "CI_LO", "CI_HI", "PREV_I",
                            "PREV_Q"][w]
                    self.error(f"chan {c} loop state {name}: got 0x{got:08x} "
                               f"expected 0x{exp[w]:08x}")

    # ---------------------------------------------------------------- stimulus
    def offer(self, close, lane=None, delay=0):
        """Queue a message on a lane (random lane if None), not before cycle + delay."""
        ch = close.msg["chan"]
        lane = int(self.rng.integers(0, self.NL)) if lane is None else lane
        close.lane = lane
        close.ready_cycle = self.cycle + delay
        self.lane_q[lane].append(close)

    def drive_lanes(self):
        d = self.dut
        changed = False
        for lane in range(self.NL):
            if self.lane_cur[lane] is None and self.lane_q[lane] and \
                    self.lane_q[lane][0].ready_cycle <= self.cycle:
                cl = self.lane_q[lane].pop(0)
                ch = cl.msg["chan"]
                if ch in self.inflight:
                    self.error(f"test bug: chan {ch} offered while in flight")
                self.inflight[ch] = cl
                if self.PESS_FOLLOWS_RSP or self.PESS_AT_RSP:
                    cl.pess = self.pess[ch]
                else:
                    self.pess_set(ch, cl.pess)
                cl.offer_cycle = self.cycle
                self.lane_cur[lane] = cl
                changed = True
        if changed:
            for name, w in CLOSE_FIELDS:
                v = 0
                for lane in range(self.NL):
                    cl = self.lane_cur[lane]
                    if cl is None:
                        continue
                    x = acc_value(cl.msg["acc"]) if name == "acc" else int(cl.msg.get(name, 0))
                    v |= (x & ((1 << w) - 1)) << (w * lane)
                getattr(d, f"close_{name}_i").value = v
        d.close_valid_i.value = sum(1 << lane for lane in range(self.NL)
                                    if self.lane_cur[lane] is not None)

    def toggle_idle_pess(self):
        """Toggle pess_lock_i of a random channel that no message of the test uses now (none
        queued, offered or in flight)."""
        if self.rng.random() >= self.PESS_IDLE_TOGGLE:
            return
        ch = int(self.rng.integers(0, self.NCH))
        busy = ch in self.inflight or any(cl.msg["chan"] == ch for q in self.lane_q for cl in q)
        if not busy:
            self.pess_set(ch, 1 - self.pess[ch])
            self.cov("pess_idle_toggle")

    def pess_set(self, ch, val):
        self.pess[ch] = int(val)
        self.dut.pess_lock_i.value = sum(b << i for i, b in enumerate(self.pess))

    def drive_rsp(self, r):
        d = self.dut
        d.lrsp_valid_i.value = int(r is not None)
        d.lrsp_chan_i.value = r[1] if r else 0
        d.lrsp_gen_i.value = r[2] if r else 0
        rsp = r[3] if r else tm.quiet_rsp()
        for k in tm.LOCK_RSP_FIELDS:
            getattr(d, f"lrsp_{k}_i").value = int(rsp[k]) & (MASK32 if k == "fl_corr" else
                                                             0xFFFF)

    # ---------------------------------------------------------------- cycle loop
    async def run(self, until=None, limit=100000):
        """Run the cycle loop until no message is queued or in flight and every record is
        in (or until() returns True), at most 'limit' cycles."""
        d = self.dut
        rng = self.rng
        start = self.cycle
        while True:
            await RisingEdge(d.clk_i)
            self.cycle += 1
            cyc = self.cycle
            if cyc - start > limit:
                self.error(f"run: not finished within {limit} cycles "
                           f"({len(self.inflight)} in flight)")
                return
            for ch, val in self.pess_pending:
                self.pess_set(ch, val)
            self.pess_pending = []
            self.drive_lanes()
            cfg_rdy = int(rng.random() < self.CFG_RDY_PROB)
            d.cfg_rd_ready_i.value = cfg_rdy
            beat = None
            if self.beat_q and self.beat_q[0][0] <= cyc:
                beat = self.beat_q.pop(0)
            d.cfg_beat_valid_i.value = int(beat is not None)
            if beat is not None:
                d.cfg_beat_idx_i.value = beat[1]
                d.cfg_beat_data_i.value = beat[2]
                d.cfg_beat_last_i.value = beat[3]
            r = None
            if self.rsp_q and self.rsp_q[0][0] <= cyc:
                r = self.rsp_q.pop(0)
                if r[0] != cyc:
                    self.error(f"test bug: lock response due at {r[0]} driven at {cyc}")
            self.drive_rsp(r)
            if r is not None and self.PESS_AT_RSP:
                self.pess_set(r[1], int(r[3]["pess_lock"]))
            if self.PESS_IDLE_TOGGLE:
                self.toggle_idle_pess()
            await ReadOnly()
            self.sample_lanes(cyc)
            if int(d.cfg_rd_valid_o.value) and cfg_rdy:
                self.take_cfg_read(int(d.cfg_rd_chan_o.value), cyc)
            if int(d.lreq_valid_o.value):
                self.take_lreq(cyc)
            if int(d.wb_valid_o.value):
                self.take_wb(cyc)
            if int(d.rec_valid_o.value):
                self.take_rec(cyc)
            if until is not None and until():
                return
            if until is None and not self.inflight and not any(self.lane_q) and \
                    all(c is None for c in self.lane_cur) and not self.rec_exp:
                return

    def sample_lanes(self, cyc):
        d = self.dut
        valid = int(d.close_valid_i.value)
        ready = int(d.close_ready_o.value)
        stalled = 0
        for lane in range(self.NL):
            cl = self.lane_cur[lane]
            if cl is None:
                continue
            if (ready >> lane) & 1:
                cl.accept_cycle = cyc
                self.lane_cur[lane] = None
                self.fetch_q.append(cl)
            elif (valid >> lane) & 1:
                stalled += 1
        self.stall_sum += stalled
        self.stall_any += int(stalled > 0)
        if stalled:
            self.cov("close_fifo_full")

    def take_cfg_read(self, ch, cyc):
        cands = [c for c in self.fetch_q if c.msg["chan"] == ch]
        if not cands:
            self.error(f"cycle {cyc}: configuration read of chan {ch} with no accepted "
                       f"message waiting")
            return
        cl = cands[0]
        self.fetch_q.remove(cl)
        cl.cfg = self.chan_cfg[ch].copy()
        t = cyc + (self.CFG_DELAY if self.CFG_DELAY else int(self.rng.integers(1, 5)))
        if self.beat_q:
            t = max(t, self.beat_q[-1][0] + 1)
        beats = tm.cfg_beats(cl.cfg)
        for k, (idx, data) in enumerate(beats):
            if k and self.CFG_GAP_PROB and self.rng.random() < self.CFG_GAP_PROB and \
                    t + (len(beats) - k) < cyc + 12:
                t += 1
            self.beat_q.append((t, idx, data, int(k == len(beats) - 1)))
            t += 1

    def take_lreq(self, cyc):
        d = self.dut
        got = {k: int(getattr(d, f"lreq_{k}_o").value) for k in LREQ_FIELDS}
        ch = got["chan"]
        cl = self.inflight.get(ch)
        if cl is None or cl.cfg is None or cl.lreq_cycle is not None:
            self.error(f"cycle {cyc}: lock request for chan {ch} not expected")
            return
        cl.lreq_cycle = cyc
        self.lreq_cycles.append(cyc)
        # A COMMIT racing the issue: the engine uses the whole old or the whole new profile;
        # the lock request's profile fields tell which.
        pidx = self.model.prof_index(cl.cfg)
        cands = [self.model.prof[pidx]]
        if pidx in self.prof_alt:
            cands.append(self.prof_alt[pidx])
        for k, prof in enumerate(cands):
            cl.prof = prof.copy()
            cl.pre = self.model.pre(cl.msg, cl.cfg, cl.pess, cl.prof)
            if cl.pre.lock_req["prof"] == got["prof"]:
                if len(cands) > 1:
                    self.cov("commit_race_new" if k == 0 else "commit_race_old")
                break
        exp = cl.pre.lock_req
        for k in LREQ_FIELDS:
            if got[k] != exp[k]:
                self.error(f"chan {ch} epoch {cl.msg['epoch_cnt']} lock request {k}: got "
                           f"0x{got[k]:x} expected 0x{exp[k]:x}", cl)
        cl.rsp = self.make_rsp(cl)
        self.rsp_q.append((cyc + tm.LOCK_LAT, ch, cl.msg["gen"], cl.rsp))

    def make_rsp(self, cl):
        """The response policy's answer; for an OVERRUN or RESUME request as well (the engine
        applies no correction and no synchronization action for those)."""
        return dict(self.rsp_policy(cl))

    def take_wb(self, cyc):
        d = self.dut
        got = {k: int(getattr(d, f"wb_{k}_o").value) for k in WB_FIELDS}
        ch = got["chan"]
        cl = self.inflight.pop(ch, None)
        if cl is None or cl.rsp is None:
            self.error(f"cycle {cyc}: write-back for chan {ch} not expected")
            return
        cl.wb_cycle = cyc
        self.wb_cycles.append(cyc)
        cl.post = self.model.post(cl.pre, cl.rsp)
        exp = cl.post.wb
        fields = WB_FIELDS if not exp["no_update"] else ["chan", "gen", "no_update"]
        for k in fields:
            if got[k] != exp[k]:
                self.error(f"chan {ch} epoch {cl.msg['epoch_cnt']} write-back {k}: got "
                           f"0x{got[k]:x} expected 0x{exp[k]:x}", cl)
        want = self.sched["lreq_to_wb"]
        if want is None:
            self.error(f"{self.form} form: lock request to write-back not stated")
        elif cyc - cl.lreq_cycle != want:
            self.error(f"chan {ch}: write-back {cyc - cl.lreq_cycle} cycles after the lock "
                       f"request, expected {want} ({self.form} form)")
        if self.PESS_FOLLOWS_RSP:
            self.pess_pending.append((ch, int(cl.rsp["pess_lock"])))
        self.rec_exp.append((cl, cl.post.beats))
        self.done.append(cl)
        self.note_cover(cl)
        if cl.on_wb is not None:
            cl.on_wb(self, cl)

    def take_rec(self, cyc):
        d = self.dut
        self.rec_got.append(int(d.rec_data_o.value))
        last = int(d.rec_last_o.value)
        n = len(self.rec_got)
        if n == 1:
            self.rec_start = cyc
        if last != int(n == tm.REC_BEATS):
            self.error(f"cycle {cyc}: record beat {n - 1} has last = {last}")
        if n < tm.REC_BEATS and not last:
            return
        beats, self.rec_got = self.rec_got, []
        if not self.rec_exp:
            self.error(f"cycle {cyc}: record not expected")
            return
        cl, exp = self.rec_exp.pop(0)
        cl.rec_beats = beats
        self.recs += 1
        # record beats 0 .. 7 in the write-back cycle and the 7 cycles after it
        if self.sched["rec_at_wb"] and (self.rec_start != cl.wb_cycle or
                                        cyc != self.rec_start + tm.REC_BEATS - 1):
            self.error(f"chan {cl.msg['chan']}: record beats in cycles {self.rec_start} .. "
                       f"{cyc}, write-back in cycle {cl.wb_cycle}", cl)
        if len(beats) != tm.REC_BEATS:
            self.error(f"chan {cl.msg['chan']}: record of {len(beats)} beats")
            return
        for m in tm.record_diff(exp, beats)[:10]:
            self.error(f"chan {cl.msg['chan']} epoch {cl.msg['epoch_cnt']} record: {m}", cl)
        got = tm.unpack_record(beats)
        key = (got["chan"], got["gen"])
        prev = self.last_tag.get(key)
        # Tags never decrease: each record's is above the previous one, except that an
        # OVERRUN record of an epoch that took no sample repeats it (architecture, ordering).
        tag_ok = prev is None or got["tag_sidx"] > prev[0] or \
            (got["overrun"] and got["tag_sidx"] == prev[0])
        if prev is not None and not (tag_ok and got["epoch_cnt"] > prev[1]):
            self.error(f"chan {key[0]} gen {key[1]}: record time tag {got['tag_sidx']} / "
                       f"epoch {got['epoch_cnt']} (OVERRUN {got['overrun']}) not after {prev}")
        if prev is not None and got["tag_sidx"] == prev[0]:
            self.cov("overrun_tag_repeated")
        self.last_tag[key] = (got["tag_sidx"], got["epoch_cnt"])

    def note_cover(self, cl):
        p, c, m = cl.pre, cl.cfg, cl.msg
        i_p, q_p = m["acc"][c.fsel_p]
        self.cov("records")
        if m["first"]:
            self.cov("first_epoch")
            d = tm.s32(m["car_fw"]) - (tm.s32(c.aid_fw) if c.aid_en else 0)
            if d != tm.sat(d, 32):
                self.cov("first_start_clamp")
        if c.fll_en and not p.state.prev_valid:
            self.cov("fll_prev_invalid")
        if p.detail["fll"].get("folded") and c.fll_fold:
            self.cov("fll_fold")
        if i_p == 0 and q_p != 0:
            self.cov("costas_q_axis")
        if i_p == 0 and q_p == 0:
            self.cov("cordic_zero")
        if p.m_e + p.m_l == 0:
            self.cov("dll_den_zero")
        self.cov(f"bank{p.bank}")
        self.cov("order3" if cl.prof.order3 else "order2")
        if c.ovr_carr:
            self.cov("override_carr")
        if c.ovr_code:
            self.cov("override_code")
        if c.aid_en and c.aid_fw:
            self.cov("aid_fw")
        if c.aid_dfw:
            self.cov("aid_dfw")
        if cl.rsp["false_lock"] and not p.hold and not c.ovr_carr:
            self.cov("false_lock_applied")
        if cl.post.wb["phase_flip"]:
            self.cov("sec_phase_flip")
        if cl.post.code_step_next in (1, MASK32) and not c.ovr_code and not p.hold:
            self.cov("code_step_clamp")
        lim = (1 << 63) - 1
        st = cl.post.state
        if st is not None and any(abs(x) >= lim for x in (st.a, st.v, st.ci)):
            self.cov("filter_saturation")
        if m["overrun"]:
            self.cov("overrun_record")
        if m.get("resume"):
            self.cov("resume_record")

    # ---------------------------------------------------------------- reset under traffic
    async def reset_mid_cycle(self, cycles=5):
        """Assert rst_ni asynchronously a quarter cycle after a rising edge (the cycle loop
        must not be running), hold it 'cycles' cycles, release it on a falling edge. Every
        expectation of the environment is dropped (messages offered, queued or in flight,
        configuration beats, lock responses, records), the inputs go idle, and the model
        starts again from its reset values (the profiles' active and staging sets; the loop
        state of a channel is not defined after a reset until its FIRST message)."""
        d = self.dut
        await RisingEdge(d.clk_i)
        await Timer(PERIOD_CORE_PS // 4, unit="ps")
        d.rst_ni.value = 0
        self.cycle += 1
        for name, _ in CLOSE_FIELDS:
            getattr(d, f"close_{name}_i").value = 0
        d.close_valid_i.value = 0
        d.cfg_rd_ready_i.value = 0
        d.cfg_beat_valid_i.value = 0
        self.drive_rsp(None)
        self.lane_q = [[] for _ in range(self.NL)]
        self.lane_cur = [None] * self.NL
        self.inflight = {}
        self.fetch_q = []
        self.beat_q = []
        self.rsp_q = []
        self.rec_exp = []
        self.rec_got = []
        self.model = tm.TrkModel(self.NCH, self.F)
        self.prof_alt = {}
        self.last_tag = {}
        for _ in range(cycles):
            await RisingEdge(d.clk_i)
            self.cycle += 1
        await FallingEdge(d.clk_i)
        d.rst_ni.value = 1

    # ---------------------------------------------------------------- closed loops
    def start_loop(self, sim, cfg_fn, epochs, lane=None, on_epoch=None):
        """Run a channel in closed loop with the model: the channel simulator makes each
        epoch's message from the write-back of the previous one (NCO write-back rule, with the
        configuration of the next epoch from cfg_fn(epoch)). on_epoch(close) after each."""
        ch = sim.chan
        self.loops = getattr(self, "loops", {})
        self.loops[ch] = dict(sim=sim, cfg_fn=cfg_fn, left=epochs, closes=[], lane=lane,
                              on_epoch=on_epoch)
        self.chan_cfg[ch] = cfg_fn(0).copy()
        self._loop_offer(ch)

    def _loop_offer(self, ch):
        lp = self.loops[ch]
        if lp["left"] == 0:
            return
        lp["left"] -= 1
        self.chan_cfg[ch] = lp["cfg_fn"](lp["sim"].epoch).copy()
        cl = Close(msg=lp["sim"].next_close(), on_wb=self._loop_wb)
        self.offer(cl, lane=lp["lane"])

    def _loop_wb(self, _test, cl):
        ch = cl.msg["chan"]
        lp = self.loops[ch]
        lp["closes"].append(cl)
        lp["sim"].apply_wb(cl.post.wb, lp["cfg_fn"](lp["sim"].epoch + 1))
        if lp["on_epoch"] is not None:
            lp["on_epoch"](cl)
        self._loop_offer(ch)

    def lockdet_rsp(self, cl):
        """Lock response of the lock-unit model (acg_model.lock) to the engine's lock request
        (which the test has checked against the engine model); with the enables of the loop
        configuration (all 0 by default) only the lock flags are then reported."""
        return lm.rsp_only(self.lock_model.request(cl.pre.lock_req))

    # ---------------------------------------------------------------- figures
    def latency_figures(self, closes, t0=None):
        """(worst close-to-write-back from t0 or each offer, worst acceptance-to-write-back,
        minimum and mean gap between consecutive write-backs)."""
        wbs = sorted(c.wb_cycle for c in closes)
        gaps = [b - a for a, b in zip(wbs, wbs[1:])]
        lat_close = max(c.wb_cycle - (t0 if t0 is not None else c.offer_cycle)
                        for c in closes)
        lat_acc = max(c.wb_cycle - c.accept_cycle for c in closes)
        mean_gap = (wbs[-1] - wbs[0]) / (len(wbs) - 1) if len(wbs) > 1 else 0
        return lat_close, lat_acc, (min(gaps) if gaps else 0), mean_gap
