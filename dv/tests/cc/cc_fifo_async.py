"""acg_fifo_async: order, loss and duplication under clock ratios, full/empty, latency, reset.

Items are a running sequence number, so any lost, repeated or reordered word is a mismatch
against the Python queue of accepted items. Phases: write clock faster, slower, near equal,
and both jittered; random valid and ready; with a faster reader that is always ready and
DEPTH >= 8 the FIFO must take one word per write cycle, as documented. Then: fill with the
reader stalled (exactly DEPTH words accepted, then no more), drain (exactly DEPTH words,
then empty), one-word latency on an empty FIFO (2 to 3 read-clock edges, as documented),
and a reset of both sides under traffic, one side first (overlapping resets, as
documented), after which the FIFO is empty and the traffic that follows is again checked
word for word; between the first reset and the release of both sides (one side in reset
alone, where the chapter says words may be lost or repeated) reads are not checked.
"""

import os

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

import acg_seed
from cc.cc_util import Checker, VarClock, with_watchdog

SEED = 11
WATCHDOG_CYCLES = 400000          # cycles of the write clock


class Traffic:
    """Random-valid writer and random-ready reader with an in-order scoreboard."""

    def __init__(self, dut, chk, rng, width):
        self.dut = dut
        self.chk = chk
        self.rng = rng
        self.mask = (1 << width) - 1
        self.next_item = 0
        self.expected = []
        self.received = 0
        self.p_valid = 0.8
        self.p_ready = 0.8
        self.run_wr = False
        self.run_rd = False
        self.paused = False
        self.manual = False       # the test drives rd_ready itself
        # A side is in reset without the other: words read then are neither checked nor
        # counted (the common-cells chapter: a reset of one side alone may lose or repeat
        # words).
        self.one_side_reset = False

    async def writer(self, count):
        dut = self.dut
        sent = 0
        self.wr_cycles = 0
        while sent < count:
            await FallingEdge(dut.wr_clk)
            self.wr_cycles += 1
            if self.paused or not self.run_wr:
                dut.wr_valid.value = 0
                continue
            valid = bool(self.rng.random() < self.p_valid)
            dut.wr_valid.value = int(valid)
            dut.wr_data.value = self.next_item & self.mask
            await ReadOnly()
            if valid and int(dut.wr_ready.value) and int(dut.wr_rst_n.value):
                self.expected.append(self.next_item & self.mask)
                self.next_item += 1
                sent += 1
        await FallingEdge(dut.wr_clk)
        dut.wr_valid.value = 0

    async def reader(self):
        dut = self.dut
        held = None
        while self.run_rd:
            await FallingEdge(dut.rd_clk)
            if self.manual:
                held = None
                continue
            if self.paused:
                dut.rd_ready.value = 0
                held = None
                continue
            ready = bool(self.rng.random() < self.p_ready)
            dut.rd_ready.value = int(ready)
            await ReadOnly()
            if not int(dut.rd_rst_n.value) or self.one_side_reset:
                held = None
                continue
            valid = int(dut.rd_valid.value)
            data = int(dut.rd_data.value) if valid else None
            if held is not None:
                self.chk.check(valid and data == held,
                               f"rd_data changed or valid dropped while stalled: {held} -> {data}")
            if valid and ready:
                exp = self.expected.pop(0) if self.expected else None
                self.chk.check(data == exp, f"read {data}, expected {exp}")
                self.received += 1
                held = None
            else:
                held = data if valid else None


async def clear_after_falling(clk, sig):
    await FallingEdge(clk)
    sig.value = 0


async def wait_drained(dut, traffic, limit=20000):
    for _ in range(limit):
        await RisingEdge(dut.rd_clk)
        if not traffic.expected:
            return True
    return False


async def body(dut):
    depth = int(os.environ["CC_DEPTH"])
    width = len(dut.wr_data)
    rng = np.random.default_rng(acg_seed.seed(SEED))
    chk = Checker(dut._log)
    wclk = VarClock(dut.wr_clk, 2500, seed=SEED + 1).start()
    rclk = VarClock(dut.rd_clk, 2444, seed=SEED + 2).start()
    dut.wr_valid.value = 0
    dut.rd_ready.value = 0
    dut.wr_data.value = 0
    dut.wr_rst_n.value = 0
    dut.rd_rst_n.value = 0
    await Timer(40000, unit="ps")
    await FallingEdge(dut.wr_clk)
    dut.wr_rst_n.value = 1
    await FallingEdge(dut.rd_clk)
    dut.rd_rst_n.value = 1
    for _ in range(4):
        await RisingEdge(dut.rd_clk)
    await ReadOnly()
    chk.check(int(dut.rd_valid.value) == 0, "rd_valid high after reset")
    chk.check(int(dut.wr_ready.value) == 1, "wr_ready low after reset")

    tr = Traffic(dut, chk, rng, width)

    # Clock-ratio phases: (write period, read period, jitter, p_valid, p_ready, items)
    phases = [
        (2500, 7300, 0.0, 0.9, 0.9, 600),    # write faster: FIFO fills, reader sets the rate
        (9100, 2444, 0.0, 0.9, 0.5, 600),    # write slower: FIFO mostly empty
        (2500, 2531, 0.0, 0.7, 0.7, 800),    # near equal
        (2500, 2444, 0.0, 1.0, 1.0, 800),    # near equal, streaming
        (3100, 4300, 0.35, 0.8, 0.6, 800),   # both jittered
        (12220, 2444, 0.2, 1.0, 0.3, 400),   # sample-to-core-like ratio, jittered
        (2444, 12220, 0.2, 0.5, 1.0, 400),   # core-to-sample-like ratio, jittered
    ]
    tr.run_rd = True
    rd_task = cocotb.start_soon(tr.reader())
    for wp, rp, jit, pv, pr, n in phases:
        wclk.period_ps, rclk.period_ps = wp, rp
        wclk.jitter = rclk.jitter = jit
        tr.p_valid, tr.p_ready = pv, pr
        tr.run_wr = True
        await tr.writer(n)
        rate = n / tr.wr_cycles
        ok = await wait_drained(dut, tr)
        chk.check(ok, f"phase {wp}/{rp}: FIFO did not drain")
        dut._log.info("phase wr %d ps rd %d ps jitter %.2f: %d words in order, %.3f words per "
                      "write cycle", wp, rp, jit, n, rate)
        if (wp, rp, pv, pr) == (2500, 2444, 1.0, 1.0) and depth >= 8:
            # documented: one word per write cycle with a faster reader and DEPTH >= 8
            chk.check(rate >= 0.98, f"streaming rate {rate:.3f} words per write cycle")
    wclk.jitter = rclk.jitter = 0.0
    wclk.period_ps, rclk.period_ps = 2500, 3700

    # Full: reader stalled, writer pushes until full; exactly DEPTH accepted.
    tr.p_ready = 0.0
    for _ in range(8):
        await RisingEdge(dut.rd_clk)
    accepted = 0
    for _ in range(depth + 40):
        await FallingEdge(dut.wr_clk)
        dut.wr_valid.value = 1
        dut.wr_data.value = tr.next_item & tr.mask
        await ReadOnly()
        if int(dut.wr_ready.value):
            tr.expected.append(tr.next_item & tr.mask)
            tr.next_item += 1
            accepted += 1
    await FallingEdge(dut.wr_clk)
    dut.wr_valid.value = 0
    chk.check(accepted == depth, f"full: {accepted} words accepted, DEPTH {depth}")
    await ReadOnly()
    chk.check(int(dut.wr_ready.value) == 0, "wr_ready high while full")
    # Empty: drain, exactly DEPTH words, then rd_valid low.
    tr.p_ready = 1.0
    ok = await wait_drained(dut, tr)
    chk.check(ok and tr.received > 0, "full FIFO did not drain")
    for _ in range(6):
        await RisingEdge(dut.rd_clk)
    await ReadOnly()
    chk.check(int(dut.rd_valid.value) == 0, "rd_valid high after draining")
    for _ in range(6):
        await RisingEdge(dut.wr_clk)
    await ReadOnly()
    chk.check(int(dut.wr_ready.value) == 1, "wr_ready low after draining")

    # One-word latency on an empty FIFO, in read-clock edges after the write edge.
    tr.paused = True
    tr.manual = True
    await FallingEdge(dut.rd_clk)
    dut.rd_ready.value = 0
    lat_seen = []
    for wp, rp in ((2500, 2444), (2500, 7300), (9100, 2444)):
        wclk.period_ps, rclk.period_ps = wp, rp
        for _ in range(3):
            await FallingEdge(dut.wr_clk)
            dut.wr_valid.value = 1
            dut.wr_data.value = tr.next_item & tr.mask
            await RisingEdge(dut.wr_clk)          # the handshake edge
            cocotb.start_soon(clear_after_falling(dut.wr_clk, dut.wr_valid))
            await ReadOnly()
            edges = 0
            while True:
                await RisingEdge(dut.rd_clk)
                edges += 1
                await ReadOnly()
                if int(dut.rd_valid.value) or edges > 20:
                    break
            lat_seen.append(edges)
            chk.check(2 <= edges <= 3, f"write-to-read latency {edges} read edges "
                      f"(wr {wp} ps, rd {rp} ps), documented 2 to 3")
            chk.check(int(dut.rd_data.value) == tr.next_item & tr.mask, "latency word data")
            await FallingEdge(dut.rd_clk)
            dut.rd_ready.value = 1
            await FallingEdge(dut.rd_clk)
            dut.rd_ready.value = 0
            tr.next_item += 1
            for _ in range(8):
                await RisingEdge(dut.rd_clk)
    dut._log.info("write-to-read latency (read edges): %s", lat_seen)
    tr.manual = False
    tr.paused = False

    # Reset under traffic: write side first, read side overlapping, then both released.
    for first in ("wr", "rd"):
        wclk.period_ps, rclk.period_ps = 2500, 3300
        tr.p_valid, tr.p_ready = 0.9, 0.4
        wr_task = cocotb.start_soon(tr.writer(10 ** 9))
        for _ in range(int(rng.integers(30, 60))):
            await RisingEdge(dut.wr_clk)
        a, b = (dut.wr_rst_n, dut.rd_rst_n) if first == "wr" else (dut.rd_rst_n, dut.wr_rst_n)
        await Timer(int(rng.integers(1, 2000)), unit="ps")
        # From the first reset until both are released the sides are not reset together:
        # what the reader sees there is left open by the chapter; the FIFO must be empty
        # after the release and carry the following words in order.
        tr.one_side_reset = True
        a.value = 0
        await Timer(int(rng.integers(3000, 9000)), unit="ps")
        b.value = 0
        tr.paused = True
        wr_task.cancel()
        await Timer(20000, unit="ps")
        tr.expected.clear()
        await FallingEdge(dut.wr_clk)
        dut.wr_valid.value = 0
        a.value = 1
        await Timer(int(rng.integers(1000, 9000)), unit="ps")
        b.value = 1
        await ReadOnly()
        tr.one_side_reset = False
        for _ in range(6):
            await RisingEdge(dut.rd_clk)
        await ReadOnly()
        chk.check(int(dut.rd_valid.value) == 0, f"rd_valid high after reset ({first} first)")
        for _ in range(6):
            await RisingEdge(dut.wr_clk)
        await ReadOnly()
        chk.check(int(dut.wr_ready.value) == 1, f"wr_ready low after reset ({first} first)")
        tr.paused = False
        tr.p_valid, tr.p_ready = 0.8, 0.8
        await tr.writer(300)
        ok = await wait_drained(dut, tr)
        chk.check(ok, f"FIFO did not drain after reset ({first} first)")
        dut._log.info("reset under traffic, %s side first: FIFO empty after, 300 words in order",
                      first)

    tr.run_rd = False
    await Timer(50000, unit="ps")
    rd_task.cancel()
    dut._log.info("%d words read and checked", tr.received)
    chk.check(tr.received > 5000, f"only {tr.received} words checked")
    chk.final(min_checks=5000)


@cocotb.test()
async def fifo_async(dut):
    await with_watchdog(body(dut), dut.wr_clk, WATCHDOG_CYCLES, "fifo_async")
