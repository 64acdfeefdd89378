"""Top-level sample-path environment (dv/tb/acg_tb_top.sv): clocks and resets of the three
domains, the RF agent on the RF ports, the AXI4-Lite register agent, and a monitor of the
words arriving at the sample buffer's write ports through the hierarchy:
  dut.u_top.fe_word_valid[p]  (acg_top net, NUM_PORTS bits, core clock)
  dut.u_top.fe_word           (acg_pkg::acg_sword_t [NUM_PORTS-1:0], element p at bits
                               [129 p +: 129]: smp [128:65], ttag [64:1], disc [0])
The sample buffer never back-pressures (wr_ready_o is always 1), so every cycle with
fe_word_valid[p] high transfers one word.

Simulation cost: the probes and waits of the top-level environments wake the Python side only
where something happens (ClockTimes below): a monitor sleeps on a value change of the signals
that start its activity and samples every cycle only while they are active; a wait of n cycles
is one timer and one edge. The cycle numbers come from the clocks' edge times, so they are the
counts a per-cycle loop would keep.

Time references: the top level releases each domain's reset through acg_reset_sync, two
clock edges after the reset input; the time base count sampled at RF-monitor edge c is
therefore c - TOP_RESET_SYNC_EDGES (fe.rst section 13 applied to the synchronized reset).
"""

import cocotb
import pyuvm
from cocotb.triggers import First, ReadOnly, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

from acg_agents.axi_lite import AxiLiteAgent
from acg_agents.rf_driver import RfBurst, RfBus
from acg_agents.rf_monitor import RfAgent
from acg_env.env_base import PERIOD_BUS_PS, PERIOD_CORE_PS, PERIOD_SAMPLE_PS, AcgTestBase
from acg_model import cfg as acg_cfg
from acg_model.smp import SWord

TOP_RESET_SYNC_EDGES = 2
SWORD_BITS = 129


def now_ps():
    return int(round(get_sim_time("ps")))


# The running top-level test (set when its clocks start), for probes built without it.
_CURRENT = []


class ClockTimes:
    """Edge times of a free-running test clock (AcgTestBase.start_clocks: rising edges at
    clock_t0[name] + k * period, falling edges half a period later). test: the running test
    (None: the top-level test whose clocks started last)."""

    def __init__(self, test, name):
        test = test or _CURRENT[-1]
        self.sig = getattr(test.dut, name)
        self.period = int(test.CLOCKS[name])
        # integer ps: the cycle numbers derived from it are ints, as a per-cycle count's are
        self.t0 = int(round(test.clock_t0[name]))

    def _index(self, t, fall):
        """Edges (rising, or falling with fall) at or before t, counted from the first."""
        t0 = self.t0 + (self.period // 2 if fall else 0)
        return 0 if t < t0 else (t - t0) // self.period + 1

    def edges(self, t_from, t_to, fall=False):
        """Edges in (t_from, t_to]."""
        return self._index(t_to, fall) - self._index(t_from, fall)

    def is_edge(self, t, fall=False):
        t0 = self.t0 + (self.period // 2 if fall else 0)
        return t >= t0 and (t - t0) % self.period == 0

    async def cycles(self, n):
        """Return at the n-th rising edge after now, as n awaits of RisingEdge would: a timer
        to half a period before that edge, then the edge (two callbacks)."""
        if n <= 0:
            return
        t = now_ps()
        first = self.t0 if t < self.t0 else self.t0 + ((t - self.t0) // self.period + 1) * \
            self.period
        wait = first + (n - 1) * self.period - self.period // 2 - t
        if wait > 0:
            await Timer(wait, unit="ps")
        await RisingEdge(self.sig)


async def sleep_until_change(signals):
    """Wait for a value change of any of the signals (one callback each)."""
    await First(*[ValueChange(s) for s in signals])


async def to_sample_point(clk):
    """After a wake-up on a value change at time t: the read-only phase of t when t is a
    rising edge of clk (a per-cycle monitor samples there too), else of the next rising
    edge."""
    if not clk.is_edge(now_ps()):
        await RisingEdge(clk.sig)
    await ReadOnly()


class TimerWatchdog:
    """env_base.Watchdog as one timer: fails the test when 'cycles' periods of a free-running
    clock pass before stop() is called (the edge-counting watchdog wakes every cycle)."""

    def __init__(self, period_ps, cycles, name="watchdog"):
        self.period = period_ps
        self.cycles = cycles
        self.name = name
        self.expired = False
        self._task = None

    async def _run(self):
        await Timer(self.cycles * self.period, unit="ps")
        self.expired = True
        raise AssertionError(f"{self.name}: test not finished within {self.cycles} cycles")

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None and not self._task.done():
            self._task.cancel()


class SbufWriteMonitor(pyuvm.uvm_monitor):
    """Words on the sample buffer's write ports: per port a list of (SWord, ps)."""

    def build_phase(self):
        self.dut = cocotb.top
        self.np = acg_cfg.current()[1]["num_ports"]
        self.words = [[] for _ in range(self.np)]

    async def run_phase(self):
        top = self.dut.u_top
        clk = self.dut.clk_core
        await RisingEdge(clk)
        await ReadOnly()
        clk_t = ClockTimes(self.parent, "clk_core")
        while True:
            v = int(top.fe_word_valid.value)
            if not v:
                # no word in this cycle: sleep until a valid bit rises
                await sleep_until_change([top.fe_word_valid])
                await to_sample_point(clk_t)
                continue
            allw = int(top.fe_word.value)
            for p in range(self.np):
                if (v >> p) & 1:
                    w = (allw >> (SWORD_BITS * p)) & ((1 << SWORD_BITS) - 1)
                    self.words[p].append((SWord.unpack(w), get_sim_time("ps")))
            await RisingEdge(clk)
            await ReadOnly()


class TopSmpTestBase(AcgTestBase):
    """Clocks, resets and agents of the top-level sample-path test."""

    CLOCKS = {"clk_smp": PERIOD_SAMPLE_PS, "clk_core": PERIOD_CORE_PS, "clk_bus": PERIOD_BUS_PS}
    CLOCK_OFFSETS = {"clk_core": 611, "clk_bus": 1303}
    RESETS = {"rst_smp_n": "clk_smp", "rst_core_n": "clk_core", "rst_bus_n": "clk_bus"}
    WATCHDOG_CLOCK = "clk_smp"

    def build_env(self):
        self.cfg_name, self.cfg = acg_cfg.current()
        self.np = self.cfg["num_ports"]
        d = self.dut
        self.rf = RfAgent("rf", self)
        self.rf.bus = RfBus(d.clk_smp, d.rf_valid, d.rf_i, d.rf_q, self.np)
        self.rf.rst_n = d.rst_smp_n
        self.rf.seed = self.SEED
        self.wmon = SbufWriteMonitor("wmon", self)

    async def init_inputs(self):
        d = self.dut
        d.test_mode.value = 0
        d.rf_valid.value = 0
        d.rf_i.value = 0
        d.rf_q.value = 0
        d.time_capture.value = 0
        d.qreqn.value = 1
        d.m_axi_awready.value = 1
        d.m_axi_wready.value = 1
        d.m_axi_bvalid.value = 0
        d.m_axi_bid.value = 0
        d.m_axi_bresp.value = 0
        self.axil = AxiLiteAgent(d, "s_axil", d.clk_bus, d.rst_bus_n, seed=self.SEED)

    async def release_resets(self):
        """Release the resets, then wait until every domain's synchronized reset has been
        released (acg_reset_sync, two edges) before the first AXI4-Lite access: an access
        offered in those cycles is not answered (see the report of this test)."""
        await super().release_resets()
        for clk in ("clk_smp", "clk_core", "clk_bus"):
            for _ in range(4):
                await RisingEdge(getattr(self.dut, clk))

    async def wr(self, addr, val):
        resp = await self.axil.write32(addr, val)
        if resp != 0:
            self.error(f"AXI write 0x{addr:05x} = 0x{val:08x}: resp {resp}")
        return resp

    async def rd(self, addr):
        val, resp = await self.axil.read32(addr)
        if resp != 0:
            self.error(f"AXI read 0x{addr:05x}: resp {resp}")
        return val

    def start_clocks(self):
        super().start_clocks()
        _CURRENT.append(self)

    async def run_phase(self):
        """AcgTestBase.run_phase with the watchdog of TimerWatchdog (the same limit of
        WATCHDOG_CYCLES cycles of WATCHDOG_CLOCK, the clocks running free from start_clocks)."""
        self.raise_objection()
        await self.assert_resets()
        await self.init_inputs()
        # The resets are low before the first clock edge, so that no assertion samples the
        # random initial state.
        await Timer(100, unit="ps")
        self.start_clocks()
        clk = self.WATCHDOG_CLOCK or next(iter(self.CLOCKS))
        dog = TimerWatchdog(self.CLOCKS[clk], self.WATCHDOG_CYCLES,
                            f"{type(self).__name__} watchdog").start()
        await self.release_resets()
        await self.body()
        dog.stop()
        self.drop_objection()

    def clk(self, name):
        """ClockTimes of test clock 'name' (the clocks run from start_clocks on)."""
        cache = self.__dict__.setdefault("_clock_times", {})
        if name not in cache:
            cache[name] = ClockTimes(self, name)
        return cache[name]

    async def cycles(self, name, n):
        """n rising edges of test clock 'name'."""
        await self.clk(name).cycles(n)

    def send(self, port, sig, valid=None):
        self.rf.drv.push(RfBurst("b", port, sig.i_code, sig.q_code, valid))

    async def drain_driver(self, extra=0):
        """Until the RF driver has sent every queued sample, then 'extra' sample cycles. The
        driver sends at most one sample a cycle per port: the samples a port has left are
        cycles that must pass before it is idle, waited in one go."""
        drv = self.rf.drv
        while not drv.idle():
            left = max(sum(len(b) for b in q) - drv.pos[p] if q else 0
                       for p, q in enumerate(drv.queues))
            await self.cycles("clk_smp", max(1, left))
        await self.cycles("clk_smp", extra)
