"""pyuvm test base with a cocotb clock and reset base shared by the unit and top-level tests.

AcgTestBase starts the clocks named in CLOCKS (DUT signal name -> period in ps), holds every
reset in RESETS (reset signal name -> clock signal name) low for RESET_CYCLES cycles of its
clock, releases the resets on their own clock's falling edge, runs the subclass's body() and
fails if body() has not returned within WATCHDOG_CYCLES cycles of WATCHDOG_CLOCK. Errors
collected by scoreboards (self.errors) fail the test in check_phase. Each test class sets a
fixed SEED; the random initial state of the design comes from Verilator's
+verilator+rand+reset+2 (set by the runner).
"""

import cocotb
import numpy as np
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Lock, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

import acg_seed

# Test clock periods (timescale 1ps/1ps).
PERIOD_SAMPLE_PS = 12220
PERIOD_CORE_PS = 2444
PERIOD_BUS_PS = 2500


class Watchdog:
    """Fails the test when 'cycles' rising edges of clk pass before stop() is called."""

    def __init__(self, clk, cycles, name="watchdog"):
        self.clk = clk
        self.cycles = cycles
        self.name = name
        self.expired = False
        self._task = None

    async def _run(self):
        for _ in range(self.cycles):
            await RisingEdge(self.clk)
        self.expired = True
        raise AssertionError(f"{self.name}: test not finished within {self.cycles} cycles")

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None and not self._task.done():
            self._task.cancel()


class AcgTestBase(pyuvm.uvm_test):
    """Clock/reset base for one test; subclasses implement build_env() and body()."""

    CLOCKS = {}
    CLOCK_OFFSETS = {}
    RESETS = {}
    RESET_CYCLES = 8
    WATCHDOG_CLOCK = None
    WATCHDOG_CYCLES = 100000
    SEED = 1

    def build_phase(self):
        self.dut = cocotb.top
        self.errors = []
        self.rng = np.random.default_rng(acg_seed.seed(self.SEED))
        self.build_env()

    def build_env(self):
        """Create agents and scoreboards (subclass hook)."""

    def error(self, msg):
        """Record a mismatch; the test fails in check_phase. The first ones are logged."""
        if len(self.errors) < 20:
            self.logger.error(msg)
        self.errors.append(msg)

    def start_clocks(self):
        """Start every clock; a clock named in CLOCK_OFFSETS starts that many ps later (its
        rising edges are then at offset + k * period), so that clocks of related periods do
        not have coincident edges."""
        self.clocks = {}
        self.clock_t0 = {}
        now = get_sim_time("ps")
        for name, period in self.CLOCKS.items():
            self.clocks[name] = Clock(getattr(self.dut, name), period, unit="ps")
            offset = self.CLOCK_OFFSETS.get(name, 0)
            self.clock_t0[name] = now + offset
            if offset:
                getattr(self.dut, name).value = 0
                cocotb.start_soon(self._late_start(name, offset))
            else:
                self.clocks[name].start()

    async def _late_start(self, name, offset):
        await Timer(offset, unit="ps")
        self.clocks[name].start()

    def edge_count(self, name, t0_ps, t1_ps):
        """Rising edges of clock 'name' in the interval (t0_ps, t1_ps] (clock never stopped;
        its rising edges are at its start time + k * period)."""
        period = self.CLOCKS[name]
        off = self.clock_t0[name]
        return (t1_ps - off) // period - (t0_ps - off) // period

    async def assert_resets(self):
        """Drive every reset high, then low (asynchronous assertion): the falling edge makes
        every asynchronously reset flop leave its random initial value at once, before any
        clock edge. A wrapper with a reset gate (rst_arm, low from time 0) is armed once the
        resets are low."""
        for rst in self.RESETS:
            getattr(self.dut, rst).value = 1
        await Timer(1, unit="ps")
        for rst in self.RESETS:
            getattr(self.dut, rst).value = 0
        try:
            arm = self.dut.rst_arm
        except AttributeError:
            return
        await Timer(10, unit="ps")
        arm.value = 1

    async def release_resets(self):
        """Release each reset on its clock's falling edge after RESET_CYCLES cycles."""
        for rst, clk in self.RESETS.items():
            clk_h = getattr(self.dut, clk)
            for _ in range(self.RESET_CYCLES):
                await RisingEdge(clk_h)
            await FallingEdge(clk_h)
            getattr(self.dut, rst).value = 1

    async def init_inputs(self):
        """Drive the DUT inputs to their idle values before reset release (subclass hook)."""

    async def body(self):
        """Stimulus and checks (subclass hook)."""

    async def run_phase(self):
        self.raise_objection()
        await self.assert_resets()
        await self.init_inputs()
        # The resets are low before the first clock edge, so that no assertion samples the
        # random initial state.
        await Timer(100, unit="ps")
        self.start_clocks()
        wd_clk = getattr(self.dut, self.WATCHDOG_CLOCK or next(iter(self.CLOCKS)))
        dog = Watchdog(wd_clk, self.WATCHDOG_CYCLES, f"{type(self).__name__} watchdog").start()
        await self.release_resets()
        await self.body()
        dog.stop()
        self.drop_objection()

    def check_phase(self):
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


class RegPortMaster:
    """Requester on one register port (acg_pkg register-port protocol) with flat signals
    <prefix>_valid/_write/_addr/_wdata/_wstrb/_ready/_rdata/_err.

    The request is driven just after a rising edge and held until the cycle in which ready is
    seen high; valid drops after the edge that ends that cycle. For each access the sim time
    (ps) of the edge that ends the ready cycle is kept in last_ready_edge_ps, and the number of
    cycles from the first cycle of the request to the ready cycle in last_wait."""

    def __init__(self, dut, prefix, clk, limit=64):
        self.clk = clk
        self.limit = limit
        self.sig = {n: getattr(dut, f"{prefix}_{n}") for n in
                    ("valid", "write", "addr", "wdata", "wstrb", "ready", "rdata", "err")}
        self.last_ready_edge_ps = None
        self.last_wait = None
        self.lock = None

    def idle(self):
        self.sig["valid"].value = 0
        self.sig["write"].value = 0
        self.sig["addr"].value = 0
        self.sig["wdata"].value = 0
        self.sig["wstrb"].value = 0

    async def access(self, addr, write, wdata=0, wstrb=0xF):
        """One access; returns (rdata, err)."""
        if self.lock is None:
            self.lock = Lock()
        async with self.lock:
            await RisingEdge(self.clk)
            self.sig["valid"].value = 1
            self.sig["write"].value = int(write)
            self.sig["addr"].value = addr
            self.sig["wdata"].value = wdata & 0xFFFFFFFF
            self.sig["wstrb"].value = wstrb
            for k in range(self.limit):
                await RisingEdge(self.clk)
                await ReadOnly()
                if int(self.sig["ready"].value):
                    rdata = int(self.sig["rdata"].value)
                    err = int(self.sig["err"].value)
                    self.last_wait = k + 1
                    break
            else:
                raise AssertionError(f"register port: no ready within {self.limit} cycles "
                                     f"(addr 0x{addr:05x})")
            await RisingEdge(self.clk)
            self.last_ready_edge_ps = get_sim_time("ps")
            self.sig["valid"].value = 0
            return rdata, err

    async def write(self, addr, data, wstrb=0xF):
        return (await self.access(addr, True, data, wstrb))[1]

    async def read(self, addr):
        return await self.access(addr, False)
