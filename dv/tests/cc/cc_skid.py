"""acg_skid: order, no loss, full throughput, one-cycle latency, stall stability and
registered handshake outputs.

Random valid and ready phases check every word in order against a Python queue. While
out_valid is high and out_ready low, out_valid and out_data must hold to the next cycle.
in_ready and out_valid are registers: the test changes in_valid and out_ready after the
falling edge and checks that neither output moved. Streaming with both sides always ready
must pass one word a cycle, and a word entering an empty slice appears one cycle later.
"""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import acg_seed
from cc.cc_util import Checker, with_watchdog

SEED = 22
WATCHDOG_CYCLES = 40000


async def body(dut):
    mask = (1 << len(dut.skid_in_data)) - 1
    rng = np.random.default_rng(acg_seed.seed(SEED))
    chk = Checker(dut._log)
    for sig in (dut.fifo_flush, dut.fifo_in_valid, dut.fifo_out_ready, dut.skid_in_valid,
                dut.skid_out_ready):
        sig.value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, 2444, unit="ps").start()
    for _ in range(5):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)

    expected = []
    nxt = 0
    moved = 0
    held = None
    stream_moves = None
    phases = [(400, 1.0, 1.0), (3000, 0.7, 0.7), (800, 0.9, 0.3), (800, 0.3, 0.9),
              (200, 1.0, 0.0), (200, 0.0, 1.0), (400, 1.0, 1.0)]
    first_in = None
    first_out = None
    cycle = 0
    for n, pv, pr in phases:
        start = moved
        for _ in range(n):
            await RisingEdge(dut.clk)
            await ReadOnly()
            in_ready_edge = int(dut.skid_in_ready.value)
            out_valid_edge = int(dut.skid_out_valid.value)
            await FallingEdge(dut.clk)
            cycle += 1
            valid = bool(rng.random() < pv)
            ready = bool(rng.random() < pr)
            dut.skid_in_valid.value = int(valid)
            dut.skid_in_data.value = nxt & mask
            dut.skid_out_ready.value = int(ready)
            await ReadOnly()
            i_ready = int(dut.skid_in_ready.value)
            o_valid = int(dut.skid_out_valid.value)
            chk.check(i_ready == in_ready_edge, "in_ready changed with the inputs")
            chk.check(o_valid == out_valid_edge, "out_valid changed with the inputs")
            data = int(dut.skid_out_data.value)
            if held is not None:
                chk.check(o_valid and data == held, f"stalled word changed: {held} -> {data}")
            if o_valid and ready:
                exp = expected.pop(0) if expected else None
                chk.check(data == exp, f"out {data}, expected {exp}")
                if first_out is None:
                    first_out = cycle
                moved += 1
                held = None
            else:
                held = data if o_valid else None
            if valid and i_ready:
                expected.append(nxt & mask)
                if first_in is None:
                    first_in = cycle
                nxt += 1
        if stream_moves is None:
            stream_moves = moved - start
    chk.check(first_out == first_in + 1, f"latency {first_out - first_in} cycles, documented 1")
    dut._log.info("streaming throughput %.3f words/cycle, latency %d cycle(s), %d words",
                  stream_moves / phases[0][0], first_out - first_in, moved)
    chk.check(stream_moves >= phases[0][0] - 2, "skid streaming below one word a cycle")
    chk.check(moved > 2000, f"only {moved} words moved")
    chk.final(min_checks=10000)


@cocotb.test()
async def skid(dut):
    await with_watchdog(body(dut), dut.clk, WATCHDOG_CYCLES, "skid")
