"""Lock-unit environment (dv/tb/acg_lock_tb.sv: acg_lock with flat ports).

LockTestBase plays the loop engine and the channel unit one core cycle at a time:
- requests come from per-channel streams (a stream makes its channel's next request from the
  model's response to the previous one, as a closed loop would); the cycle loop sends one
  request at most every GAP cycles (8: the engine's initiation interval), taking the stream
  that has waited longest among those ready, and never two requests of one channel closer than
  SAME_CHAN_MIN cycles (the lock chapter's same-channel spacing of more than 150 cycles);
- every request is processed by the model (acg_model.lock) when it is sent; the response must
  come exactly LOCK_LAT cycles later, once, with every field equal to the model's;
- pess_lock_o of a channel must equal the model's pessimistic lock from 8 cycles after its
  response until its next request;
- lock_evt_o: one one-cycle pulse per request that sets its channel's CHG_MASK bit (the model
  decides), within LOCK_LAT + 8 cycles of the request, in request order, pulses at least 8
  cycles apart;
- run_i is driven by the test (run_set); a channel that leaves RUN releases its search
  context in the model at once;
- registers: per-channel words are compared with the model when the channel had no request
  and no stop in the LOCK_LAT + 8 cycles before the read or during it; global words (CHG_MASK,
  BS_BUSY) when no request and no stop at all was in that window. Reads must answer within 12
  cycles.
Mismatches are collected (self.errors) and fail the test; each test leaves lock_errors_<test>.txt
in the run folder.

Cycle loop: inputs of a cycle are driven just after the rising edge that starts it, outputs are
read in its read-only phase.
"""

from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from acg_env.env_base import PERIOD_CORE_PS, AcgTestBase, RegPortMaster
from acg_model import cfg as acg_cfg
from acg_model import lock as lm

LOCK_LAT = lm.LOCK_LAT
GAP = 8
SAME_CHAN_MIN = 152
PESS_GRACE = 8
EVT_WINDOW = LOCK_LAT + 8
REG_SETTLE = LOCK_LAT + 8
REG_MAX_WAIT = 12


class Stream:
    """The request sequence of one channel. make(k, prev) returns the k-th request (a dict of
    lm.REQ_FIELDS, see lm.make_req) from the model response to request k - 1 (None for k = 0),
    or None when the stream ends. 'spacing': least cycles between two requests of the stream;
    'start': first cycle at which the stream may send. on_rsp(k, req, rsp, cycle), if given,
    is called with the model's response when the request is sent."""

    def __init__(self, ch, make, n, spacing=SAME_CHAN_MIN, start=0, on_rsp=None):
        self.ch = ch
        self.make = make
        self.n = n
        self.spacing = max(spacing, SAME_CHAN_MIN)
        self.next_at = start
        self.k = 0
        self.prev = None
        self.on_rsp = on_rsp
        self.done = n == 0
        self.log = []  # (cycle, req, rsp)


class LockTestBase(AcgTestBase):
    CLOCKS = {"clk_i": PERIOD_CORE_PS}
    RESETS = {"rst_ni": "clk_i"}
    WATCHDOG_CYCLES = 400000

    def build_env(self):
        self.cfg_name, self.hw = acg_cfg.current()
        self.NCH = self.hw["num_chan"]
        self.BS_CTX = lm.bs_ctx_of(self.NCH)
        lm.self_check()
        self.model = lm.LockModel(self.NCH)
        self.reg = RegPortMaster(self.dut, "reg", self.dut.clk_i)
        self.run_bits = (1 << self.NCH) - 1
        self.streams = []
        self.cycle = 0
        self.last_req = -(1 << 30)
        self.last_req_ch = {}
        self.req_cycles = []
        self.expect = []  # (due cycle, chan, gen, rsp)
        self.evt_exp = []  # cycles of requests that set a CHG_MASK bit
        self.evt_got = []
        self.pess_exp = deque()  # (check cycle, chan, value), in cycle order
        self.cover = {}
        self.gap = GAP
        self.stop_loop = False
        self.loop_task = None
        self.rsp_count = 0
        self.in_reset = False
        self.reg_skipped = 0
        self.old_events = []  # model events before a reset
        self.ev_log = []  # (cycle, chan, event) of the model events, for messages
        self.last_stop_ch = {}  # chan -> cycle of its last run_i fall
        self.last_stop = -(1 << 30)
        self.reset_cycle = 0

    def cov(self, name, n=1):
        self.cover[name] = self.cover.get(name, 0) + n

    def check_phase(self):
        with open(f"lock_errors_{type(self).__name__}.txt", "w") as fh:
            fh.write("\n".join(self.errors) + "\n")
        super().check_phase()

    async def init_inputs(self):
        d = self.dut
        self.handles()
        for h in self.h_req.values():
            h.value = 0
        self.drive_req(None)
        d.run_i.value = self.run_bits
        self.reg.idle()

    # ------------------------------------------------------------------ drive
    def handles(self):
        """Signal handles, looked up once (a lookup per cycle costs more than the cycle)."""
        d = self.dut
        self.h_req = {k: getattr(d, f"lreq_{k}_i") for k in lm.REQ_FIELDS}
        self.h_req_valid = d.lreq_valid_i
        self.h_rsp = {k: getattr(d, f"lrsp_{k}_o") for k in lm.RSP_FIELDS}
        self.h_rsp_valid = d.lrsp_valid_o
        self.h_rsp_chan = d.lrsp_chan_o
        self.h_rsp_gen = d.lrsp_gen_o
        self.h_evt = d.lock_evt_o
        self.h_pess = d.pess_lock_o
        self.req_driven = True

    def drive_req(self, req):
        """Drive one request for this cycle, or none (valid low; the fields keep their last
        values, which the unit must ignore)."""
        if req is None:
            if self.req_driven:
                self.h_req_valid.value = 0
                self.req_driven = False
            return
        self.h_req_valid.value = 1
        for k, h in self.h_req.items():
            h.value = int(req[k]) & ((1 << lm.REQ_WIDTH[k]) - 1)
        self.req_driven = True

    def run_set(self, ch, val):
        """Drive run_i[ch]; a channel leaving RUN releases its search context (model)."""
        old = (self.run_bits >> ch) & 1
        if val:
            self.run_bits |= 1 << ch
            self.model.start(ch)
        else:
            self.run_bits &= ~(1 << ch)
            if old:
                self.last_stop_ch[ch] = self.cycle
                self.last_stop = self.cycle
                n_ev = len(self.model.events)
                self.model.stop(ch)
                self.ev_log += [(self.cycle, c, n) for c, n in self.model.events[n_ev:]]
        self.dut.run_i.value = self.run_bits

    async def stop_channel(self, ch, gap=16):
        """Take a channel out of RUN with no request of any channel in the 'gap' cycles before
        (a request allocates a search context some cycles after it is sent, so a request just
        before a stop could see the context either held or released). The caller makes sure
        that the channel itself has no request in flight."""
        for s in self.streams:
            s.next_at = max(s.next_at, self.cycle + gap + 2)
        while self.cycle - self.last_req < gap:
            await self.cycles(1)
        self.run_set(ch, 0)

    def add_stream(self, st):
        st.next_at = max(st.next_at, self.cycle + 1)
        self.streams.append(st)
        return st

    # ------------------------------------------------------------------ cycle loop
    def start_loop(self):
        if self.loop_task is None:
            self.loop_task = cocotb.start_soon(self.cycle_loop())

    async def cycle_loop(self):
        d = self.dut
        edge = RisingEdge(d.clk_i)
        ro = ReadOnly()
        while not self.stop_loop:
            await edge
            self.cycle += 1
            cyc = self.cycle
            req = None
            if not self.in_reset and cyc - self.last_req >= self.gap:
                req = self.pick(cyc)
            self.drive_req(req)
            await ro
            self.sample(cyc, req)

    def pick(self, cyc):
        ready = [s for s in self.streams if not s.done and s.next_at <= cyc and
                 cyc - self.last_req_ch.get(s.ch, -(1 << 30)) >= SAME_CHAN_MIN]
        if not ready:
            return None
        st = min(ready, key=lambda s: s.next_at)
        req = st.make(st.k, st.prev)
        if req is None:
            st.done = True
            return None
        assert req["chan"] == st.ch
        self.check_pess_at_req(st.ch, cyc)
        n_ev = len(self.model.events)
        rsp = self.model.request(req)
        self.ev_log += [(cyc, c, n) for c, n in self.model.events[n_ev:]]
        st.log.append((cyc, req, rsp))
        if st.on_rsp is not None:
            st.on_rsp(st.k, req, rsp, cyc)
        st.prev = rsp
        st.k += 1
        st.next_at = cyc + st.spacing
        if st.k >= st.n:
            st.done = True
        self.last_req = cyc
        self.last_req_ch[st.ch] = cyc
        self.req_cycles.append(cyc)
        self.expect.append((cyc + LOCK_LAT, req["chan"], req["gen"], rsp))
        self.pess_exp.append((cyc + LOCK_LAT + PESS_GRACE, req["chan"], rsp["pess_lock"]))
        if rsp["changed"]:
            self.evt_exp.append(cyc)
        return req

    def check_pess_at_req(self, ch, cyc):
        got = (int(self.h_pess.value) >> ch) & 1
        exp = self.model.ch[ch].pess
        if got != exp:
            self.error(f"cycle {cyc}: pess_lock_o[{ch}] = {got} at the request, model {exp}")

    def sample(self, cyc, req):
        if self.in_reset:
            return
        valid = int(self.h_rsp_valid.value)
        due = self.expect[0] if self.expect and self.expect[0][0] == cyc else None
        if self.expect and self.expect[0][0] < cyc:
            self.error(f"cycle {cyc}: internal: expectation due at {self.expect[0][0]} missed")
            self.expect.pop(0)
        if valid and due is None:
            self.error(f"cycle {cyc}: lock response (chan {int(self.h_rsp_chan.value)}) with "
                       f"no request {LOCK_LAT} cycles before")
        elif due is not None:
            self.expect.pop(0)
            if not valid:
                self.error(f"cycle {cyc}: no lock response for chan {due[1]} (request at "
                           f"{cyc - LOCK_LAT})")
            else:
                self.rsp_count += 1
                self.compare_rsp(cyc, due)
        if int(self.h_evt.value):
            if self.evt_got and cyc - self.evt_got[-1] < GAP:
                self.error(f"cycle {cyc}: lock_evt_o pulses {cyc - self.evt_got[-1]} cycles "
                           f"apart")
            self.evt_got.append(cyc)
        self.check_evt(cyc)
        if self.pess_exp and self.pess_exp[0][0] <= cyc:
            pl = int(self.h_pess.value)
            while self.pess_exp and self.pess_exp[0][0] <= cyc:
                _, ch, v = self.pess_exp.popleft()
                if ((pl >> ch) & 1) != v:
                    self.error(f"cycle {cyc}: pess_lock_o[{ch}] = {(pl >> ch) & 1}, model {v} "
                               f"({PESS_GRACE} cycles after the response)")

    def compare_rsp(self, cyc, due):
        _, ch, gen, exp = due
        got = {k: int(h.value) for k, h in self.h_rsp.items()}
        got_ch, got_gen = int(self.h_rsp_chan.value), int(self.h_rsp_gen.value)
        diffs = []
        if got_ch != ch or got_gen != gen:
            diffs.append(f"chan/gen {got_ch}/{got_gen} expected {ch}/{gen}")
        for k in lm.RSP_FIELDS:
            if got[k] != exp[k]:
                diffs.append(f"{k} got 0x{got[k]:x} expected 0x{exp[k]:x}")
        if diffs:
            self.error(f"cycle {cyc} chan {ch} (request at {cyc - LOCK_LAT}): "
                       + "; ".join(diffs))

    def check_evt(self, cyc):
        """Match lock_evt_o pulses with the changing requests, in order."""
        while self.evt_exp and self.evt_got:
            t, p = self.evt_exp[0], self.evt_got[0]
            if not (t < p <= t + EVT_WINDOW):
                self.error(f"lock_evt_o pulse at cycle {p}; the next change was requested at "
                           f"cycle {t} (window {t + 1} .. {t + EVT_WINDOW})")
            self.evt_exp.pop(0)
            self.evt_got.pop(0)
        if self.evt_exp and cyc > self.evt_exp[0] + EVT_WINDOW:
            self.error(f"no lock_evt_o pulse for the change requested at cycle "
                       f"{self.evt_exp[0]}")
            self.evt_exp.pop(0)
        if self.evt_got and not self.evt_exp:
            self.error(f"lock_evt_o pulse at cycle {self.evt_got[0]} with no change")
            self.evt_got.pop(0)

    # ------------------------------------------------------------------ waiting
    async def cycles(self, n):
        """Wait n cycles of the cycle loop (resumes just after the edge that starts the
        cycle)."""
        t = self.cycle + n
        while self.cycle < t:
            await ClockCycles(self.dut.clk_i, t - self.cycle)
        await Timer(1, unit="ps")

    async def wait_streams(self, limit=300000):
        """Wait until every stream is done and every response is in."""
        t0 = self.cycle
        while any(not s.done for s in self.streams) or self.expect:
            if self.cycle - t0 > limit:
                self.error(f"streams not finished within {limit} cycles")
                return
            await ClockCycles(self.dut.clk_i, 8)
        await self.cycles(REG_SETTLE)

    async def quiet(self):
        """Wait until no request has been sent for REG_SETTLE cycles."""
        while self.cycle - self.last_req < REG_SETTLE or self.expect:
            await ClockCycles(self.dut.clk_i, 4)
        await Timer(1, unit="ps")

    # ------------------------------------------------------------------ reset
    async def reset_under_traffic(self, cycles=6):
        """Assert rst_ni for 'cycles' cycles at once (asynchronously, mid-cycle): pending
        responses and lock events are dropped, the model is reset, streams stop."""
        d = self.dut
        self.in_reset = True
        await Timer(PERIOD_CORE_PS // 4, unit="ps")
        d.rst_ni.value = 0
        for s in self.streams:
            s.done = True
        self.expect = []
        self.evt_exp = []
        self.evt_got = []
        self.pess_exp.clear()
        self.old_events += self.model.events
        self.model.reset()
        self.model.run = [(self.run_bits >> c) & 1 for c in range(self.NCH)]
        for _ in range(cycles):
            await RisingEdge(d.clk_i)
        await FallingEdge(d.clk_i)
        d.rst_ni.value = 1
        await RisingEdge(d.clk_i)
        await ReadOnly()
        self.in_reset = False
        self.reset_cycle = self.cycle
        self.last_req_ch = {}
        await RisingEdge(d.clk_i)

    # ------------------------------------------------------------------ registers
    async def rd_raw(self, off):
        t0 = self.cycle
        v, err = await self.reg.read(lm.LOCK_BASE + off)
        if self.reg.last_wait > REG_MAX_WAIT:
            self.error(f"register read 0x{off:03x} answered after {self.reg.last_wait} cycles "
                       f"(at most {REG_MAX_WAIT})")
        return v, err, t0, self.cycle

    def chan_busy(self, ch, t0, t1):
        """A request or a stop of the channel in the REG_SETTLE cycles before the read or
        during it: the register may show the state before or after it."""
        t = max(self.last_req_ch.get(ch, -(1 << 30)), self.last_stop_ch.get(ch, -(1 << 30)))
        return t >= t0 - REG_SETTLE

    def any_busy(self, t0, t1):
        return max(self.last_req, self.last_stop) >= t0 - REG_SETTLE

    async def check_reg(self, off, what=None):
        """Read one register and compare with the model (when settled); returns the value."""
        v, err, t0, t1 = await self.rd_raw(off)
        ev, eerr = self.model.reg_read(off)
        ch = None
        if off >= lm.R_CH_BASE:
            ch = (off - lm.R_CH_BASE) // lm.R_CH_STRIDE
        settled = not (self.chan_busy(ch, t0, t1) if ch is not None else self.any_busy(t0, t1))
        if not settled:
            self.reg_skipped += 1
            self.cov("reg_read_unsettled")
            return v
        self.cov("reg_read_checked")
        name = what or f"0x{off:03x}"
        if err != eerr:
            self.error(f"register {name}: err {err}, expected {eerr}")
        elif not err and v != ev:
            hist = [e for e in self.ev_log if ch is None or e[1] == ch][-4:]
            self.error(f"register {name}: 0x{v:08x}, expected 0x{ev:08x} (read in cycles "
                       f"{t0} .. {t1}; last request of the channel at "
                       f"{self.last_req_ch.get(ch) if ch is not None else self.last_req}; "
                       f"model events {hist})")
        return v

    async def check_chan_regs(self, chans):
        for c in chans:
            base = lm.R_CH_BASE + lm.R_CH_STRIDE * c
            for w, nm in ((lm.R_CH_LOCK, "CH_LOCK"), (lm.R_CH_CN0, "CH_CN0"),
                          (lm.R_CH_FL, "CH_FL"), (lm.R_CH_FLCNT, "CH_FLCNT")):
                await self.check_reg(base + w, f"{nm} {c}")

    async def check_global_regs(self):
        await self.check_reg(lm.R_LOCK_INFO, "LOCK_INFO")
        await self.check_reg(lm.R_BS_BUSY, "BS_BUSY")
        for j in range(4):
            await self.check_reg(lm.R_CHG_MASK + 4 * j, f"CHG_MASK{j}")

    async def wr(self, off, data, strb=0xF):
        err = await self.reg.write(lm.LOCK_BASE + off, data, strb)
        eerr = self.model.reg_write(off, data, strb)
        if err != eerr:
            self.error(f"register write 0x{off:03x}: err {err}, expected {eerr}")

    # ------------------------------------------------------------------ end
    async def finish(self):
        """Drain, compare every register of the channels used, stop the cycle loop and log the
        cover events."""
        await self.wait_streams()
        chans = sorted({s.ch for s in self.streams})
        await self.check_chan_regs(chans)
        await self.check_global_regs()
        self.check_evt(self.cycle + EVT_WINDOW + 1)
        self.stop_loop = True
        for ch, name in self.old_events + self.model.events:
            self.cov(name)
        self.logger.info(f"{type(self).__name__} cfg={self.cfg_name}: {self.rsp_count} "
                         f"responses, {len(self.req_cycles)} requests, cover "
                         f"{dict(sorted(self.cover.items()))}")

    def need_cover(self, names):
        """Fail unless every named model event or test cover point was reached."""
        got = dict(self.cover)
        for ch, name in self.old_events + self.model.events:
            got[name] = got.get(name, 0) + 1
        for n in names:
            if not got.get(n):
                self.error(f"cover point {n} not reached")


def seq_stream(ch, reqs, **kw):
    """A stream of a fixed list of requests."""
    return Stream(ch, lambda k, prev: reqs[k] if k < len(reqs) else None, len(reqs), **kw)


def sig_reqs(ch, i_p, q_p, prof, gen=1, first_at=0, **en):
    """Requests of one channel from prompt-sum lists; the request at index first_at is FIRST;
    'en' gives the enables and the other request fields (constant, or a function of the epoch
    index for code_corr and sec_idx)."""
    out = []
    for e in range(len(i_p)):
        kw = {k: (v(e) if callable(v) else v) for k, v in en.items()}
        out.append(lm.make_req(ch, i_p[e], q_p[e], prof, gen=gen, first=int(e == first_at),
                               **kw))
    return out
