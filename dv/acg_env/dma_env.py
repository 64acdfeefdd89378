"""pyuvm test base of the results-DMA unit testbench (dv/tb/acg_dma_tb.sv).

DmaTestBase builds the environment: the AXI4 memory (AxiMemWrite: error regions, random
backpressure, delayed out-of-order responses), the register-port master (software), the record
producers (core clock), the bus monitor and one RingScoreboard per ring. Helpers program and
start rings, run a software consumer that reads WR_IDX, checks it and the memory it exposes
and advances RD_IDX, wait for the DMA to go idle, and run the end-of-test checks.
"""

import os

import cocotb
from cocotb.triggers import RisingEdge

from acg_agents.axi_mem import AxiMemWrite
from acg_env.bus_regport import RegPortMaster
from acg_env.dma_monitor import DmaBusMonitor
from acg_env.dma_producer import RecordProducer
from acg_env.dma_regs import DMA_STATUS, RD_IDX, WR_IDX, DmaSoftware, ring_addr
from acg_env.dma_scoreboard import Coverage, RingScoreboard
from acg_env.env_base import AcgTestBase, PERIOD_BUS_PS, PERIOD_CORE_PS

STAGE_BEATS = {"main": 64, "small": 16}
NUM_RINGS = 4


class DmaTestBase(AcgTestBase):
    CLOCKS = {"clk_core": PERIOD_CORE_PS, "clk_bus": PERIOD_BUS_PS}
    CLOCK_OFFSETS = {"clk_bus": 731}
    RESETS = {"rst_core_n": "clk_core", "rst_bus_n": "clk_bus"}
    WATCHDOG_CLOCK = "clk_bus"
    WATCHDOG_CYCLES = 200000
    SEED = 1

    def build_env(self):
        self.cfg = os.environ.get("ACG_CFG", "main")
        self.stage_beats = STAGE_BEATS[self.cfg]
        self.buf_beats = min(32, self.stage_beats)

    # ---- environment -------------------------------------------------------------------
    async def init_inputs(self):
        dut = self.dut
        dut.quiesce.value = 0
        dut.reg_valid.value = 0
        dut.reg_write.value = 0
        dut.reg_addr.value = 0
        dut.reg_wdata.value = 0
        dut.reg_wstrb.value = 0
        dut.rec_valid.value = 0
        dut.rec_last.value = 0
        for r in range(NUM_RINGS):
            getattr(dut, f"rec_data_{r}").value = 0
        for name in ("awready", "wready", "bid", "bresp", "bvalid"):
            getattr(dut, f"m_axi_{name}").value = 0
        self.mon = DmaBusMonitor(dut, dut.clk_bus)
        self.sw_master = RegPortMaster(dut, "reg_", dut.clk_bus, timeout=64,
                                       stamp=lambda: self.mon.cycle + 1)
        self.sw = DmaSoftware(self.sw_master)
        self.prod = RecordProducer(dut, dut.clk_core, self.rng, self.logger)
        self.cov = Coverage()
        self.sb = [RingScoreboard(r, self.prod, self.logger, self.errors, self.cov)
                   for r in range(NUM_RINGS)]
        self.mon.listeners = self.sb
        self.consume_rings = set()
        self.mem_errors_before = []
        self.consumer_task = None
        self.consumer_stop = False
        self.wr_idx_reads = 0

    async def release_resets(self):
        """The cocotbext-axi memory sees a reset only on a reset edge, and the reset is already
        low when the test starts: it is built once the resets are released, and until then
        its inputs to the DMA are held idle."""
        await super().release_resets()
        self.mem = AxiMemWrite(self.dut, "m_axi", self.dut.clk_bus, self.dut.rst_bus_n,
                               seed=self.SEED + 7)

    async def cycles(self, n, clk="clk_bus"):
        for _ in range(n):
            await RisingEdge(getattr(self.dut, clk))

    async def start_ring(self, r, base, size_log2, burst_len=16, burst_tmo=64, irq_count=1,
                         irq_tmo=0, wr_idx=0):
        await self.sw.setup(r, base, size_log2, wr_idx=wr_idx, burst_len=burst_len,
                            burst_tmo=burst_tmo, irq_count=irq_count, irq_tmo=irq_tmo)
        self.sb[r].configure(base, size_log2, wr_idx, burst_len, irq_count, irq_tmo)
        await self.sw.enable(r)

    # ---- software consumer -------------------------------------------------------------
    async def consume_once(self, r):
        sb = self.sb[r]
        val, err, cyc = await self.sw_master.read_stamped(ring_addr(r, WR_IDX))
        if err:
            self.error(f"ring {r}: WR_IDX read answered err")
            return
        self.wr_idx_reads += 1
        pos = sb.observe_wr_idx(val, cyc)
        if pos is None:
            return
        rd = sb.check_memory(self.mem, pos)
        err = await self.sw_master.write(ring_addr(r, RD_IDX), rd)
        if err:
            self.error(f"ring {r}: RD_IDX write answered err")

    async def _consumer(self, period):
        while not self.consumer_stop:
            for r in sorted(self.consume_rings):
                if self.consumer_stop:
                    break
                await self.consume_once(r)
            if not self.consumer_stop:
                await self.cycles(period)

    def start_consumer(self, rings, period=40):
        self.consume_rings = set(rings)
        if self.consumer_task is None:
            self.consumer_stop = False
            self.consumer_task = cocotb.start_soon(self._consumer(period))

    async def stop_consumer(self):
        """Stop the consumer between two of its accesses: a register request is held until
        ready (register port protocol), so the consumer is never cancelled with a request
        open; it finishes the access in progress (and the RD_IDX write that follows its
        WR_IDX read) and ends."""
        if self.consumer_task is not None:
            self.consumer_stop = True
            await self.consumer_task
            self.consumer_task = None

    # ---- waiting -----------------------------------------------------------------------
    async def wait_producer(self, limit=400000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_core)
            if not self.prod.busy():
                return
        self.error("producer did not finish")

    async def wait_idle(self, limit=40000, stable=40):
        """Wait until idle has been high for 'stable' bus cycles."""
        run = 0
        for _ in range(limit):
            await RisingEdge(self.dut.clk_bus)
            run = run + 1 if int(self.dut.idle.value) else 0
            if run >= stable:
                return True
        self.error(f"DMA not idle after {limit} bus cycles")
        return False

    async def wait_state(self, r, state, busy=0, limit=4000):
        for _ in range(limit // 8):
            st = await self.sw.status(r)
            if st.state == state and st.busy == busy:
                return st
            await self.cycles(8)
        self.error(f"ring {r}: state {st.state} busy {st.busy}, waited for {state}/{busy}")
        return st

    # ---- end-of-test checks ------------------------------------------------------------
    def check_cover(self, names):
        """The test's cover points (test plan) must have been hit."""
        miss = self.cov.missing(names)
        if miss:
            self.error(f"cover points not hit: {miss}")
        self.logger.info(f"cover points: {dict(sorted(self.cov.hits.items()))}")

    async def final_checks(self, rings, allow_loss=(), expect_no_drop=()):
        """After the DMA is idle: counters, WR_IDX, memory, events and accounting."""
        await self.stop_consumer()
        for r in rings:
            sb = self.sb[r]
            cnt = await self.sw.counters(r)
            val, err, cyc = await self.sw_master.read_stamped(ring_addr(r, WR_IDX))
            pos = sb.observe_wr_idx(val, cyc)
            if pos is not None and pos != sb.commit_pos:
                self.error(f"ring {r}: final WR_IDX at position {pos}, committed up to "
                           f"{sb.commit_pos}")
            if pos is not None and sb.stop_cycle is None:
                sb.check_memory(self.mem, pos)
            if cnt["commit"] != sb.committed:
                self.error(f"ring {r}: COMMIT {cnt['commit']}, scoreboard {sb.committed}")
            total = cnt["commit"] + cnt["drop_stage"] + cnt["drop_ring"] + sb.lost
            if total != sb.presented():
                self.error(f"ring {r}: {sb.presented()} records presented, committed "
                           f"{cnt['commit']} + dropped at staging {cnt['drop_stage']} + at the "
                           f"ring {cnt['drop_ring']} + lost in errored bursts {sb.lost}")
            if sb.lost and r not in allow_loss:
                self.error(f"ring {r}: {sb.lost} records lost without an error on the ring")
            if r in expect_no_drop and (cnt["drop_stage"] or cnt["drop_ring"]):
                self.error(f"ring {r}: drops {cnt} where none may occur")
            pred = sb.thresh_finish(self.mon.cycle)
            seen = [c for rr, c in self.mon.thresh_evts if rr == r]
            if pred != seen:
                self.error(f"ring {r}: threshold events at {seen[:8]}... ({len(seen)}), "
                           f"predicted {pred[:8]}... ({len(pred)})")
            seen_err = [c for rr, c in self.mon.err_evts if rr == r]
            if seen_err != sb.err_cycles:
                self.error(f"ring {r}: error events at {seen_err}, predicted {sb.err_cycles}")
            self.logger.info(f"ring {r}: {sb.presented()} records, {cnt['commit']} committed, "
                             f"drops staging {cnt['drop_stage']} ring {cnt['drop_ring']}, "
                             f"lost {sb.lost}, {len(seen)} threshold events, "
                             f"{len([b for b in sb.bursts])} bursts")
        st = await self.sw.rd(DMA_STATUS)
        if not st & 1:
            self.error(f"DMA_STATUS 0x{st:08x}: IDLE low at the end")
        for e in self.mon.errors + self.mem.errors + self.mem_errors_before:
            self.error(e)
        aw, wl, b = (int(self.dut.chk_axi_aw_cnt.value), int(self.dut.chk_axi_wlast_cnt.value),
                     int(self.dut.chk_axi_b_cnt.value))
        if not aw == wl == b == len(self.mon.bursts):
            self.error(f"AXI handshakes at the end: AW {aw}, last W {wl}, B {b}, monitor "
                       f"{len(self.mon.bursts)}")
        if self.mem.outstanding():
            self.error(f"{self.mem.outstanding()} responses still held by the memory")
