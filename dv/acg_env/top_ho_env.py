"""Top-level handover environment (dv/tb/acg_tb_top.sv): the top-level tracking environment plus
the acquisition side: job descriptors from acg_model.acq jobs (checked against the job-queue
model's decode), submission through the job queue's register window, ring 1 (acquisition
results) set-up and read-out, channel templates through the channel unit's global block, and
a core-clock probe of the engine's result, the handover handshake and the first word of a
channel in each lane.

Hierarchy probes (testbench only; the records are checked from memory): the engine's result
valid (u_top.acq_res_valid), the handover request and answer (u_top.ho_valid, ho_ready,
ho_rsp), and in each lane the word entry (adv), the slot swap (swap) and the active slot's
channel (act_chan). By the lane's header a word that enters stage 1 in cycle t is accumulated
at the end of t + 6; the first word of a slot enters in its swap cycle, and act_chan names the
slot from the next cycle on.
"""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from acg_env.smp_env import ClockTimes, now_ps, sleep_until_change, to_sample_point
from acg_env.top_trk_env import DMA_BASE, TopTrkTestBase
from acg_env.top_acq_env import split_records
from acg_model import chan as chm
from acg_model import jobq as jm
from acg_model import top as tm

RING1 = DMA_BASE + 0x140
R_WR_IDX = 0x14
R_DROP = 0x30
ACQ_BASE = 0x70000
ACQ_CYC_BUSY = ACQ_BASE + 0x014
ACQ_CYC_JOB = ACQ_BASE + 0x018
ACQ_SRCH_STALL = ACQ_BASE + 0x020
ACQ_CAR_AID = ACQ_BASE + 0x008
JQ_GLB = 0x7F000
ACCUM_LAT = 6  # word entry to accumulation (lane header)
MASK48 = (1 << 48) - 1


def desc_words(job, prio=3, ho_en=1, tpl=0):
    """Descriptor words 0 .. 14 of an acg_model.acq job (job queue chapter, Descriptor)."""
    w = [0] * 15
    w[0] = jm.ctrl_word(1, prio, ho_en, job.map_dump, job.verify_en, job.band, job.log2_spc,
                        job.group, tpl, job.job_id)
    w[1] = job.code_src | job.boc_en << 1 | job.mem_slot << 2 | job.code_len << 8
    w[2] = job.l1_fb | job.l1_out << 16
    w[3] = job.l1_init | job.l1_short << 16
    w[4] = job.l2_fb | job.l2_out << 16
    w[5] = job.l2_init | job.l2_short << 16
    w[6] = job.phase_start | job.phase_count << 16
    w[7] = job.dop_centre
    w[8] = job.dop_step
    w[9] = job.coh | job.noncoh << 8 | job.dop_passes << 24
    start = MASK48 if job.start_now else job.start_sidx
    w[10] = start & 0xFFFF_FFFF
    w[11] = start >> 32
    w[12] = job.det_thr | job.conf_thr << 16
    w[13] = job.code_step
    w[14] = job.rq_shift
    dec = jm.decode_job(w)
    for k, v in dec.items():
        if k != "start_sidx" and getattr(job, k) != v:
            raise AssertionError(f"descriptor of job {job.job_id:#x}: {k} decodes to {v}, job "
                                 f"has {getattr(job, k)}")
    return w


def template_writes(t, lane, trk, num_fingers):
    """Template t through the channel unit's global block: the window's shadow offsets."""
    base = chm.GLOBAL_BASE + chm.G_TEMPLATE + 0x100 * t
    return [(base + off, val) for off, val in tm.shadow_writes(lane, trk, num_fingers)]


class HoProbe:
    """Core-clock probe: cycle of the engine's result, of the handover request's acceptance
    and answer, and, once a channel is named (watch), the cycle in which its first word
    entered a lane. Cycles count the core clock's rising edges from the probe's start (the
    attribute cycle: the count at the present time). Sampled in the read-only phase of each
    edge while a result, a request, an answer or a slot swap is under way; otherwise asleep
    until one of those signals changes."""

    def __init__(self, dut, lanes, test):
        self.dut = dut
        self.top = dut.u_top
        self.lanes = lanes
        self._clk = ClockTimes(test, "clk_core")
        self._t_start = now_ps()
        self.res_cycles = []
        self.ho_acc_cycles = []
        self.ho_rsp = []  # (cycle, ok, chan, gen)
        self.ho_rsp_job = []  # (cycle, ok, chan, gen, job id)
        self.swap_cycle = [None] * len(lanes)
        self.first_word = {}  # chan -> (cycle of its first word's entry, lane)
        self._task = cocotb.start_soon(self._run())

    @property
    def cycle(self):
        return self._clk.edges(self._t_start, now_ps())

    async def wait_cycle(self, target):
        """Return where a loop of 'while cycle < target: await RisingEdge(clk_core)' over a
        per-cycle count returns: at the first edge after the one that makes the count reach
        target (such a count is taken in the edge's read-only phase, after the loop's look
        at it)."""
        n = target - self.cycle
        if n > 0:
            await self._clk.cycles(n + 1)

    @staticmethod
    def rsp_fields(v):
        # acg_ho_rsp_t, most significant first: valid, ok, chan (7), gen (4), job_id (8)
        return dict(valid=(v >> 20) & 1, ok=(v >> 19) & 1, chan=(v >> 12) & 0x7F,
                    gen=(v >> 8) & 0xF, job_id=v & 0xFF)

    async def _run(self):
        clk = self.dut.clk_core
        t = self.top
        starts = [t.acq_res_valid, t.ho_valid, t.ho_rsp] + [ln.swap for ln in self.lanes]
        await RisingEdge(clk)
        await ReadOnly()
        while True:
            cycle = self.cycle
            active = False
            if int(t.acq_res_valid.value):
                active = True
                self.res_cycles.append(cycle)
            if int(t.ho_valid.value):
                active = True
                if int(t.ho_ready.value):
                    self.ho_acc_cycles.append(cycle)
            r = self.rsp_fields(int(t.ho_rsp.value))
            if r["valid"]:
                active = True
                self.ho_rsp.append((cycle, r["ok"], r["chan"], r["gen"]))
                self.ho_rsp_job.append((cycle, r["ok"], r["chan"], r["gen"], r["job_id"]))
            for k, ln in enumerate(self.lanes):
                # the channel of the slot that swapped in shows on act_chan a cycle later
                if self.swap_cycle[k] is not None and int(ln.act_q.value):
                    c = int(ln.act_chan.value)
                    if c not in self.first_word:
                        self.first_word[c] = (self.swap_cycle[k], k)
                    self.swap_cycle[k] = None
                if int(ln.swap.value):
                    active = True
                    if int(ln.adv.value):
                        self.swap_cycle[k] = cycle
                if self.swap_cycle[k] is not None:
                    active = True
            if active:
                await RisingEdge(clk)
                await ReadOnly()
            else:
                await sleep_until_change(starts)
                await to_sample_point(self._clk)


class OwnProbe:
    """Core-clock probe of the channel unit (u_top.u_chan): every write to a channel window's
    CMD register entering the unit's register port (first cycle of reg_req_i.valid), and at
    its ownership arbiter (u_own) every host command's arrival (first cycle of op_valid_i) and
    application (op_done_o, with op_err_o and the channel's state in that cycle), every
    handover request's first cycle (ho_valid_i rising) and acceptance (ho_valid_i and
    ho_ready_o). Cycles count from the probe's start."""

    # acg_reg_req_t / acg_reg_rsp_t, least significant first: wstrb (4), wdata (32), addr (20),
    # write, valid / err, rdata (32), ready
    REQ_VALID = 57
    REQ_WRITE = 56
    RSP_READY = 33

    def __init__(self, dut, num_chan, test=None):
        self.dut = dut
        self.chan = dut.u_top.u_chan
        self.own = dut.u_top.u_chan.u_own
        self.nch = num_chan
        self._clk = ClockTimes(test, "clk_core")
        self._t_start = now_ps()
        self.port_cmds = []  # (cycle, chan, CMD value) at the unit's register port
        self._req_open = False
        self.arrivals = []  # (cycle, chan, cmd)
        self.applies = []  # (cycle, chan, cmd, err, state of chan in that cycle)
        self.ho_req = []  # cycle of each request's first valid cycle
        self.ho_acc = []  # (cycle, state of every channel in that cycle)
        self._pend = False
        self._ho_pend = False
        self._task = cocotb.start_soon(self._run())

    @property
    def cycle(self):
        """Core-clock rising edges from the probe's start to the present time."""
        return self._clk.edges(self._t_start, now_ps())

    async def wait_cycle(self, target):
        """As HoProbe.wait_cycle."""
        n = target - self.cycle
        if n > 0:
            await self._clk.cycles(n + 1)

    def chan_state(self, st, c):
        return (st >> (3 * c)) & 7

    async def _run(self):
        # Sampled in the read-only phase of each edge while a register request, a host
        # command or a handover request is valid; with all three low nothing is recorded and
        # the probe's state is idle, so it sleeps until one of them changes.
        clk = self.dut.clk_core
        o = self.own
        starts = [self.chan.reg_req_i, o.op_valid_i, o.ho_valid_i]
        await RisingEdge(clk)
        await ReadOnly()
        while True:
            cycle = self.cycle
            rq = int(self.chan.reg_req_i.value)
            active = False
            if (rq >> self.REQ_VALID) & 1:
                active = True
                if not self._req_open:
                    addr = (rq >> 36) & 0xFFFFF
                    off = addr - chm.WIN_BASE
                    if (rq >> self.REQ_WRITE) & 1 and 0 <= off < 0x100 * self.nch and \
                            off & 0xFF == 0:
                        self.port_cmds.append((cycle, off >> 8, (rq >> 4) & 0xFFFF_FFFF))
                self._req_open = not (int(self.chan.reg_rsp_o.value) >> self.RSP_READY) & 1
            else:
                self._req_open = False
            if int(o.op_valid_i.value):
                active = True
                c = int(o.op_chan_i.value)
                cmd = int(o.op_cmd_i.value)
                if not self._pend:
                    self.arrivals.append((cycle, c, cmd))
                    self._pend = True
                if int(o.op_done_o.value):
                    st = self.chan_state(int(o.st_o.value), c)
                    self.applies.append((cycle, c, cmd, int(o.op_err_o.value), st))
                    self._pend = False
            hv = int(o.ho_valid_i.value)
            if hv and not self._ho_pend:
                self.ho_req.append(cycle)
            self._ho_pend = bool(hv)
            if hv and int(o.ho_ready_o.value):
                self.ho_acc.append((cycle, int(o.st_o.value)))
                self._ho_pend = False
            if active or hv:
                await RisingEdge(clk)
                await ReadOnly()
            else:
                await sleep_until_change(starts)
                await to_sample_point(self._clk)


class TopHoTestBase(TopTrkTestBase):
    """Top level with tracking, acquisition engine, job queue and handover."""

    RING1 = tm.RingSetup(base=0x1_5670_0000, size_log2=14, burst_len=8, burst_tmo=2000,
                         irq_count=1, irq_tmo=0)

    async def start_ring1(self, ring=None):
        self.ring1 = ring or self.RING1
        # ring r's block is at DMA_BASE + 0x100 + 0x40 r: ring0_writes with the base moved
        await self.wr_list(tm.ring0_writes(self.ring1, DMA_BASE + 0x40))

    async def read_ring1(self):
        wr = await self.rd(RING1 + R_WR_IDX)
        data = self.mem.read(self.ring1.base, wr)
        recs, rest = split_records(data, wr)
        if rest:
            self.error(f"ring 1: {rest} bytes after the last whole record (WR_IDX {wr})")
        return recs, wr

    async def submit_job(self, entry, words):
        """Words 1 .. 14, then CTRL with VALID (the submit)."""
        for k in range(1, 15):
            await self.wr(jm.desc_addr(entry, k), words[k])
        for k in range(1, 15):
            got = await self.rd(jm.desc_addr(entry, k))
            if got != words[k] & jm.WORD_MASK[k]:
                self.error(f"descriptor {entry} word {k}: read 0x{got:08x}, wrote "
                           f"0x{words[k]:08x}")
        await self.wr(jm.desc_addr(entry, 0), words[0])

    async def wait_job_done(self, entry, limit_bus=2_000_000):
        for _ in range(limit_bus // 200):
            v = await self.rd(jm.desc_addr(entry, 15))
            if v & 3 == jm.DONE:
                return v
            await self.cycles("clk_bus", 200)
        self.error(f"job in entry {entry} not done")
        return None

    def require_acq(self):
        top = self.dut.u_top
        for n in ("u_acq", "u_jobq", "acq_res_valid", "ho_valid", "ho_ready", "ho_rsp"):
            if not hasattr(top, n):
                raise AssertionError(f"acg_top has no {n}: the handover test cannot run")
        for ln in self.lanes:
            for n in ("adv", "swap", "act_q", "act_chan"):
                if not hasattr(ln, n):
                    raise AssertionError(f"lane has no {n}: the latency probe cannot run")
        self.ho_probe = HoProbe(self.dut, self.lanes, self)
