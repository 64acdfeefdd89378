"""Lane idle gating (power chapter, Lane idle gating): stages 2 .. 5 of the lane run on a
clock gated by the lane's own words. GPS L1 C/A channels with the tracking finger set run in
interleaved slots with epoch boundaries (random write-back and close-message ready, sample
buffer with random valid gaps), then the lane stays idle, then test mode is raised while
idle, then a second batch of slots runs. Every close message, write-back and slot end is
checked bit-exact against the lane model as in the other lane tests.

The gated clock is observed through the testbench's count of the rising edges of the lane's
gate output (dp_edges_o). Expected edges, from the enable timing the power chapter states: a
word entering stage 1 in cycle t (word_o high) needs the edges that end cycles t + 3 .. t + 6,
and the gate passes exactly those (the enable register is high in a cycle k only when a word
entered stage 1 in one of the cycles k - 3 .. k - 6); in test mode the gate passes every
edge. The test compares the set of gated edges with that set, cycle by cycle, and checks
that no gated edge occurs in the idle stretch; the lane's active_o (which holds its unit
clock gate open) must be high with every word and low in the idle stretch. Line LANE_GATE:
cycles observed, gated edges, their fraction, edges in the idle stretch and in test mode.

The context clock (the lane's second gate, for the context registers, stage 1, the code
generator and the slot control; net clk_lane of the lane) is checked the same way against
the transfers the lane takes: every cycle with a grant offered, a context request or beat, a
stream command or sample word, a write-back beat, a close message, a slot end or a code-RAM
grant or returning word must be followed by a context-clock edge (the edge that ends it),
none may occur in the idle stretch, and test mode passes every edge. Line LANE_CTX_GATE:
cycles observed, context-clock edges, their fraction, the transfer cycles covered."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from acg_env.lane_env import (CTX_BEAT_LAYOUT, DONE_LAYOUT, LaneTestBase, plan_round_robin,
                              rand_code_state, unpack)
from lane.lane_common import ca_cfg, tracking_fingers, word_updater

FIRST_EDGE = 4  # first gated edge after a word enters stage 1 in cycle t: start of t + 4
LAST_EDGE = 7  # last gated edge: start of t + 7 (end of stage 5)
IDLE_CYCLES = 300
TEST_MODE_CYCLES = 40


@pyuvm.test()
class LaneIdleGate(LaneTestBase):
    SEED = 8109
    WATCHDOG_CYCLES = 40000
    SB_VALID_PROB = 0.8
    WB_READY_PROB = 0.7
    CLOSE_READY_PROB = 0.6

    async def monitor(self):
        """Per cycle (read-only phase after the edge that starts it): word_o, the gated-edge
        count and test mode."""
        d = self.dut
        cycle = 0
        while self.mon_on:
            await RisingEdge(d.clk_i)
            await ReadOnly()
            cycle += 1
            self.mon.append((cycle, int(d.word_o.value), int(d.dp_edges_o.value),
                             int(d.test_mode_i.value)))
            self.active.append(int(d.active_o.value))
            u = d.u_lane
            xfer = (int(d.grant_valid_i.value)
                    or (int(d.ctx_req_valid_o.value) and int(d.ctx_req_ready_i.value))
                    or unpack(CTX_BEAT_LAYOUT, int(d.ctx_beat_i.value))["valid"]
                    or (int(d.sb_cmd_valid_o.value) and int(d.sb_cmd_ready_i.value))
                    or (int(d.sb_data_valid_i.value) and int(d.sb_data_ready_o.value))
                    or (int(d.wb_valid_o.value) and int(d.wb_ready_i.value))
                    or (int(d.close_valid_o.value) and int(d.close_ready_i.value))
                    or unpack(DONE_LAYOUT, int(d.done_o.value))["valid"]
                    or int(u.mem_gnt_i.value) or int(u.mem_rvalid_i.value)
                    or int(d.word_o.value))
            self.ctx_mon.append((cycle, int(u.clk_lane.value), int(bool(xfer))))

    async def quiet(self):
        """The slot loop leaves its last cycle's drive on the ports (a stream's last drained
        word can be the last thing it drives): a sample buffer offers no word without an open
        stream, so the ports go quiet before the idle stretch."""
        d = self.dut
        await Timer(1, unit="ps")  # leave the read-only phase the loop ends in
        for s in ("grant_valid_i", "sb_data_valid_i"):
            getattr(d, s).value = 0
        d.ctx_beat_i.value = 0

    async def idle(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk_i)

    async def body(self):
        rng = self.rng
        d = self.dut
        self.band_samples(0, 819)
        chans = []
        for k, prn in enumerate((5, 17, 24)):
            cc = ca_cfg(prn, spacing=k, fingers=tracking_fingers(self.F))
            cs = rand_code_state(rng, 1023, 1023, 0x8000_0000 + 0x0080_0000 * k,
                                 near_end=int(rng.integers(40, 300)))
            fw = int(rng.integers(-(1 << 28), 1 << 28))
            st = self.new_state(2 + k, cs, int(rng.integers(0, 1 << 32)), fw,
                                int(rng.integers(0, 2000)))
            chans.append(self.channel(k + 7, f"PRN{prn}", cc, st,
                                      new_words=word_updater(rng)))
        self.mon = []
        self.active = []
        self.ctx_mon = []
        self.mon_on = True
        await RisingEdge(d.clk_i)
        mon_task = cocotb.start_soon(self.monitor())
        await self.run_slots(plan_round_robin(chans, 4, rng, 20, 90))
        await self.quiet()
        closes_a = self.closes
        await self.idle(IDLE_CYCLES)
        idle_from = self.mon[-1][0] - IDLE_CYCLES + LAST_EDGE + 1
        idle_to = self.mon[-1][0]
        d.test_mode_i.value = 1
        await self.idle(TEST_MODE_CYCLES)
        d.test_mode_i.value = 0
        await self.idle(4)
        await self.run_slots(plan_round_robin(chans, 3, rng, 20, 90))
        await self.quiet()
        await self.idle(20)
        self.mon_on = False
        await RisingEdge(d.clk_i)
        await RisingEdge(d.clk_i)
        mon_task.cancel()
        if closes_a == 0 or self.closes == closes_a:
            self.error(f"epoch closes: {closes_a} in the first batch, {self.closes} in all")
        self.check_edges(idle_from, idle_to)
        self.check_ctx_edges(idle_from, idle_to)

    def check_ctx_edges(self, idle_from, idle_to):
        """Context clock: clk_lane read in the high phase of a cycle is 1 when the gate passed
        the edge that started it, that is when the enable was high in the cycle before."""
        mon = self.ctx_mon
        tmode = {c for c, _, _, t in self.mon if t}
        got = {c for c, e, _ in mon if e}
        need = {c + 1 for c, _, x in mon if x} | {c + 1 for c in tmode}
        lo = mon[0][0] + 1
        hi = mon[-1][0]
        need_w = {c for c in need if lo <= c <= hi}
        missing = sorted(need_w - got)
        if missing:
            self.error(f"context clock missed {len(missing)} edges after a transfer, first "
                       f"{missing[:8]}")
        idle_edges = len([c for c in got if idle_from <= c <= idle_to])
        if idle_edges:
            self.error(f"{idle_edges} context-clock edges in the idle stretch "
                       f"{idle_from} .. {idle_to}")
        tm_edges = len([c for c in got if c - 1 in tmode])
        if tm_edges != len(tmode):
            self.error(f"test mode: {tm_edges} context-clock edges in {len(tmode)} cycles")
        if not need_w or not got:
            self.error("no transfer or no context-clock edge observed")
        span = hi - lo + 1
        msg = (f"LANE_CTX_GATE cfg={self.cfg_name}: {span} cycles observed, {len(got)} "
               f"context-clock edges ({100.0 * len(got) / span:.1f}% of cycles), "
               f"{len(need_w)} cycles after a transfer all clocked, {idle_edges} edges in "
               f"{idle_to - idle_from + 1} idle cycles, {tm_edges} in {len(tmode)} test-mode "
               f"cycles")
        self.logger.info(msg)
        print(msg)

    def check_edges(self, idle_from, idle_to):
        mon = self.mon
        # The gate enable was captured in the low phase of the cycle before; the first cycles
        # of the record have no history, so the comparison starts once LAST_EDGE cycles of it
        # are known.
        words = [c for c, w, _, _ in mon if w]
        tmode = {c for c, _, _, t in mon if t}
        need = set()
        for t in words:
            need.update(range(t + FIRST_EDGE, t + LAST_EDGE + 1))
        # Test mode is driven after the edge that starts a cycle; the gate passes the edge
        # that ends it (the enable flop samples in the low phase).
        need.update(c + 1 for c in tmode)
        got = set()
        for (c0, _, e0, _), (c1, _, e1, _) in zip(mon, mon[1:]):
            de = (e1 - e0) & 0xFFFF_FFFF
            if de > 1:
                self.error(f"cycle {c1}: {de} gated edges counted in one cycle")
            if de:
                got.add(c1)
        lo = mon[0][0] + LAST_EDGE + 1
        hi = mon[-1][0]
        need_w = {c for c in need if lo <= c <= hi}
        got_w = {c for c in got if lo <= c <= hi}
        missing = sorted(need_w - got_w)
        extra = sorted(got_w - need_w)
        if missing:
            self.error(f"gated clock missed {len(missing)} needed edges, first {missing[:8]}")
        if extra:
            self.error(f"gated clock ran in {len(extra)} idle cycles, first {extra[:8]}")
        idle_edges = len([c for c in got if idle_from <= c <= idle_to])
        if idle_edges:
            self.error(f"{idle_edges} gated edges in the idle stretch {idle_from} .. {idle_to}")
        # active_o (the lane unit gate's hold term): high with every word, low when idle
        act_word = [c for (c, w, _, _), a in zip(mon, self.active) if w and not a]
        if act_word:
            self.error(f"active_o low in {len(act_word)} cycles with a word, first "
                       f"{act_word[:8]}")
        act_idle = [c for (c, _, _, _), a in zip(mon, self.active)
                    if a and idle_from <= c <= idle_to]
        if act_idle:
            self.error(f"active_o high in {len(act_idle)} idle cycles, first {act_idle[:8]}")
        tm_edges = len([c for c in got if c - 1 in tmode])
        if tm_edges != len(tmode):
            self.error(f"test mode: {tm_edges} gated edges in {len(tmode)} cycles")
        if not words or not got:
            self.error("no word or no gated edge observed")
        span = hi - lo + 1
        msg = (f"LANE_GATE cfg={self.cfg_name}: {span} cycles observed, {len(words)} lane words, "
               f"{len(got_w)} gated edges ({100.0 * len(got_w) / span:.1f}% of cycles, "
               f"expected {len(need_w)}), {idle_edges} in {idle_to - idle_from + 1} idle "
               f"cycles, {tm_edges} in {len(tmode)} test-mode cycles, "
               f"{self.closes} epochs closed, {self.slots_done} slots")
        self.logger.info(msg)
        print(msg)
