"""Top level, CG_EN.DMA cleared with records in flight (cp_dma_gate_deferred) and records
presented to the DMA's closed gates (cp_dma_gate_wake).

Two channels track short-code satellites (ring 0, one 8-beat burst per record). Checked against
the power chapter (Clock gates, DMA gate) and the register map (CG_EN, CG_STATUS):
1. Once both channels have closed a few epochs the memory holds every B response and the
   test waits until bursts of ring 0 are outstanding and two more records per channel have
   been presented (records in flight by construction). CG_EN.DMA = 0 is written then: the
   DMA is not idle, so for the next HOLD_CYC bus cycles both of its gates stay open (every
   edge of the gated bus and core clocks seen), CG_STATUS reads 3, and a DMA register access
   answers SLVERR (the rule follows the CG_EN bit);
2. the responses are released with CG_EN.DMA still 0 and the stream runs to its end: the
   gates close whenever the DMA is idle between records and every later record opens them
   again (closes and record wake-ups counted on the gate enables, at least MIN_WAKES of
   each); the enables are never low while a record beat is presented or a burst is
   outstanding (the design's assertions check that cycle by cycle);
3. after the stream, with the DMA idle: CG_STATUS reads 0 and over GATED_CYC cycles the gated
   bus and core clocks show no edge;
4. CG_EN.DMA = 1 again: every epoch the channels closed (EPOCH_CNT) is a record in ring 0,
   REC_CNT equals the records, no drop (DROP 0), no error or record-drop interrupt, and every
   record is bit-exact against dv/acg_model/top.py (no gap: the gate changes no result).
Prints TOP_PWR_MEAS: the gate closes and record wake-ups, the gates' close latency after the
DMA went idle."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from acg_env import top_pwr_stim as ps
from acg_env.top_pwr_env import CG_ALL, CG_EN, CGB_DMA, DMA_STATUS, GATED_RESP, TopPwrTestBase
from acg_env.top_trk_env import RING0, R_WR_IDX
from acg_model import top as tm

CHANS = [1, 5]
CLEAR_AT = 4  # epochs closed by both channels before the responses are held
IN_FLIGHT = 2  # further records per channel presented with every response held
HOLD_CYC = 300  # bus cycles the gates must stay open after the clear with bursts outstanding
GATED_CYC = 64  # bus cycles of the idle window in which the gated clocks must show no edge
MIN_WAKES = 3
N_EPOCHS = {"main": 36, "small": 36}
CG_STATUS = 0x0002C
CG_NO_DMA = CG_ALL & ~(1 << CGB_DMA)


class GateMonitor:
    """Bus-cycle view of the DMA's gate enables (read-only probes of acg_top): the bus-side
    enable (cg_en bit CGB_DMA), the core-side enable (cg_dma_core, sampled on the bus clock),
    counting closes (bus-side enable falling) and wake-ups (bus-side enable rising while the
    CG_EN.DMA register bit is 0)."""

    def __init__(self, dut):
        top = dut.u_top
        try:
            self.bus_en = top.cg_en
            self.core_en = top.cg_dma_core
            self.reg_en = top.u_regs.cg_en_bus
        except AttributeError as exc:
            raise AssertionError(f"DMA gate probe: net not found below u_top ({exc})") from exc
        self.dut = dut
        self.closes = 0
        self.wakes = 0
        self.closed_cycles = 0
        self.last = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk_bus)
            await ReadOnly()
            try:
                en = (int(self.bus_en.value) >> CGB_DMA) & 1
                reg = (int(self.reg_en.value) >> CGB_DMA) & 1
            except ValueError:
                continue
            if self.last == 1 and en == 0:
                self.closes += 1
            if self.last == 0 and en == 1 and reg == 0:
                self.wakes += 1
            if en == 0:
                self.closed_cycles += 1
            self.last = en


@pyuvm.test()
class TopPwrCgDma(TopPwrTestBase):
    SEED = 7801

    async def count_edges(self, n):
        """Edges passed by the DMA's gated bus and core clocks over n cycles of each free
        clock: a gate output high just after its free clock's rising edge is an edge."""
        top = self.dut.u_top
        out = {}
        for clk, name in (("clk_bus", "clk_dma_bus_g"), ("clk_core", "clk_dma_core_g")):
            highs = 0
            for _ in range(n):
                await RisingEdge(getattr(self.dut, clk))
                await Timer(100, unit="ps")
                highs += int(getattr(top, name).value) & 1
            out[name] = highs
        return out

    async def stable_epochs(self, gap=6000, rounds=20):
        """Poll EPOCH_CNT (channel windows, never gated) until no epoch closes for gap core
        cycles."""
        last = None
        for _ in range(rounds):
            v = await self.epoch_cnts()
            if v == last:
                return v
            last = v
            for _ in range(gap):
                await RisingEdge(self.dut.clk_core)
        self.error(f"epoch counts still changing: {last}")
        return last

    async def body(self):
        self.require_tracking()
        cfg = self.cfg
        run = ps.ShortCodeRun(self.cfg_name, cfg, CHANS, N_EPOCHS[self.cfg_name], seed=91,
                              doppler=(900.0, -1700.0), cn0=66.0)
        await self.start_short_run(run)
        await self.wait_all_epochs(CLEAR_AT)
        # 1. records in flight: every response held, bursts outstanding, records presented
        self.mem.block(aw=False, w=False, b=True)
        cnt = await self.epoch_cnts()
        for c in CHANS:
            await self.wait_epoch_cnt(c, cnt[c] + IN_FLIGHT)
        n_held = self.mem.outstanding()
        if n_held == 0:
            self.error("no ring-0 burst outstanding with the responses held: the case is not "
                       "reached")
        mon = GateMonitor(self.dut)
        await self.wr(CG_EN, CG_NO_DMA)
        edges = await self.count_edges(HOLD_CYC)
        for name, k in edges.items():
            if k != HOLD_CYC:
                self.error(f"CG_EN.DMA = 0 with {n_held} bursts outstanding: {name} passed "
                           f"{k} of {HOLD_CYC} edges (the gate must stay open until idle)")
        st = await self.rd(CG_STATUS)
        if st != 3:
            self.error(f"CG_STATUS 0x{st:08x} with bursts outstanding, 3 expected (both DMA "
                       f"gates open)")
        _, resp = await self.axil.read32(RING0 + R_WR_IDX)
        if resp != GATED_RESP:
            self.error(f"ring 0 WR_IDX read with CG_EN.DMA = 0: resp {resp}, {GATED_RESP} "
                       f"expected")
        deferred = int(mon.closes == 0 and all(k == HOLD_CYC for k in edges.values()))
        # 2. responses released, the stream runs on with CG_EN.DMA = 0
        self.mem.unblock()
        await self.drain_driver(40)
        final = await self.stable_epochs()
        # 3. idle: the gates closed, no edge
        for _ in range(200):
            await RisingEdge(self.dut.clk_bus)
        st = await self.rd(CG_STATUS)
        if st != 0:
            self.error(f"CG_STATUS 0x{st:08x} with the DMA idle and CG_EN.DMA = 0, 0 expected")
        edges = await self.count_edges(GATED_CYC)
        for name, k in edges.items():
            if k:
                self.error(f"idle DMA with CG_EN.DMA = 0: {name} passed {k} edges in "
                           f"{GATED_CYC} cycles, none expected")
        closes, wakes = mon.closes, mon.wakes
        mon.task.kill()
        if closes < MIN_WAKES or wakes < MIN_WAKES:
            self.error(f"gate closes {closes}, record wake-ups {wakes} while tracking with "
                       f"CG_EN.DMA = 0: at least {MIN_WAKES} of each expected (a record "
                       f"every epoch, the DMA idle between them)")
        # 4. clocked again: every record written, committed and bit-exact
        await self.wr(CG_EN, CG_ALL)
        if not (await self.rd(DMA_STATUS)) & 1:
            self.error("DMA_STATUS not idle after the stream")
        got, wr = await self.read_ring0()
        by = self.split_by_chan(got)
        for c in CHANS:
            if len(by.get(c, [])) != final[c]:
                self.error(f"channel {c}: EPOCH_CNT {final[c]}, {len(by.get(c, []))} records "
                           f"in ring 0 (records lost to the DMA's gate)")
        await self.check_commit_counts(len(got))
        exp = run.expected(self.hw)
        nxt = self.check_records(exp, got, {c: max(1, len(v) - 3) for c, v in exp.items()})
        for s in run.setups:
            await self.check_chan_counts(s.chan, nxt[s.chan], exp[s.chan])
        if not deferred:
            self.error("cover point cp_dma_gate_deferred not reached")
        self.logger.info(f"cover points: cp_dma_gate_deferred {deferred} cp_dma_gate_wake "
                         f"{wakes}")
        self.logger.info(f"TOP_PWR_MEAS cg_dma {self.cfg_name}: CG_EN.DMA cleared with "
                         f"{n_held} bursts outstanding, gates open for {HOLD_CYC} cycles "
                         f"until released; then {closes} closes and {wakes} record wake-ups, "
                         f"{mon.closed_cycles} bus cycles closed; {len(got)} records "
                         f"bit-exact (WR_IDX 0x{wr:x})")
        self.check_sent(0, run.sig)
