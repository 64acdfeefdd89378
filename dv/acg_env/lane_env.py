"""Correlator-lane unit environment (dv/tb/acg_lane_tb.sv: acg_lane with acg_code_ram).

LaneTestBase plays the lane's neighbours one cycle at a time:
- scheduler: offers the planned slot grants in order, a channel only after its previous
  slot has ended (done_o), and checks every done_o against the model; a NORMAL grant's cont
  bit is 0 for a channel's first slot and 1 for its later ones, an OVERRUN grant's 0 (as the
  scheduler gives them), unless the plan sets it;
- channel unit: answers each context request with the 7 state beats and the 5 lane
  configuration beats of the channel (applying a new carrier word and code step at an epoch
  start, as the channel unit does with the loop engine's write-back), takes the write-back
  beats (random ready) and checks them against the model's write-back state;
- sample buffer: accepts a stream command only when no stream is open (so the next command is
  accepted in the cycle after the last word is taken), or with SB_CMD_EARLY = n > 0 already
  while the open stream has at most n words left to deliver (the next stream's words then
  follow its last word, as the sample buffer's read port allows), checks it against the
  grant (band, start, words and cont), and
  delivers the words SB_DELAY cycles after acceptance (random valid gaps optional);
- loop engine: takes the epoch-close messages (random ready) and checks them.
Expected values come from the lane model (acg_model.lane.run_slot), computed at the grant.
The cycles in which word_o is high are kept so that the idle cycles between slots can be
counted.

Cycle loop: inputs of a cycle are driven just after the rising edge that starts it, outputs
are read in its read-only phase, a handshake completes when valid and ready are both high.
"""

from dataclasses import dataclass, field

import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

import acg_seed
from acg_env.codegen_env import CODE_RAM_BASE
from acg_env.env_base import PERIOD_CORE_PS, AcgTestBase, RegPortMaster
from acg_model import cfg as acg_cfg
from acg_model import codegen as cg
from acg_model import lane as lm
from acg_model.smp import code_from_level

MASK32 = (1 << 32) - 1
BAND_SAMPLES = 1 << 16


# Flat layouts of the lane package structs (least significant field first).
GRANT_LAYOUT = [("kind", 2), ("words", 16), ("start", 48), ("band", 2), ("gen", 4),
                ("chan", 7), ("cont", 1)]
DONE_LAYOUT = [("overrun", 1), ("closed", 1), ("next_sidx", 48), ("gen", 4), ("chan", 7),
               ("valid", 1)]
CTX_REQ_LAYOUT = [("gen", 4), ("chan", 7)]
CTX_BEAT_LAYOUT = [("data", 128), ("idx", 4), ("last", 1), ("valid", 1)]
WB_LAYOUT = [("data", 128), ("overrun", 1), ("closed", 1), ("last", 1), ("idx", 3),
             ("gen", 4), ("chan", 7)]
SB_CMD_LAYOUT = [("words", 16), ("start", 48), ("band", 2), ("cont", 1)]
SB_DATA_LAYOUT = [("last", 1), ("overrun", 1), ("smp", 64)]


def pack(layout, **vals):
    return lm._pack(layout, vals)


def unpack(layout, v):
    return lm._unpack(layout, v)


@dataclass
class LaneChan:
    """A channel as the channel unit stores it, with its code and band."""

    chan: int
    name: str
    cfg: lm.LaneCfg
    code: np.ndarray
    lfsr_st: np.ndarray
    state: lm.LaneState
    busy: bool = False
    epochs: int = 0
    slots: int = 0  # slots granted
    new_words: object = None  # function(chan) -> (car_fw, code_step) at an epoch start


@dataclass
class PlannedSlot:
    ch: LaneChan
    words: int
    overrun_at: int = -1  # buffer word sent with overrun = 1 (ends the stream), or -1
    kind: int = 0  # 0 SLOT_NORMAL, 1 SLOT_OVERRUN (no stream)
    cont: int = None  # grant's cont bit; None: 0 for the channel's first slot, 1 later


@dataclass
class GrantedSlot:
    ch: LaneChan
    start: int
    words: int
    stream_words: int  # words the sample buffer sends (up to the overrun word)
    kind: int
    cont: int
    load: lm.LaneState  # state sent in the context beats
    res: lm.SlotResult
    wb_beats: list = field(default_factory=list)
    grant_cycle: int = 0
    ctx_cycle: int = 0  # context request accepted
    done_cycle: int = 0


class LaneTestBase(AcgTestBase):
    CLOCKS = {"clk_i": PERIOD_CORE_PS}
    RESETS = {"rst_ni": "clk_i"}
    WATCHDOG_CYCLES = 200000
    SB_DELAY = 1
    SB_CMD_EARLY = 0  # accept the next command while the open stream has this many words left
    SB_VALID_PROB = 1.0
    WB_READY_PROB = 1.0
    CLOSE_READY_PROB = 1.0
    CTX_LAT = 2
    CTX_GAP_PROB = 0.0
    CTX_REQ_READY_PROB = 1.0

    def build_env(self):
        self.cfg_name, self.hw = acg_cfg.current()
        self.L = self.hw["lane_smp"]
        self.F = self.hw["num_fingers"]
        self.hwd = dict(lane_smp=self.L, num_fingers=self.F, smp_bits=self.hw["smp_bits"])
        self.mem = {}
        self.reg = RegPortMaster(self.dut, "reg", self.dut.clk_i)
        self.bands = {}
        self.closes = 0
        self.slots_done = 0
        self.boundary_pos = set()
        self.sat_seen = 0

    async def init_inputs(self):
        d = self.dut
        for s in ("grant_valid_i", "ctx_req_ready_i", "wb_ready_i", "sb_cmd_ready_i",
                  "sb_data_valid_i", "close_ready_i"):
            getattr(d, s).value = 0
        d.test_mode_i.value = 0
        d.grant_i.value = 0
        d.ctx_beat_i.value = 0
        d.sb_data_i.value = 0
        self.reg.idle()

    # ---------------------------------------------------------------- stimulus helpers
    def band_samples(self, band, seed):
        """Random stored sample codes (I, Q) of one band, BAND_SAMPLES long."""
        rng = np.random.default_rng(acg_seed.seed(seed))
        bits = self.hw["smp_bits"]
        top = 16 if bits == 4 else 4
        lv = 2 * rng.integers(0, top, size=(2, BAND_SAMPLES)) - (top - 1)
        i = code_from_level(lv[0], bits)
        q = code_from_level(lv[1], bits)
        self.bands[band] = (i, q)

    def buffer_word(self, band, sidx):
        i, q = self.bands[band]
        assert sidx + 8 <= BAND_SAMPLES, "test reads past its sample array"
        return [(int(i[sidx + n]), int(q[sidx + n])) for n in range(8)]

    def word_value(self, wd):
        v = 0
        for n, (ic, qc) in enumerate(wd):
            v |= (((ic & 15) << 4) | (qc & 15)) << (8 * n)
        return v

    async def load_mem(self, slot, chips):
        cc = self.hw["code_chips"]
        full = np.zeros(cc, dtype=np.int8)
        full[:len(chips)] = chips
        self.mem[slot] = full
        for v in range(cc // 32):
            word = sum(int(full[32 * v + b]) << b for b in range(32))
            err = await self.reg.write(CODE_RAM_BASE + 4 * (slot * (cc // 32) + v), word)
            if err:
                self.error(f"code RAM write slot {slot} reg {v} answered err")

    def channel(self, chan, name, code_cfg, state, band=0, new_words=None):
        cfg = lm.LaneCfg(code=code_cfg, band=band, epoch_samples=1000)
        code = cg.primary_code(code_cfg, self.mem)
        lst = cg.lfsr_states(code_cfg, code_cfg.code_len) if code_cfg.code_src == 0 else None
        return LaneChan(chan=chan, name=name, cfg=cfg, code=code, lfsr_st=lst, state=state,
                        new_words=new_words)

    def new_state(self, gen, code_state, car_phase, car_fw, next_sidx):
        # RESUME (power chapter) on about half the channels, from a bit of the start index so
        # that the random streams of the tests stay as they were: the lane copies it into the
        # close message and clears it in the closing write-back.
        st = lm.LaneState(code=code_state, next_sidx=next_sidx, car_phase=car_phase,
                          car_fw=car_fw & MASK32, gen=gen, init_pending=1, first=1,
                          resume=(next_sidx >> 3) & 1)
        st.chip_win = int(self.rng.integers(0, 1 << 32))  # ignored with INIT_PENDING
        return st

    # ---------------------------------------------------------------- grant-time model
    def grant(self, ps, cont, cycle):
        ch = ps.ch
        load = ch.state.copy()
        if load.ep_start:
            if ch.new_words is not None:
                fw, step = ch.new_words(ch)
                load.car_fw = fw & MASK32
                load.code.code_step = step
            load.ep_start = 0
        start = load.next_sidx
        if ps.kind == 1:
            words = [None]
            n_stream = 0
        else:
            n_stream = ps.words if ps.overrun_at < 0 else ps.overrun_at + 1
            words = [self.buffer_word(ch.cfg.band, start + 8 * k) for k in range(n_stream)]
            if ps.overrun_at >= 0:
                words[ps.overrun_at] = None
        res = lm.run_slot(load, ch.cfg, ch.code, words, start, ch.chan, self.hwd, ch.lfsr_st)
        ch.busy = True
        ch.slots += 1
        return GrantedSlot(ch=ch, start=start, words=ps.words, stream_words=n_stream,
                           kind=ps.kind, cont=cont, load=load, res=res, grant_cycle=cycle)

    # ---------------------------------------------------------------- cycle loop
    async def run_slots(self, plan, limit=None):
        """Run the planned slots; returns the list of per-slot-change idle cycles (cycles
        between the last word of a slot entering stage 1 and the first word of the next)."""
        d = self.dut
        rng = self.rng
        limit = limit or self.WATCHDOG_CYCLES
        pend = list(plan)
        offered = None  # (PlannedSlot, grant value, cont)
        granted = []  # in grant order, waiting for their context request
        ctx_beats = []  # (cycle, beat value) to send
        cmd_q = []  # slots waiting for their stream command
        streams = []  # accepted streams in order, dict(slot, k, start_cycle); [0] delivers
        close_q = []  # slots whose close message is due
        wb_q = []  # slots whose write-back beats are due
        done_q = []  # slots whose done_o is due
        word_cycles = []
        self.word_cycles = word_cycles
        self.slot_log = []
        slot_words = []  # lane words per slot, in order
        cycle = 0
        while True:
            await RisingEdge(d.clk_i)
            cycle += 1
            if cycle > limit:
                self.error(f"run_slots: not finished in {limit} cycles "
                           f"({len(pend)} slots not granted)")
                return []
            # ----- scheduler: offer the next grant
            if offered is None and pend and not pend[0].ch.busy:
                ps = pend.pop(0)
                ch = ps.ch
                cont = int(ch.slots > 0 and ps.kind == 0) if ps.cont is None else ps.cont
                g = pack(GRANT_LAYOUT, kind=ps.kind, words=ps.words, start=ch.state.next_sidx,
                         band=ch.cfg.band, gen=ch.state.gen, chan=ch.chan, cont=cont)
                offered = (ps, g, cont)
                d.grant_i.value = g
            d.grant_valid_i.value = int(offered is not None)
            # ----- channel unit: request ready, beats
            req_rdy = int(rng.random() < self.CTX_REQ_READY_PROB)
            d.ctx_req_ready_i.value = req_rdy
            beat = 0
            if ctx_beats and ctx_beats[0][0] <= cycle:
                if self.CTX_GAP_PROB == 0 or rng.random() >= self.CTX_GAP_PROB:
                    beat = ctx_beats.pop(0)[1]
            d.ctx_beat_i.value = beat
            wb_rdy = int(rng.random() < self.WB_READY_PROB)
            d.wb_ready_i.value = wb_rdy
            cl_rdy = int(rng.random() < self.CLOSE_READY_PROB)
            d.close_ready_i.value = cl_rdy
            # ----- sample buffer
            stream = streams[0] if streams else None
            cmd_rdy = int(not streams or (len(streams) == 1 and self.SB_CMD_EARLY > 0 and
                                          stream["slot"].stream_words - stream["k"] <=
                                          self.SB_CMD_EARLY))
            d.sb_cmd_ready_i.value = cmd_rdy
            sb_valid = 0
            if stream is not None and cycle >= stream["start_cycle"]:
                if rng.random() < self.SB_VALID_PROB:
                    sl = stream["slot"]
                    k = stream["k"]
                    ovr = int(k == sl.stream_words - 1 and sl.stream_words < sl.words)
                    wd = self.buffer_word(sl.ch.cfg.band, sl.start + 8 * k)
                    # An overrun word carries zero codes and ends the stream.
                    d.sb_data_i.value = pack(SB_DATA_LAYOUT,
                                             last=int(k == sl.stream_words - 1),
                                             overrun=ovr, smp=0 if ovr else self.word_value(wd))
                    sb_valid = 1
            d.sb_data_valid_i.value = sb_valid
            # ----- outputs of this cycle
            await ReadOnly()
            if offered is not None and int(d.grant_ready_o.value):
                gs = self.grant(offered[0], offered[2], cycle)
                granted.append(gs)
                if gs.kind == 0:
                    cmd_q.append(gs)
                wb_q.append(gs)
                done_q.append(gs)
                if gs.res.close_msg is not None:
                    close_q.append(gs)
                slot_words.append(gs.res.lane_words)
                self.slot_log.append(gs)
                offered = None
            if int(d.ctx_req_valid_o.value) and req_rdy:
                req = unpack(CTX_REQ_LAYOUT, int(d.ctx_req_o.value))
                if not granted:
                    self.error(f"cycle {cycle}: context request without a grant")
                else:
                    gs = granted.pop(0)
                    gs.ctx_cycle = cycle
                    if req["chan"] != gs.ch.chan or req["gen"] != gs.load.gen:
                        self.error(f"context request chan {req['chan']} gen {req['gen']}, "
                                   f"expected {gs.ch.chan} gen {gs.load.gen}")
                    self.queue_ctx(ctx_beats, gs, cycle)
            if int(d.sb_cmd_valid_o.value) and cmd_rdy:
                cmd = unpack(SB_CMD_LAYOUT, int(d.sb_cmd_o.value))
                if not cmd_q:
                    self.error(f"cycle {cycle}: stream command without a grant")
                else:
                    gs = cmd_q.pop(0)
                    exp = dict(band=gs.ch.cfg.band, start=gs.start, words=gs.words,
                               cont=gs.cont)
                    if cmd != exp:
                        self.error(f"stream command {cmd}, expected {exp}")
                    streams.append(dict(slot=gs, k=0, start_cycle=cycle + self.SB_DELAY))
            if sb_valid and int(d.sb_data_ready_o.value):
                stream["k"] += 1
                if stream["k"] == stream["slot"].stream_words:
                    streams.pop(0)
            if int(d.word_o.value):
                word_cycles.append(cycle)
            if int(d.close_valid_o.value) and cl_rdy:
                self.check_close(close_q, int(d.close_o.value), cycle)
            if int(d.wb_valid_o.value) and wb_rdy:
                self.take_wb(wb_q, int(d.wb_o.value), cycle)
            done = unpack(DONE_LAYOUT, int(d.done_o.value))
            if done["valid"]:
                self.check_done(done_q, done, cycle)
            if not pend and offered is None and not granted and not cmd_q and \
                    not streams and not done_q and not close_q and not wb_q:
                break
        return self.idle_between(word_cycles, slot_words)

    def queue_ctx(self, ctx_beats, gs, cycle):
        st_beats = lm.beats(lm.pack_state(gs.load), lm.STATE_BEATS)
        cf_beats = lm.beats(lm.pack_cfg(gs.ch.cfg), lm.LANE_CFG_BEATS)
        allb = [(i, b) for i, b in enumerate(st_beats)] + \
            [(8 + i, b) for i, b in enumerate(cf_beats)]
        t0 = max([cycle + self.CTX_LAT] + [c + 1 for c, _ in ctx_beats[-1:]])
        for k, (idx, data) in enumerate(allb):
            ctx_beats.append((t0 + k, pack(CTX_BEAT_LAYOUT, data=data, idx=idx,
                                           last=int(k == len(allb) - 1), valid=1)))

    def check_close(self, close_q, v, cycle):
        if not close_q:
            self.error(f"cycle {cycle}: epoch-close message not expected")
            return
        gs = close_q.pop(0)
        got = lm.unpack_close(v)
        exp = gs.res.close_msg
        diffs = lm.compare(exp, got, lm.CLOSE_FIELDS, self.F)
        for m in diffs[:8]:
            self.error(f"{gs.ch.name} close of epoch {exp['epoch_cnt']}: {m}")
        self.closes += 1
        self.boundary_pos.add(gs.res.boundary_pos)
        if exp["sat"]:
            self.sat_seen += 1

    def take_wb(self, wb_q, v, cycle):
        if not wb_q:
            self.error(f"cycle {cycle}: write-back beat not expected")
            return
        gs = wb_q[0]
        b = unpack(WB_LAYOUT, v)
        k = len(gs.wb_beats)
        tag = f"{gs.ch.name} write-back beat {k}"
        res = gs.res
        exp_hdr = dict(chan=gs.ch.chan, gen=gs.load.gen, idx=k, last=int(k == 6),
                       closed=int(res.closed or res.overrun), overrun=res.overrun)
        for name, e in exp_hdr.items():
            if b[name] != e:
                self.error(f"{tag}: {name} = {b[name]} expected {e}")
        gs.wb_beats.append(b["data"])
        if len(gs.wb_beats) < lm.STATE_BEATS:
            return
        wb_q.pop(0)
        got = lm.unpack_state(lm.from_beats(gs.wb_beats))
        exp = lm.state_dict(res.wb)
        exp["acc"] = res.wb.acc
        fields = list(lm.WB_FIELDS)
        if gs.ch.cfg.code.code_src == 0:
            fields += lm.WB_LFSR_FIELDS
        for m in lm.compare(exp, got, fields, self.F)[:8]:
            self.error(f"{gs.ch.name} write-back: {m}")
        # The channel unit stores the state of the specification (the model's).
        gs.ch.state = res.wb.copy()

    def check_done(self, done_q, done, cycle):
        if not done_q:
            self.error(f"cycle {cycle}: done_o not expected")
            return
        gs = done_q.pop(0)
        res = gs.res
        # An overrun closes the open epoch (with OVERRUN): closed and overrun both set.
        exp = dict(valid=1, chan=gs.ch.chan, gen=gs.load.gen, next_sidx=res.next_sidx,
                   closed=int(res.closed or res.overrun), overrun=res.overrun)
        if done != exp:
            self.error(f"{gs.ch.name} done_o {done}, expected {exp}")
        if gs.wb_beats and len(gs.wb_beats) < lm.STATE_BEATS:
            self.error(f"{gs.ch.name}: done_o before the last write-back beat")
        gs.ch.busy = False
        gs.done_cycle = cycle
        if res.closed:
            gs.ch.epochs += 1
        self.slots_done += 1

    async def measure(self, what, chans, rounds, lo, hi):
        idle = await self.run_slots(plan_round_robin(chans, rounds, self.rng, lo, hi))
        added = [x - self.SB_DELAY for x in idle]
        msg = (f"LANE_B2B cfg={self.cfg_name} {what}: {len(idle)} slot changes, idle cycles "
               f"at stage 1 {idle}, sample-buffer latency {self.SB_DELAY}, added by the "
               f"lane {sum(added)} (max {max(added, default=0)})")
        self.logger.info(msg)
        print(msg)
        if any(x != 0 for x in added):
            self.error(f"{what}: the lane added idle cycles between slots: {added}")
            self.log_slots(self.slot_log, self.word_cycles)
        return idle

    def log_slots(self, log, wcyc):
        pos = 0
        for gs in log:
            n = gs.res.lane_words
            self.logger.info(f"{gs.ch.name}: {gs.words} words, grant {gs.grant_cycle}, "
                             f"context request {gs.ctx_cycle}, words {wcyc[pos]} .. "
                             f"{wcyc[pos + n - 1]}, done {gs.done_cycle}")
            pos += n

    @staticmethod
    def idle_between(word_cycles, slot_words):
        """Idle cycles at each slot change: first word cycle of slot k + 1 minus last word
        cycle of slot k minus one."""
        out = []
        pos = 0
        bounds = []
        for n in slot_words:
            if n == 0 or pos + n > len(word_cycles):
                break
            bounds.append((word_cycles[pos], word_cycles[pos + n - 1]))
            pos += n
        for (_, last), (first, _) in zip(bounds, bounds[1:]):
            out.append(first - last - 1)
        return out


def rand_code_state(rng, code_len, epoch_chips, step, near_end=None):
    """Random code phase; the epoch position random, or near_end chips before the boundary."""
    ep = int(rng.integers(0, epoch_chips)) if near_end is None else epoch_chips - near_end
    return cg.CodeState(cp_frac=int(rng.integers(0, 1 << 32)),
                        cp_idx=int(rng.integers(0, code_len)), ep_chip=ep, code_step=step)


def plan_round_robin(chans, slots_each, rng, min_words, max_words):
    plan = []
    for _ in range(slots_each):
        for ch in chans:
            plan.append(PlannedSlot(ch=ch, words=int(rng.integers(min_words, max_words + 1))))
    return plan
