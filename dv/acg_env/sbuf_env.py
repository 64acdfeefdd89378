"""Sample-buffer unit environment (dv/tb/acg_sbuf_tb.sv): a cycle-accurate bench that drives
the write ports and the read ports, monitors the writer status and the overrun event, and
checks every finished read stream against the sample-buffer model (acg_model.sbuf).

Cycle numbering: cycle k ends with core-clock rising edge k (edge 0 is the first edge at which
the reset is seen released). Inputs for cycle k are driven just after edge k - 1; outputs of
cycle k are read in the read-only phase after edge k - 1; a handshake in cycle k has valid and
ready high in that cycle.
"""

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

import acg_seed
from acg_env.env_base import PERIOD_CORE_PS, PERIOD_SAMPLE_PS, AcgTestBase, RegPortMaster
from acg_model import cfg as acg_cfg
from acg_model import sbuf as sbm

SBUF_BASE = 0x20000
SMP_W = 64
TIME_W = 64
SIDX_W = 48
LEN_W = 16
BAND_W = 2


def bits(v, k, w):
    return (v >> (w * k)) & ((1 << w) - 1)


# cmd_ready stays low for at least this many cycles after an acceptance: two distance stages
# and the load (sample-buffer chapter, cycle behaviour).
CMD_BUSY_MIN = 3


class Stream:
    """One accepted read stream: its command, acceptance cycle and the words taken."""

    def __init__(self, cmd, accept):
        self.cmd = cmd
        self.accept = accept
        self.taken = []
        self.first_valid = None


class Reader:
    """One read port's stimulus and collected streams. A port may hold two streams: the one
    delivering words and, once that one has requested all its entries, the next accepted one
    (sample-buffer chapter, command acceptance). With early = True the next command is offered
    as soon as the previous one is accepted, as the lanes do; otherwise only when no stream is
    open."""

    def __init__(self, port, rng):
        self.port = port
        self.rng = rng
        self.ready_prob = 1.0
        self.ready_fn = None  # optional function(cycle) -> bool, overrides ready_prob
        self.early = False
        self.offer = None  # command being offered, not yet accepted
        self.streams = []  # accepted streams, oldest (delivering) first
        self.queue = []  # commands still to issue: (ReadCmd, idle cycles before it)
        self.start_at = None
        self.gen = None  # optional function(reader, cycle) -> (ReadCmd, idle) or None
        self.cancel_fn = None  # optional function(reader, cycle) -> bool: cancel this cycle
        self.cancelled_at = None  # cycle of the last cancel
        self.cancels = 0  # cancels that ended at least one stream or withdrew an offer
        self.cancelled = []  # (cmd, accept cycle, taken) of the streams a cancel ended
        self.done = []  # (cmd, accept cycle, taken, first valid cycle)
        self.ready_now = 0
        self.last_taken_cycle = None
        self.words = 0

    @property
    def cmd(self):
        """The delivering stream's command, or the offered one when no stream is open."""
        return self.streams[0].cmd if self.streams else self.offer

    @property
    def taken(self):
        return self.streams[0].taken if self.streams else []

    def may_offer(self):
        if self.offer is not None:
            return False
        if self.early:
            return len(self.streams) <= 1
        return not self.streams

    def busy(self):
        return self.offer is not None or bool(self.streams) or bool(self.queue)


class SbufBench(pyuvm.uvm_component):
    """Drives and monitors the sample-buffer testbench one cycle at a time."""

    def build_phase(self):
        self.dut = cocotb.top
        self.cfg_name, self.cfg = acg_cfg.current()
        self.np = self.cfg["num_ports"]
        self.nrd = sbm.num_readers(self.cfg)
        self.bands = [sbm.BandModel(self.cfg["sbuf_words"], self.cfg["smp_bits"])
                      for _ in range(self.np)]
        self.readers = [Reader(r, np.random.default_rng(acg_seed.seed(100 + r))) for r in range(self.nrd)]
        self.wr_queue = [[] for _ in range(self.np)]  # (smp, ttag, disc)
        self.wr_prob = [1.0] * self.np
        self.rng = np.random.default_rng(acg_seed.seed(5))
        self.cycle = -1
        self.errors = []
        self.ovr_expect = set()
        self.ovr_seen = []
        self.running = False
        self.stream_hook = None  # called with (reader, cmd, accept, taken) per finished stream
        self.wstat_checks = 0
        # Snapshot capture: the snapshot unit drives the last read port while snap_en is 1.
        self.snap_en = 0
        self.snap_port = self.nrd - 1
        self.stage_ready_prob = 1.0
        self.rec_beats = []  # (cycle, last, data) presented by the snapshot unit
        self.stage_beats = []  # (cycle, last, data) taken from the staging
        self.stage_drops = []  # cycles of staging drop pulses
        self.snap_starts = []  # cycles c0 of register writes with SNAP_CMD.START
        self.stage_ready_now = 1

    def error(self, msg):
        if len(self.errors) < 30:
            self.logger.error(msg)
        self.errors.append(msg)

    # ------------------------------------------------------------------ stimulus
    def write_words(self, band, words):
        """Queue (smp, ttag, disc) words on a band."""
        self.wr_queue[band].extend(words)

    def writer_idle(self):
        return all(not q for q in self.wr_queue)

    def readers_idle(self):
        return all(not r.busy() for r in self.readers)

    def issue(self, port, cmd, idle=0):
        self.readers[port].queue.append((cmd, idle))

    def reset_models(self):
        for b in self.bands:
            b.reset()
        for r in self.readers:
            r.offer = None
            r.streams = []
            r.queue = []
            r.start_at = None
            r.last_taken_cycle = None
        self.wr_queue = [[] for _ in range(self.np)]
        self.ovr_expect = set()

    # ------------------------------------------------------------------ cycle loop
    async def run_phase(self):
        d = self.dut
        prev = {}

        def put(name, val):
            if prev.get(name) != val:
                getattr(d, name).value = val
                prev[name] = val

        while True:
            await RisingEdge(d.clk)
            if not int(d.rst_n.value):
                self.cycle = -1
                prev.clear()
                for name in ("wr_valid", "cmd_valid", "cmd_cancel", "data_ready"):
                    put(name, 0)
                continue
            self.cycle += 1
            cyc = self.cycle  # inputs driven now are sampled at edge cyc
            # Writers
            wv = 0
            smp_v = 0
            ttag_v = 0
            disc_v = 0
            wrote = []
            for b in range(self.np):
                q = self.wr_queue[b]
                if q and (self.wr_prob[b] >= 1.0 or self.rng.random() < self.wr_prob[b]):
                    smp, ttag, disc = q.pop(0)
                    wv |= 1 << b
                    smp_v |= smp << (SMP_W * b)
                    ttag_v |= ttag << (TIME_W * b)
                    disc_v |= disc << b
                    wrote.append((b, smp, ttag, disc))
            put("wr_valid", wv)
            if wv:
                put("wr_smp", smp_v)
                put("wr_ttag", ttag_v)
                put("wr_disc", disc_v)
            # Readers: command and ready for this cycle
            cv = 0
            band_v = 0
            start_v = 0
            words_v = 0
            cont_v = 0
            rdy = 0
            cc = 0
            for r in self.readers:
                if self.snap_en and r.port == self.snap_port:
                    pass  # commands come from the snapshot unit (monitored)
                elif r.may_offer() and not r.queue and r.gen is not None:
                    nxt = r.gen(r, cyc)
                    if nxt is not None:
                        r.queue.append(nxt)
                if r.may_offer() and r.queue and not (self.snap_en and
                                                      r.port == self.snap_port):
                    if r.start_at is None:
                        r.start_at = cyc + r.queue[0][1]
                    if cyc >= r.start_at:
                        r.offer = r.queue.pop(0)[0]
                        r.start_at = None
                if r.offer is not None:
                    cv |= 1 << r.port
                c = r.offer
                if c is not None:
                    band_v |= (c.band & 3) << (BAND_W * r.port)
                    start_v |= (c.start & sbm.SIDX_MASK) << (SIDX_W * r.port)
                    words_v |= (c.words & 0xFFFF) << (LEN_W * r.port)
                    cont_v |= (c.cont & 1) << r.port
                if r.ready_fn is not None:
                    r.ready_now = 1 if r.ready_fn(cyc) else 0
                else:
                    r.ready_now = 1 if r.rng.random() < r.ready_prob else 0
                if self.snap_en and r.port == self.snap_port:
                    r.ready_now = 1  # the snapshot unit always takes its words
                elif r.cancel_fn is not None and r.cancel_fn(r, cyc):
                    cc |= 1 << r.port
                rdy |= r.ready_now << r.port
            put("cmd_valid", cv)
            put("cmd_band", band_v)
            put("cmd_start", start_v)
            put("cmd_words", words_v)
            put("cmd_cont", cont_v)
            put("data_ready", rdy)
            put("cmd_cancel", cc)
            put("snap_en", self.snap_en)
            self.stage_ready_now = 1 if (self.stage_ready_prob >= 1.0 or
                                         self.rng.random() < self.stage_ready_prob) else 0
            put("stage_ready", self.stage_ready_now)
            for b, smp, ttag, disc in wrote:
                self.bands[b].write(smp, ttag, disc, cyc)
            # Outputs of this cycle
            await ReadOnly()
            self.sample_outputs(cyc, cv, rdy, cc)

    def sample_outputs(self, cyc, cv, rdy, cc=0):
        d = self.dut
        if not int(d.rst_n.value):
            return  # reset asserted during this cycle
        cmd_ready = int(d.cmd_ready.value)
        dv = int(d.data_valid.value)
        ovr_evt = int(d.overrun_evt.value)
        # Writer status
        sidx = int(d.wstat_sidx.value)
        act = int(d.wstat_active.value)
        for b in range(self.np):
            exp = self.bands[b].w_at(cyc)
            got = bits(sidx, b, SIDX_W)
            if got != exp:
                self.error(f"cycle {cyc}: band {b} wr_sidx {got}, expected {exp}")
            if ((act >> b) & 1) != (1 if exp > 0 else 0):
                self.error(f"cycle {cyc}: band {b} active {(act >> b) & 1}, W = {exp}")
        self.wstat_checks += 1
        # Snapshot capture: START writes, record beats, staging output and drops
        if (int(d.snap_reg_valid.value) and not int(d.snap_reg_ready.value) and
                int(d.snap_reg_write.value) and
                int(d.snap_reg_addr.value) == sbm.SNAP_BASE + sbm.SNAP_CMD and
                int(d.snap_reg_wdata.value) & sbm.CMD_START and int(d.snap_reg_wstrb.value) & 1):
            self.snap_starts.append(cyc)
        if int(d.rec_valid.value):
            self.rec_beats.append((cyc, int(d.rec_last.value), int(d.rec_data.value)))
        if int(d.stage_valid.value) and self.stage_ready_now:
            self.stage_beats.append((cyc, int(d.stage_last.value), int(d.stage_data.value)))
        if int(d.stage_drop.value):
            self.stage_drops.append(cyc)
        snap_cv = int(d.snap_cmd_valid.value) if self.snap_en else 0
        # Overrun event: the cycle after a data handshake with overrun = 1
        exp_evt = cyc in self.ovr_expect
        if bool(ovr_evt) != exp_evt:
            self.error(f"cycle {cyc}: overrun_evt_o {ovr_evt}, expected {int(exp_evt)}")
        self.ovr_expect.discard(cyc)
        if dv:
            smp_all = int(d.data_smp.value)
            ovr_all = int(d.data_overrun.value)
            last_all = int(d.data_last.value)
        for r in self.readers:
            p = r.port
            valid = (dv >> p) & 1
            rdy_p = (cmd_ready >> p) & 1
            if (cc >> p) & 1:
                self.cancel(r, cyc, valid, rdy_p)
                continue
            if r.cancelled_at is not None and cyc == r.cancelled_at + 1:
                # sample-buffer chapter, Read ports, Cancel: idle in the next cycle
                if valid or not rdy_p:
                    self.error(f"cycle {cyc}: port {p} data_valid {valid}, cmd_ready {rdy_p} "
                               f"in the cycle after a cancel (0 and 1 expected)")
            newest = r.streams[-1].accept if r.streams else None
            # The distance pipeline and at least one entry request follow every acceptance.
            if newest is not None and cyc <= newest + CMD_BUSY_MIN and rdy_p:
                self.error(f"cycle {cyc}: port {p} cmd_ready high {cyc - newest} cycles "
                           f"after a command was accepted")
            if len(r.streams) >= 2 and rdy_p:
                self.error(f"cycle {cyc}: port {p} cmd_ready high with two streams open")
            if not r.streams and not rdy_p:
                if r.last_taken_cycle is None or cyc > r.last_taken_cycle + 2:
                    self.error(f"cycle {cyc}: port {p} cmd_ready low with no stream open")
            if self.snap_en and p == self.snap_port:
                if snap_cv and rdy_p:
                    r.streams.append(Stream(sbm.ReadCmd(int(d.snap_cmd_band.value),
                                                        int(d.snap_cmd_start.value),
                                                        int(d.snap_cmd_words.value),
                                                        int(d.snap_cmd_cont.value)), cyc))
            elif r.offer is not None and (cv >> p) & 1 and rdy_p:
                r.streams.append(Stream(r.offer, cyc))
                r.offer = None
            if valid and not r.streams:
                self.error(f"cycle {cyc}: port {p} data_valid with no stream open")
                continue
            s = r.streams[0] if r.streams else None
            if valid and s.first_valid is None:
                s.first_valid = cyc
            if valid and (rdy >> p) & 1:
                smp = bits(smp_all, p, SMP_W)
                ovr = (ovr_all >> p) & 1
                last = (last_all >> p) & 1
                s.taken.append((cyc, smp, ovr, last))
                r.words += 1
                if ovr:
                    self.ovr_expect.add(cyc + 1)
                if last or ovr:
                    self.finish(r, cyc)

    def cancel(self, r, cyc, valid, rdy_p):
        """Port r cancelled in cycle cyc: no command is accepted, the offer is withdrawn, every
        open stream ends with the words taken before this cycle (a word presented now is
        discarded, taken or not)."""
        if rdy_p:
            self.error(f"cycle {cyc}: port {r.port} cmd_ready high in a cancel cycle")
        if r.streams or r.offer is not None:
            r.cancels += 1
        r.offer = None
        r.start_at = None
        while r.streams:
            self.finish(r, cyc, cancelled=True)
        r.cancelled_at = cyc
        r.last_taken_cycle = cyc

    def finish(self, r, cyc, cancelled=False):
        s = r.streams.pop(0)
        cmd = s.cmd
        band = self.bands[cmd.band] if cmd.band < self.np else None
        errs = sbm.check_stream(band, cmd, s.accept, s.taken, self.np, cancelled)
        for e in errs:
            self.error(f"port {r.port} cmd (band {cmd.band}, start {cmd.start}, words "
                       f"{cmd.words}) accepted in cycle {s.accept}: {e}")
        if cancelled:
            r.cancelled.append((cmd, s.accept, s.taken))
            return
        r.done.append((cmd, s.accept, s.taken, s.first_valid))
        if self.stream_hook is not None:
            self.stream_hook(r, cmd, s.accept, s.taken)
        r.last_taken_cycle = cyc


def make_words(rng, n, ttag0=1000, ttag_step=160, disc_at=()):
    """n random words (smp, ttag, disc); words whose index is in disc_at carry disc = 1."""
    smp = rng.integers(0, 1 << 62, size=n, dtype=np.int64)
    hi = rng.integers(0, 4, size=n)
    out = []
    t = ttag0
    for k in range(n):
        d = 1 if k in disc_at else 0
        if d:
            t += 10 * ttag_step
        out.append(((int(hi[k]) << 62) | int(smp[k]), t, d))
        t += ttag_step
    return out


class SbufTestBase(AcgTestBase):
    """Clock, reset, bench and register port of the acg_sbuf unit testbench."""

    CLOCKS = {"clk": PERIOD_CORE_PS, "clk_smp": PERIOD_SAMPLE_PS}
    RESETS = {"rst_n": "clk", "rst_smp_n": "clk_smp"}
    WATCHDOG_CLOCK = "clk"

    def build_env(self):
        self.cfg_name, self.cfg = acg_cfg.current()
        self.bench = SbufBench("bench", self)
        self.reg = RegPortMaster(self.dut, "reg", self.dut.clk)
        self.sreg = RegPortMaster(self.dut, "snap_reg", self.dut.clk)

    async def init_inputs(self):
        d = self.dut
        for name in ("wr_valid", "wr_smp", "wr_ttag", "wr_disc", "cmd_valid", "cmd_band",
                     "cmd_start", "cmd_words", "cmd_cont", "cmd_cancel", "data_ready",
                     "snap_en", "cap_valid", "cap_time"):
            getattr(d, name).value = 0
        d.stage_ready.value = 1
        self.reg.idle()
        self.sreg.idle()

    def check_phase(self):
        self.errors.extend(self.bench.errors)
        super().check_phase()

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def wait_idle(self, limit=200000, extra=10):
        for _ in range(limit):
            if self.bench.writer_idle() and self.bench.readers_idle():
                break
            await RisingEdge(self.dut.clk)
        else:
            self.error("bench did not go idle")
        await self.cycles(extra)

    async def wait_writer(self):
        while not self.bench.writer_idle():
            await RisingEdge(self.dut.clk)

    async def rd(self, off, expect_err=0):
        val, err = await self.reg.read(SBUF_BASE + off)
        if err != expect_err:
            self.error(f"sbuf read 0x{off:05x}: err {err}, expected {expect_err}")
        return val

    async def wr(self, off, val, expect_err=0, wstrb=0xF):
        err = await self.reg.write(SBUF_BASE + off, val, wstrb)
        if err != expect_err:
            self.error(f"sbuf write 0x{off:05x}: err {err}, expected {expect_err}")
        return err

    async def check_reg(self, off, expected, what):
        val = await self.rd(off)
        if val != expected & 0xFFFFFFFF:
            self.error(f"{what}: read 0x{val:08x}, expected 0x{expected & 0xFFFFFFFF:08x}")
        return val

    async def check_band_regs(self, b):
        """Write index, segment and discontinuity registers of band b against the model
        (call with the writer idle for at least 2 cycles)."""
        m = self.bench.bands[b]
        base = sbm.BAND + sbm.BAND_STRIDE * b
        w = 8 * len(m.words)
        await self.check_reg(base + sbm.WIDX_LO, w & 0xFFFFFFFF, f"band {b} WIDX_LO")
        await self.check_reg(base + sbm.WIDX_HI, w >> 32, f"band {b} WIDX_HI")
        await self.check_reg(base + sbm.SEG_SIDX_LO, m.seg_sidx & 0xFFFFFFFF,
                             f"band {b} SEG_SIDX_LO")
        await self.check_reg(base + sbm.SEG_SIDX_HI, m.seg_sidx >> 32, f"band {b} SEG_SIDX_HI")
        await self.check_reg(base + sbm.SEG_TIME_LO, m.seg_time & 0xFFFFFFFF,
                             f"band {b} SEG_TIME_LO")
        await self.check_reg(base + sbm.SEG_TIME_HI, m.seg_time >> 32, f"band {b} SEG_TIME_HI")
        await self.check_reg(base + sbm.DISC_COUNT, m.disc_count, f"band {b} DISC_COUNT")
        st = (sbm.STATUS_ACTIVE if w else 0) | (sbm.STATUS_DISC if m.disc_sticky else 0)
        await self.check_reg(base + sbm.STATUS, st, f"band {b} STATUS")

    def rate(self, r, cmd_idx=-1):
        """Words per cycle of one finished stream: from its first valid word to its last."""
        cmd, acc, taken, first = self.bench.readers[r].done[cmd_idx]
        span = taken[-1][0] - taken[0][0] + 1
        return len(taken) / span, taken[0][0] - acc

    # ------------------------------------------------------------------ snapshot capture
    async def srd(self, off, expect_err=0):
        val, err = await self.sreg.read(sbm.SNAP_BASE + off)
        if err != expect_err:
            self.error(f"snapshot read 0x{off:03x}: err {err}, expected {expect_err}")
        return val

    async def swr(self, off, val, expect_err=0, wstrb=0xF):
        err = await self.sreg.write(sbm.SNAP_BASE + off, val, wstrb)
        if err != expect_err:
            self.error(f"snapshot write 0x{off:03x}: err {err}, expected {expect_err}")
        return err

    async def snap_program(self, mode, band, blocks, sidx=0, stime=0):
        await self.swr(sbm.SNAP_CTRL, (mode & 3) | ((band & 3) << 4))
        await self.swr(sbm.SNAP_BLOCKS, blocks)
        await self.swr(sbm.SNAP_SIDX_LO, sidx & 0xFFFFFFFF)
        await self.swr(sbm.SNAP_SIDX_HI, (sidx >> 32) & 0xFFFF)
        await self.swr(sbm.SNAP_TIME_LO, stime & 0xFFFFFFFF)
        await self.swr(sbm.SNAP_TIME_HI, (stime >> 32) & 0xFFFFFFFF)

    async def snap_start(self, mode, band, blocks, sidx=0, stime=0):
        """Program and start a capture; returns (c0, index of its first record beat)."""
        self.bench.snap_en = 1
        await self.snap_program(mode, band, blocks, sidx, stime)
        mark = len(self.bench.rec_beats)
        n = len(self.bench.snap_starts)
        await self.swr(sbm.SNAP_CMD, sbm.CMD_START)
        await self.cycles(1)
        if len(self.bench.snap_starts) != n + 1:
            self.error("START write not seen by the monitor")
            return None, mark
        return self.bench.snap_starts[-1], mark

    async def snap_wait(self, state=sbm.ST_DONE, limit=400000):
        for _ in range(limit // 4):
            st = await self.srd(sbm.SNAP_STATUS)
            if st & 3 == state:
                return st
            await self.cycles(1)
        self.error(f"snapshot capture did not reach state {state}")
        return None

    async def tcap(self, t):
        """One time-capture event on the sample clock with captured time t."""
        d = self.dut
        await RisingEdge(d.clk_smp)
        d.cap_valid.value = 1
        d.cap_time.value = t & sbm.TIME_MASK
        await RisingEdge(d.clk_smp)
        d.cap_valid.value = 0

    async def snap_check(self, exp, mark, band=0):
        """Check the records of one finished capture (presented from rec_beats[mark]) with the
        model, the staging output (drops) and the status registers. Returns the end record's
        summary."""
        b = self.bench
        # let the staging drain so that every accepted record has come out
        for _ in range(2000):
            if not int(self.dut.stage_valid.value):
                break
            await self.cycles(1)
        await self.cycles(20)
        beats = [(last, data) for _, last, data in b.rec_beats[mark:]]
        recs, rest = sbm.split_records(beats)
        if rest:
            self.error(f"capture {exp['snap_id']}: {len(rest)} beats after the last record")
        errs, summ = sbm.check_capture(recs, exp, b.bands[band])
        for e in errs:
            self.error(f"capture {exp['snap_id']}: {e}")
        if not summ:
            return summ
        out, _ = sbm.split_records([(last, data) for _, last, data in b.stage_beats])
        got = [r for r in out if sbm.fld(r[0], 16, 8) == exp["snap_id"] and
               sbm.fld(r[0], 0, 8) in (sbm.TYPE_HDR, sbm.TYPE_DATA)]
        presented = [r for r in recs if sbm.fld(r[0], 0, 8) in (sbm.TYPE_HDR, sbm.TYPE_DATA)]
        for r in got:
            if r not in presented:
                self.error(f"capture {exp['snap_id']}: staging output record not presented")
        drops = len(presented) - len(got)
        if summ["drops"] != drops:
            self.error(f"capture {exp['snap_id']}: end record DROPS {summ['drops']}, staging "
                       f"dropped {drops}")
        st = await self.srd(sbm.SNAP_STATUS)
        want = (sbm.ST_DONE | ((1 if exp["end"] == sbm.END_OVERRUN else 0) << 8) |
                ((1 if exp.get("aborted") else 0) << 9) | ((1 if drops else 0) << 10) |
                (exp["ttag_valid"] << 11) | ((exp["snap_id"] & 0xFF) << 16))
        if st != want:
            self.error(f"capture {exp['snap_id']}: SNAP_STATUS 0x{st:08x}, expected "
                       f"0x{want:08x}")
        for off, val, name in ((sbm.SNAP_START_LO, exp["start"] & 0xFFFFFFFF, "START_LO"),
                               (sbm.SNAP_START_HI, exp["start"] >> 32, "START_HI"),
                               (sbm.SNAP_TTAG_LO, exp["ttag"] & 0xFFFFFFFF, "TTAG_LO"),
                               (sbm.SNAP_TTAG_HI, exp["ttag"] >> 32, "TTAG_HI"),
                               (sbm.SNAP_SAMPLES, summ["samples"], "SAMPLES"),
                               (sbm.SNAP_DROP, drops, "DROP")):
            got_v = await self.srd(off)
            if got_v != val:
                self.error(f"capture {exp['snap_id']}: SNAP_{name} {got_v}, expected {val}")
        summ["drops_seen"] = drops
        return summ

    def snap_expect(self, snap_id, mode, blocks, start, band=0, trig=0, end=0, c1=None,
                    **kw):
        """Expected header and end fields of a capture with start index `start`; the time
        tag from the band's segment and TMAP at cycle c1 (TMAP as programmed in self.tmap)."""
        b = self.bench
        cyc = b.cycle if c1 is None else c1
        seg_sidx, seg_time = sbm.seg_at(b.bands[band], cyc)
        decim, gdelay = getattr(self, "tmap", (1, 0))
        ttag, tv = sbm.start_ttag(start, seg_sidx, seg_time, decim, gdelay)
        exp = {"snap_id": snap_id, "mode": mode, "band": band, "blocks": blocks,
               "start": start, "ttag": ttag, "ttag_valid": tv, "trig": trig,
               "decim": decim, "end": end}
        exp.update(kw)
        return exp
