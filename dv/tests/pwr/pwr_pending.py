"""work_pending with a job pending (power chapter, Quiesce: ``work_pending`` is a core flop, the
OR of the channels' RUN flags, both ``busy_o`` and the job queue's ``pending_o``; a pending job
keeps QACTIVE high but does not hold off ``quiesce_done``, which falls when a job runs), on
the played units of pwr_seq with no channel in RUN:
1. with every input low, WORK_PENDING (PWR_STATUS [6]) and work_pending_o are 0;
2. jobq_pending_i alone, held and then toggled at random: work_pending_o in every cycle equals
   jobq_pending_i of the cycle before (one flop), WORK_PENDING reads 1 while it is held and 0
   after it fell;
3. quiesce with jobq_pending_i high and no job running: park_o, then QUIESCE_DONE once the
   scheduler is parked, with WORK_PENDING also 1 (PWR_STATUS: PARKED, QUIESCE, QUIESCE_DONE,
   WORK_PENDING); jobq_pending_i falling and rising again while quiesced leaves
   quiesce_done_o high; jobq_busy_i high (a job runs) drops it, and it rises again once the
   job is gone;
4. the same quiesce with jobq_busy_i high from the start: no QUIESCE_DONE until it falls.
The quiesce ends each time with the release of park_o (no channel runs, so no propagate
request)."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from acg_env.env_base import PERIOD_CORE_PS, AcgTestBase, RegPortMaster
from acg_model import cfg as acg_cfg

BASE = 0x61000
R_STATUS = 0x00C
ST_PARKED, ST_QUIESCE, ST_QDONE, ST_WORK = 1 << 3, 1 << 4, 1 << 5, 1 << 6
SIDX_MASK = (1 << 48) - 1
WSTAT_W = 1 + 48
PARK_DELAY = 40  # cycles from park_o to parked_i (the played scheduler)
DONE_BOUND = 8  # cycles from parked_i to quiesce_done_o (two flops of the core's decision)
INPUTS = ("quiesce_req_i", "parked_i", "done_i", "wstat_i", "trk_busy_i", "jobq_busy_i",
          "jobq_pending_i", "acq_busy_i", "run_i", "prop_ready_i", "prop_busy_i",
          "prop_err_i")


@pyuvm.test()
class PwrPending(AcgTestBase):
    CLOCKS = {"clk_i": PERIOD_CORE_PS}
    RESETS = {"rst_ni": "clk_i"}
    SEED = 8103
    WATCHDOG_CYCLES = 40000

    def build_env(self):
        self.cfg_name, self.hw = acg_cfg.current()
        self.reg = RegPortMaster(self.dut, "reg", self.dut.clk_i)
        self.cycle = 0
        self.wr = 1 << 20  # write index of every band
        self.park_cnt = 0
        self.pend_in = 0  # jobq_pending_i as driven this cycle
        self.track = False  # check work_pending_o against last cycle's input
        self.track_cycles = 0
        self.prev_in = None

    async def init_inputs(self):
        self.reg.idle()
        for s in INPUTS:
            getattr(self.dut, s).value = 0

    async def loop(self):
        """The played scheduler (parked_i PARK_DELAY cycles after park_o) and band writers
        (8 samples every 2 cycles); the one-flop check of work_pending_o."""
        d = self.dut
        while True:
            await RisingEdge(d.clk_i)
            self.cycle += 1
            if self.cycle % 2 == 0:
                self.wr += 8
            wst = 0
            for b in range(self.hw["num_ports"]):
                wst |= (1 | ((self.wr & SIDX_MASK) << 1)) << (WSTAT_W * b)
            d.wstat_i.value = wst
            d.parked_i.value = int(self.park_cnt >= PARK_DELAY)
            await ReadOnly()
            park = int(d.park_o.value)
            self.park_cnt = self.park_cnt + 1 if park else 0
            wp = int(d.work_pending_o.value)
            if self.track and self.prev_in is not None:
                self.track_cycles += 1
                if wp != self.prev_in:
                    self.error(f"cycle {self.cycle}: work_pending_o {wp}, jobq_pending_i was "
                               f"{self.prev_in} in the cycle before (other inputs low)")
            self.prev_in = int(d.jobq_pending_i.value)

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk_i)

    async def status(self):
        v, err = await self.reg.read(BASE + R_STATUS)
        if err:
            self.error("PWR_STATUS read answered err")
        return v

    async def expect_status(self, want, mask, what):
        v = await self.status()
        if v & mask != want:
            self.error(f"{what}: PWR_STATUS 0x{v:08x}, expected 0x{want:02x} in mask "
                       f"0x{mask:02x}")
        return v

    async def set_input(self, name, v):
        """Drive an input just after a rising edge (sampled at the next one)."""
        await RisingEdge(self.dut.clk_i)
        getattr(self.dut, name).value = v

    async def wait_for(self, cond, limit, what):
        for n in range(limit):
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            if cond():
                return n + 1
        self.error(f"{what} not within {limit} cycles")
        return None

    async def steady(self, name, want, cycles, what):
        """An output holds 'want' in every one of 'cycles' cycles."""
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            if int(getattr(self.dut, name).value) != want:
                self.error(f"{what}: {name} {int(getattr(self.dut, name).value)}, {want} "
                           f"expected")
                return

    async def quiesce_on(self):
        d = self.dut
        await self.set_input("quiesce_req_i", 1)
        if await self.wait_for(lambda: int(d.park_o.value), 10, "park_o after the quiesce "
                               "request") is None:
            return False
        return await self.wait_for(lambda: int(d.parked_i.value), PARK_DELAY + 4,
                                   "parked_i") is not None

    async def quiesce_off(self):
        d = self.dut
        await self.set_input("quiesce_req_i", 0)
        await self.wait_for(lambda: not int(d.quiesce_done_o.value), 10,
                            "quiesce_done_o fall after the request fell")
        await self.wait_for(lambda: not int(d.park_o.value), 400, "release of park_o")
        if int(d.prop_valid_o.value):
            self.error("propagate request with no channel in RUN")

    async def body(self):
        d = self.dut
        rng = self.rng
        cocotb.start_soon(self.loop())
        await self.cycles(10)
        # 1. idle
        await self.steady("work_pending_o", 0, 20, "every input low")
        await self.expect_status(0, ST_WORK, "every input low")
        # 2. jobq_pending_i alone: held, then random
        self.track = True
        await self.set_input("jobq_pending_i", 1)
        await self.cycles(100)
        await self.expect_status(ST_WORK, ST_WORK | ST_QUIESCE | ST_QDONE,
                                 "jobq_pending_i high")
        await self.set_input("jobq_pending_i", 0)
        await self.cycles(20)
        await self.expect_status(0, ST_WORK, "jobq_pending_i fallen")
        for _ in range(300):
            await self.set_input("jobq_pending_i", int(rng.random() < 0.5))
        await self.set_input("jobq_pending_i", 0)
        await self.cycles(4)
        self.track = False
        if self.track_cycles < 400:
            self.error(f"work_pending_o compared in only {self.track_cycles} cycles")
        # 3. quiesce with a job pending: accepted; the pending job does not hold it off
        await self.set_input("jobq_pending_i", 1)
        if await self.quiesce_on():
            n = await self.wait_for(lambda: int(d.quiesce_done_o.value), DONE_BOUND,
                                    "quiesce_done_o with a job pending and none running")
            if n is not None:
                await self.expect_status(ST_PARKED | ST_QUIESCE | ST_QDONE | ST_WORK, 0x78,
                                         "quiesced with a job pending")
                await self.set_input("jobq_pending_i", 0)
                await self.steady("quiesce_done_o", 1, 30, "jobq_pending_i fallen while "
                                  "quiesced")
                await self.expect_status(ST_PARKED | ST_QUIESCE | ST_QDONE, 0x78,
                                         "quiesced, nothing pending")
                await self.set_input("jobq_pending_i", 1)
                await self.steady("quiesce_done_o", 1, 30, "jobq_pending_i risen while "
                                  "quiesced")
                await self.set_input("jobq_busy_i", 1)
                await self.wait_for(lambda: not int(d.quiesce_done_o.value), 4,
                                    "quiesce_done_o fall when a job runs")
                await self.steady("quiesce_done_o", 0, 30, "a job running while quiesced")
                await self.set_input("jobq_busy_i", 0)
                await self.wait_for(lambda: int(d.quiesce_done_o.value), DONE_BOUND,
                                    "quiesce_done_o once the job is gone")
        await self.quiesce_off()
        await self.set_input("jobq_pending_i", 0)
        await self.cycles(10)
        # 4. a running job holds off quiesce_done
        await self.set_input("jobq_busy_i", 1)
        if await self.quiesce_on():
            await self.steady("quiesce_done_o", 0, 60, "a job running")
            await self.expect_status(ST_PARKED | ST_QUIESCE | ST_WORK, 0x78,
                                     "quiesce with a job running")
            await self.set_input("jobq_busy_i", 0)
            await self.wait_for(lambda: int(d.quiesce_done_o.value), DONE_BOUND,
                                "quiesce_done_o after the job")
        await self.quiesce_off()
        await self.cycles(10)
        await self.expect_status(0, 0x7F, "after the quiesces")
        self.logger.info(f"PWR_PENDING cfg={self.cfg_name}: work_pending_o compared with "
                         f"jobq_pending_i in {self.track_cycles} cycles")
