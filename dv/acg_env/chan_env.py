"""Channel-unit environment (dv/tb/acg_chan_tb.sv: acg_chan alone).

ChanTestBase drives every port of the unit from one cycle loop, so that the cycle of each
register answer, context beat, write-back acceptance and handover is known exactly:
- register port: one access at a time from a queue (reg_op), answer cycle recorded;
- lanes: context load requests (chan, gen) and the 12 beats, checked against the model's
  load (state RAM image with the epoch-start apply, active lane configuration); write-backs
  of 7 beats in order, random or full ready; the cycle in which beat 0 of a closing
  write-back is accepted is the boundary capture (model.boundary_capture), applied before
  the register answers of the same cycle (UPD_PENDING as registered at the start of it);
- loop engine: NCO write-backs (valid only) and configuration reads (valid/ready, one at a
  time from a queue; the 4 beats checked against the model's active bank as it stands at
  the request's acceptance, so a test keeps commits of the channel out of a read's window);
- scheduler: sched_idle_i (all ones unless a test holds a channel busy) and the channel
  events, recorded;
- job queue: handover requests and results.
Cycle numbers count rising edges from the start of the loop; a handshake of cycle t is seen
in its read-only phase and completes at the edge that ends t.
"""

from dataclasses import dataclass, field

from cocotb.triggers import Event, ReadOnly, RisingEdge

from acg_env.env_base import PERIOD_CORE_PS, AcgTestBase
from acg_env.lane_env import pack, unpack
from acg_model import cfg as acg_cfg
from acg_model import chan as cm
from acg_model import lane as lm

CTX_REQ_LAYOUT = [("gen", 4), ("chan", 7)]
BEAT_LAYOUT = [("data", 128), ("idx", 4), ("last", 1), ("valid", 1)]
WB_LAYOUT = [("data", 128), ("overrun", 1), ("closed", 1), ("last", 1), ("idx", 3),
             ("gen", 4), ("chan", 7)]
NCOWB_LAYOUT = [("no_update", 1), ("sec_reset", 1), ("phase_flip", 1), ("code_step", 32),
                ("car_fw", 32), ("gen", 4), ("chan", 7), ("valid", 1)]
EV_LAYOUT = [("epoch_samples", 24), ("start", 48), ("band", 2), ("gen", 4), ("chan", 7),
             ("kind", 2), ("valid", 1)]
HO_LAYOUT = [("l2_short", 14), ("l2_init", 14), ("l2_out", 14), ("l2_fb", 14),
             ("l1_short", 14), ("l1_init", 14), ("l1_out", 14), ("l1_fb", 14),
             ("code_len", 14), ("mem_slot", 6), ("boc_en", 1), ("code_src", 1),
             ("code_step", 32), ("car_fw", 32), ("cp_frac", 32), ("start", 48), ("band", 2),
             ("tpl", 2), ("job_id", 8)]
HORSP_LAYOUT = [("job_id", 8), ("gen", 4), ("chan", 7), ("ok", 1), ("valid", 1)]
CREQ_W, BEAT_W, WB_W = 11, 134, 145
ENG_IDX = [8, 9, 13, 14]  # engine configuration read beats: active words 0, 1, 5, 6
# State fields defined after START or a handover (the others are the code generator's and
# the RAM holds whatever was there before).
START_FIELDS = ["next_sidx", "car_phase", "car_fw", "gen", "ep_start", "init_pending", "first",
                "cp_frac", "code_step", "cp_idx", "sec_idx", "ep_chip", "epoch_cnt", "acc_sat",
                "acc"]


@dataclass
class RegOp:
    addr: int
    write: bool
    data: int = 0
    start: int = -1
    answer: int = -1
    rdata: int = 0
    err: int = 0
    done: Event = field(default_factory=Event)
    on_answer: object = None  # callback(op) in the answer cycle (model update)
    not_before: int = 0  # first cycle in which the request may start


@dataclass
class Load:
    chan: int
    gen: int
    req_cycle: int
    acc_cycle: int = -1
    exp_state: int = 0
    exp_cfg: int = 0
    fields: list = None
    beats: list = field(default_factory=list)
    first_cycle: int = -1
    last_cycle: int = -1
    applied: bool = False
    at: int = 0  # first cycle in which the request is driven


@dataclass
class EngRead:
    chan: int
    at: int = 0  # first cycle in which the request is driven
    acc_cycle: int = -1
    exp: list = None
    beats: list = field(default_factory=list)
    last_cycle: int = -1
    done: Event = field(default_factory=Event)


@dataclass
class WriteBack:
    chan: int
    gen: int
    state: int
    closed: int = 0
    overrun: int = 0
    k: int = 0
    at: int = 0  # earliest cycle of beat 0
    cycles: list = field(default_factory=list)
    done: Event = field(default_factory=Event)


class ChanTestBase(AcgTestBase):
    CLOCKS = {"clk_i": PERIOD_CORE_PS}
    RESETS = {"rst_ni": "clk_i"}
    WATCHDOG_CYCLES = 200000
    WB_READY = 1.0  # unused: the unit drives wb_ready

    def build_env(self):
        self.cfg_name, self.hw = acg_cfg.current()
        self.nch = self.hw["num_chan"]
        self.nl = self.hw["num_lanes"]
        self.model = cm.ChanModel(self.hw)
        self.cycle = 0
        self.reg_q = []
        self.reg_cur = None
        self.reg_waits = []
        self.ld_q = [[] for _ in range(self.nl)]  # Load requests to drive
        self.ld_open = [[] for _ in range(self.nl)]  # accepted, beats pending
        self.loads_done = []
        self.wb_q = [[] for _ in range(self.nl)]
        self.nco_q = []
        self.er_q = []  # engine configuration reads to drive
        self.er_open = []  # accepted, beats pending
        self.er_done = []
        self.ho_q = []
        self.ho_rsp = []
        self.ho_acc = []  # (cycle, req)
        self.events = []  # (cycle, dict)
        self.idle_mask = (1 << self.nch) - 1
        self.captures = []  # (cycle, chan, apply)
        self.cover = {}
        self.loop_task = None

    async def init_inputs(self):
        d = self.dut
        for s in ("ctx_req_valid_i", "ctx_req_i", "wb_valid_i", "wb_i", "cfg_rd_valid_i",
                  "cfg_rd_i", "nco_wb_i", "ho_valid_i", "ho_i", "reg_valid", "reg_write",
                  "reg_addr", "reg_wdata", "reg_wstrb"):
            getattr(d, s).value = 0
        # Propagate requests (power control) are driven only by the propagation test.
        for s in ("prop_valid_i", "prop_chan_i", "prop_epochs_i"):
            getattr(d, s).value = 0
        d.sched_idle_i.value = (1 << self.nch) - 1

    def hit(self, name):
        self.cover[name] = self.cover.get(name, 0) + 1

    # ---------------------------------------------------------------- register access
    async def reg(self, addr, write=False, data=0, on_answer=None, limit=4000):
        op = RegOp(addr=addr, write=write, data=data & 0xFFFF_FFFF, on_answer=on_answer)
        self.reg_q.append(op)
        await op.done.wait()
        if op.answer - op.start > limit:
            self.error(f"register 0x{addr:05x}: answered after {op.answer - op.start} cycles")
        return op

    def win(self, c, off):
        return cm.WIN_BASE + 0x100 * c + off

    async def wwin(self, c, off, val, expect_err=None):
        op = await self.reg(self.win(c, off), True, val)
        if expect_err is not None and op.err != expect_err:
            self.error(f"write chan {c} 0x{off:03x}: err {op.err}, expected {expect_err}")
        return op

    async def rwin(self, c, off, expect=None, mask=0xFFFF_FFFF, what=""):
        op = await self.reg(self.win(c, off))
        if expect is not None and (op.rdata & mask) != (expect & mask):
            self.error(f"read chan {c} 0x{off:03x} {what}: 0x{op.rdata:08x}, expected "
                       f"0x{expect & mask:08x} (mask 0x{mask:08x})")
        return op

    async def cmd(self, c, bit):
        """CMD write; the model takes the command in the answer cycle."""
        res = {}

        def ans(op):
            res["exp"] = self.model.cmd(c, bit)
        op = await self.reg(self.win(c, cm.R_CMD), True, bit, on_answer=ans)
        if op.err != res["exp"]:
            self.error(f"CMD 0x{bit:x} chan {c}: err {op.err}, expected {res['exp']}")
        return op

    async def check_status(self, c, what=""):
        await self.rwin(c, cm.R_STATUS, self.model.status(c), what=f"STATUS {what}")

    async def shadow_write(self, c, off, val):
        res = {}

        def ans(op):
            res["exp"] = self.model.shadow_write(c, off, val)
        op = await self.reg(self.win(c, off), True, val, on_answer=ans)
        if op.err != res["exp"]:
            self.error(f"shadow write chan {c} 0x{off:03x}: err {op.err}, expected {res['exp']}")
        return op

    # ---------------------------------------------------------------- handover
    def ho_req(self, job, tpl=None):
        """A handover request from template tpl (random when None) with random start values
        and code fields."""
        rng = self.rng
        if tpl is None:
            tpl = int(rng.integers(0, self.model.tpl))
        return dict(job_id=job, tpl=tpl, band=0,
                    start=int(rng.integers(0, 1 << 40)), cp_frac=int(rng.integers(0, 1 << 32)),
                    car_fw=int(rng.integers(0, 1 << 32)),
                    code_step=int(rng.integers(1, 1 << 32)), code_src=0, boc_en=1,
                    mem_slot=int(rng.integers(0, self.hw["code_slots"])), code_len=1023,
                    l1_fb=0x204, l1_out=0x200, l1_init=0x3FF, l1_short=0, l2_fb=0x3A6,
                    l2_out=0x22, l2_init=0x3FF, l2_short=0)

    async def handover(self, req, at=0):
        """Offer a handover request; returns (acceptance cycle, model result, response)."""
        req = dict(req, at=at)
        n_acc, n_rsp = len(self.ho_acc), len(self.ho_rsp)
        self.ho_q.append(req)
        await self.wait_until(lambda: len(self.ho_acc) > n_acc, what="handover acceptance")
        await self.wait_until(lambda: len(self.ho_rsp) > n_rsp, limit=200,
                              what="handover result")
        t, _, res = self.ho_acc[n_acc]
        rsp = self.ho_rsp[n_rsp][1] if len(self.ho_rsp) > n_rsp else None
        ok, c, gen = res
        if rsp is not None:
            exp = dict(valid=1, ok=ok, chan=c if ok else rsp["chan"],
                       gen=gen if ok else rsp["gen"], job_id=req["job_id"])
            if rsp != exp:
                self.error(f"handover result {rsp}, expected {exp}")
        return t, res, rsp

    # ---------------------------------------------------------------- channel set-up
    def valid_cfg(self, band=0, eps=4092):
        """Register values of a valid configuration (offset -> value)."""
        rng = self.rng
        nf = self.hw["num_fingers"]
        regs = {0x040: band | (int(rng.integers(0, 5)) << 5) | (int(rng.integers(0, 8)) << 14),
                0x044: 1023, 0x048: 1023, 0x04C: eps,
                0x050: int(rng.integers(0, 1 << 14)) | (int(rng.integers(0, 1 << 14)) << 16),
                0x054: 0x3FF | (int(rng.integers(0, 1 << 14)) << 16),
                0x058: int(rng.integers(0, 1 << 14)) | (int(rng.integers(0, 1 << 14)) << 16),
                0x05C: 0x3FF | (int(rng.integers(0, 1 << 14)) << 16)}
        for k in range(4):
            regs[0x060 + 4 * k] = int(rng.integers(0, 1 << 32))
        for f in range(nf):
            regs[0x070 + 4 * f] = lm.pack_finger([(8 + f % 3 - 1, 1)])
        fsel = (0 << 18) | (1 << 21) | (2 << 24)
        regs[0x090] = 0x70 | int(rng.integers(0, 16)) | fsel
        regs[0x094] = int(rng.integers(1, 1 << 32))
        regs[0x098] = int(rng.integers(0, 1 << 24))
        for off in (0x09C, 0x0A0, 0x0A4, 0x0A8):
            regs[off] = int(rng.integers(0, 1 << 32))
        regs[0x0AC] = int(rng.integers(1, 1 << 32))
        return regs

    async def write_cfg(self, c, regs):
        for off, v in regs.items():
            await self.shadow_write(c, off, v)

    def rand_state(self, gen, ep_start=0):
        """A full write-back state image (reserved bits 0)."""
        rng = self.rng
        vals = {}
        for name, w in lm.STATE_LAYOUT:
            if name.startswith("rsvd"):
                continue
            vals[name] = int(rng.integers(0, 1 << min(w, 62))) if w <= 62 else int.from_bytes(
                rng.bytes((w + 7) // 8), "little") & ((1 << w) - 1)
        vals["gen"] = gen
        vals["ep_start"] = ep_start
        return lm._pack(lm.STATE_LAYOUT, vals)

    async def start_channel(self, c, regs, sidx=0):
        """CLAIM (if FREE), shadow configuration, state registers, START; waits for the
        start event and checks it."""
        if self.model.ch[c].st == cm.FREE:
            await self.cmd(c, cm.CMD_CLAIM)
        await self.write_cfg(c, regs)
        rng = self.rng
        st_regs = {cm.R_NEXT_SIDX_LO: sidx & 0xFFFF_FFFF, cm.R_NEXT_SIDX_HI: sidx >> 32,
                   cm.R_CP_FRAC: int(rng.integers(0, 1 << 32)),
                   cm.R_CP_POS: int(rng.integers(0, 1000)) | (int(rng.integers(0, 4)) << 14),
                   cm.R_EP_CHIP: int(rng.integers(0, 1000)),
                   cm.R_CAR_PHASE: int(rng.integers(0, 1 << 32)),
                   cm.R_CAR_FW: int(rng.integers(0, 1 << 32)),
                   cm.R_CODE_STEP: int(rng.integers(1, 1 << 32))}
        for off, v in st_regs.items():
            await self.state_reg_write(c, off, v)
        n_ev = len(self.events)
        op = await self.cmd(c, cm.CMD_START)
        t0 = op.answer
        await self.wait_cycles(40)
        evs = [e for cy, e in self.events[n_ev:] if e["chan"] == c]
        ch = self.model.ch[c]
        if not evs:
            self.error(f"chan {c}: no start event within 40 cycles of START")
            return
        cy = [cy for cy, e in self.events[n_ev:] if e["chan"] == c][0]
        if cy - t0 > 26:
            self.error(f"chan {c}: start event {cy - t0} cycles after START (INIT at most 24)")
        e = evs[0]
        exp = dict(valid=1, kind=0, chan=c, gen=ch.gen, band=cm.lane_cfg(ch.active, "band"),
                   start=sidx, epoch_samples=cm.lane_cfg(ch.active, "epoch_samples"))
        if e != exp:
            self.error(f"chan {c}: start event {e}, expected {exp}")

    async def state_reg_write(self, c, off, v):
        res = {}

        def ans(op):
            ch = self.model.ch[c]
            if ch.st not in (cm.IDLE, cm.OVERRUN):
                res["exp"] = 1
                return
            res["exp"] = 0
            st = ch.state
            if off == cm.R_NEXT_SIDX_LO:
                st = cm.put(st, 0, 32, v)
            elif off == cm.R_NEXT_SIDX_HI:
                st = cm.put(st, 32, 16, v)
            elif off == cm.R_CP_FRAC:
                st = cm.st_put(st, "cp_frac", v)
            elif off == cm.R_CP_POS:
                st = cm.st_put(st, "cp_idx", v & 0x3FFF)
                st = cm.st_put(st, "sec_idx", (v >> 14) & 0x7F)
            elif off == cm.R_EP_CHIP:
                st = cm.st_put(st, "ep_chip", v & 0x3FFFF)
            elif off == cm.R_CAR_PHASE:
                st = cm.st_put(st, "car_phase", v)
            elif off == cm.R_CAR_FW:
                st = cm.st_put(st, "car_fw", v)
            elif off == cm.R_CODE_STEP:
                st = cm.st_put(st, "code_step", v)
            ch.state = st
        op = await self.reg(self.win(c, off), True, v, on_answer=ans)
        if op.err != res["exp"]:
            self.error(f"state register 0x{off:03x} chan {c}: err {op.err}, expected "
                       f"{res['exp']}")

    # ---------------------------------------------------------------- lane traffic helpers
    def load(self, lane, c, fields=None, at=0):
        ld = Load(chan=c, gen=self.model.ch[c].gen, req_cycle=max(self.cycle, at),
                  fields=fields, at=at)
        self.ld_q[lane].append(ld)
        return ld

    def engine_read(self, c, at=0):
        er = EngRead(chan=c, at=at)
        self.er_q.append(er)
        return er

    def check_engine_read(self, er):
        idxs = [i for i, _ in er.beats]
        if idxs != ENG_IDX:
            self.error(f"engine read chan {er.chan}: beat indices {idxs}, expected {ENG_IDX}")
            return
        for (i, got), exp in zip(er.beats, er.exp):
            if got != exp:
                self.error(f"engine read chan {er.chan} beat {i}: 0x{got:032x}, expected "
                           f"0x{exp:032x}")

    def write_back(self, lane, c, state, closed=0, overrun=0, at=0, gen=None):
        g = self.model.ch[c].gen if gen is None else gen
        wb = WriteBack(chan=c, gen=g, state=state, closed=closed, overrun=overrun, at=at)
        self.wb_q[lane].append(wb)
        return wb

    def nco(self, c, car_fw, code_step, flip=0, sec_reset=0, no_update=0, gen=None):
        g = self.model.ch[c].gen if gen is None else gen
        self.nco_q.append(dict(chan=c, gen=g, car_fw=car_fw, code_step=code_step,
                               phase_flip=flip, sec_reset=sec_reset, no_update=no_update))

    async def wait_cycles(self, n):
        t = self.cycle + n
        while self.cycle < t:
            await RisingEdge(self.dut.clk_i)

    async def wait_until(self, cond, limit=20000, what="condition"):
        t = self.cycle + limit
        while not cond():
            if self.cycle > t:
                self.error(f"timeout waiting for {what}")
                return False
            await RisingEdge(self.dut.clk_i)
        return True

    def check_load(self, ld):
        exp_beats = lm.beats(ld.exp_state, 7)
        cfgb = lm.beats(ld.exp_cfg, 5)
        idxs = [i for i, _ in ld.beats]
        if idxs != list(range(7)) + list(range(8, 13)):
            self.error(f"load chan {ld.chan}: beat indices {idxs}")
            return
        got_state = lm.from_beats([d for _, d in ld.beats[:7]])
        got_cfg = lm.from_beats([d for _, d in ld.beats[7:]])
        if ld.fields is None:
            if got_state != ld.exp_state:
                e = lm._unpack(lm.STATE_LAYOUT, ld.exp_state)
                g = lm._unpack(lm.STATE_LAYOUT, got_state)
                diff = [f"{k}: exp 0x{e[k]:x} got 0x{g[k]:x}" for k in e if e[k] != g[k]]
                self.error(f"load chan {ld.chan} state: {diff[:6]}")
        else:
            e = lm._unpack(lm.STATE_LAYOUT, ld.exp_state)
            g = lm._unpack(lm.STATE_LAYOUT, got_state)
            diff = [f"{k}: exp 0x{e[k]:x} got 0x{g[k]:x}" for k in ld.fields if e[k] != g[k]]
            if diff:
                self.error(f"load chan {ld.chan} state: {diff[:6]}")
        if got_cfg != lm.from_beats(cfgb):
            e = lm._unpack(lm.CFG_LAYOUT, lm.from_beats(cfgb))
            g = lm._unpack(lm.CFG_LAYOUT, got_cfg)
            diff = [f"{k}: exp 0x{e[k]:x} got 0x{g[k]:x}" for k in e if e[k] != g[k]]
            self.error(f"load chan {ld.chan} configuration: {diff[:6]}")
        del exp_beats

    # ---------------------------------------------------------------- cycle loop
    def start_loop(self):
        import cocotb
        self.loop_task = cocotb.start_soon(self._loop())

    async def _loop(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk_i)
            self.cycle += 1
            t = self.cycle
            # ----- register port
            if self.reg_cur is None and self.reg_q and self.reg_q[0].not_before <= t:
                self.reg_cur = self.reg_q.pop(0)
                self.reg_cur.start = t
            op = self.reg_cur
            d.reg_valid.value = int(op is not None)
            if op is not None:
                d.reg_write.value = int(op.write)
                d.reg_addr.value = op.addr
                d.reg_wdata.value = op.data
                d.reg_wstrb.value = 0xF
            # ----- lanes: load requests and write-back beats
            creq_v = 0
            creq = 0
            wbv = 0
            wb = 0
            for l in range(self.nl):
                if self.ld_q[l] and self.ld_q[l][0].at <= t:
                    ld = self.ld_q[l][0]
                    creq_v |= 1 << l
                    creq |= pack(CTX_REQ_LAYOUT, chan=ld.chan, gen=ld.gen) << (CREQ_W * l)
                if self.wb_q[l] and self.wb_q[l][0].at <= t:
                    w = self.wb_q[l][0]
                    beat = lm.beats(w.state, 7)[w.k]
                    wbv |= 1 << l
                    wb |= pack(WB_LAYOUT, data=beat, overrun=w.overrun, closed=w.closed,
                               last=int(w.k == 6), idx=w.k, gen=w.gen, chan=w.chan) << (
                        WB_W * l)
            d.ctx_req_valid_i.value = creq_v
            d.ctx_req_i.value = creq
            d.wb_valid_i.value = wbv
            d.wb_i.value = wb
            # ----- engine write-back, scheduler idle, handover
            nco = self.nco_q.pop(0) if self.nco_q else None
            d.nco_wb_i.value = pack(NCOWB_LAYOUT, valid=1, **nco) if nco else 0
            d.sched_idle_i.value = self.idle_mask
            er = self.er_q[0] if self.er_q and self.er_q[0].at <= t else None
            d.cfg_rd_valid_i.value = int(er is not None)
            d.cfg_rd_i.value = er.chan if er is not None else 0
            ho = self.ho_q[0] if self.ho_q else None
            d.ho_valid_i.value = int(ho is not None and ho.get("at", 0) <= t)
            if ho is not None:
                d.ho_i.value = pack(HO_LAYOUT, **{k: v for k, v in ho.items() if k != "at"})
            await ReadOnly()
            # ----- outputs of cycle t; model order: write-back acceptance (boundary
            # capture with UPD_PENDING as registered at the start of t), loads, then the
            # register answer and the handover of t
            wrdy = int(d.wb_ready_o.value)
            for l in range(self.nl):
                if (wbv >> l) & 1 and (wrdy >> l) & 1:
                    w = self.wb_q[l][0]
                    w.cycles.append(t)
                    if w.k == 0 and w.closed:
                        self.model.boundary_capture(w.chan) if (
                            w.gen == self.model.ch[w.chan].gen) else None
                        self.captures.append((t, w.chan, self.model.ch[w.chan].apply))
                    w.k += 1
                    if w.k == 7:
                        self.model.write_back(w.chan, w.gen, w.state)
                        self.wb_q[l].pop(0)
                        w.done.set()
            crdy = int(d.ctx_req_ready_o.value)
            beats = int(d.ctx_beat_o.value)
            for l in range(self.nl):
                b = unpack(BEAT_LAYOUT, (beats >> (BEAT_W * l)) & ((1 << BEAT_W) - 1))
                if b["valid"]:
                    if not self.ld_open[l]:
                        self.error(f"cycle {t}: lane {l} context beat without a load")
                    else:
                        ld = self.ld_open[l][0]
                        if not ld.beats:
                            ld.first_cycle = t
                        ld.beats.append((b["idx"], b["data"]))
                        if b["last"]:
                            ld.last_cycle = t
                            self.ld_open[l].pop(0)
                            self.check_load(ld)
                            self.loads_done.append(ld)
                if (creq_v >> l) & 1 and (crdy >> l) & 1:
                    ld = self.ld_q[l].pop(0)
                    ld.acc_cycle = t
                    st, cfg, applied, _ = self.model.load(ld.chan)
                    ld.exp_state, ld.exp_cfg, ld.applied = st, cfg, applied
                    if applied:
                        self.hit("cp_commit_applied")
                    self.ld_open[l].append(ld)
            eb = unpack(BEAT_LAYOUT, int(d.cfg_rd_beat_o.value))
            if eb["valid"]:
                if not self.er_open:
                    self.error(f"cycle {t}: engine configuration beat without a request")
                else:
                    e0 = self.er_open[0]
                    e0.beats.append((eb["idx"], eb["data"]))
                    if eb["last"]:
                        e0.last_cycle = t
                        self.er_open.pop(0)
                        self.check_engine_read(e0)
                        self.er_done.append(e0)
                        e0.done.set()
            if er is not None and int(d.cfg_rd_ready_o.value):
                self.er_q.pop(0)
                er.acc_cycle = t
                er.exp = self.model.engine_read(er.chan)
                self.er_open.append(er)
            if nco:
                self.model.nco_wb(nco["chan"], nco["gen"], nco["car_fw"], nco["code_step"],
                                  nco["phase_flip"], nco["sec_reset"], nco["no_update"])
            if op is not None and int(d.reg_ready.value):
                op.answer = t
                op.rdata = int(d.reg_rdata.value)
                op.err = int(d.reg_err.value)
                self.reg_waits.append(t - op.start + 1)
                if op.on_answer:
                    op.on_answer(op)
                self.reg_cur = None
                op.done.set()
            if ho is not None and int(d.ho_valid_i.value) and int(d.ho_ready_o.value):
                self.ho_q.pop(0)
                self.ho_acc.append((t, ho, self.model.handover(ho)))
            r = unpack(HORSP_LAYOUT, int(d.ho_rsp_o.value))
            if r["valid"]:
                self.ho_rsp.append((t, r))
            e = unpack(EV_LAYOUT, int(d.chan_ev_o.value))
            if e["valid"]:
                self.events.append((t, e))
            # the register request of the next cycle is driven after the edge
