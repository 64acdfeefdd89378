"""acg_fifo_sync: cycle-exact check against a Python queue, full throughput, backpressure,
full/empty, count_o and flush.

Each cycle the test drives the inputs after the falling edge, reads the outputs once they
settle, and compares out_valid, out_data, in_ready and count_o with the model: out_valid =
queue not empty, out_data = oldest word, in_ready = queue not full (whatever out_ready is),
count_o = occupancy. A word moves on valid and ready; flush empties the queue at the edge and
discards a write of the same cycle. Phases: streaming with both sides always ready (one word a
cycle, throughput measured), random valid and ready, reader stalled until full, random flush.
"""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import acg_seed
from cc.cc_util import Checker, with_watchdog

SEED = 21
WATCHDOG_CYCLES = 40000


async def body(dut):
    depth = int(os.environ["CC_DEPTH"])
    mask = (1 << len(dut.fifo_in_data)) - 1
    rng = np.random.default_rng(acg_seed.seed(SEED))
    chk = Checker(dut._log)
    dut.fifo_flush.value = 0
    dut.fifo_in_valid.value = 0
    dut.fifo_out_ready.value = 0
    dut.skid_in_valid.value = 0
    dut.skid_out_ready.value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, 2444, unit="ps").start()
    for _ in range(5):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    model = []
    nxt = 0
    moved = 0
    # (cycles, p_valid, p_ready, p_flush)
    phases = [(400, 1.0, 1.0, 0.0), (2000, 0.7, 0.7, 0.0), (600, 0.9, 0.3, 0.0),
              (600, 0.3, 0.9, 0.0), (300, 1.0, 0.0, 0.0), (300, 0.0, 1.0, 0.0),
              (2000, 0.8, 0.6, 0.03)]
    stream_moves = None
    for n, pv, pr, pf in phases:
        moves_at_start = moved
        for _ in range(n):
            await FallingEdge(dut.clk)
            valid = bool(rng.random() < pv)
            ready = bool(rng.random() < pr)
            flush = bool(rng.random() < pf)
            dut.fifo_in_valid.value = int(valid)
            dut.fifo_in_data.value = nxt & mask
            dut.fifo_out_ready.value = int(ready)
            dut.fifo_flush.value = int(flush)
            await ReadOnly()
            o_valid = int(dut.fifo_out_valid.value)
            i_ready = int(dut.fifo_in_ready.value)
            count = int(dut.fifo_count.value)
            chk.check(o_valid == (len(model) > 0), f"out_valid {o_valid}, model {len(model)}")
            chk.check(i_ready == (len(model) < depth), f"in_ready {i_ready}, model {len(model)}")
            chk.check(count == len(model), f"count {count}, model {len(model)}")
            if o_valid and model:
                chk.check(int(dut.fifo_out_data.value) == model[0],
                          f"out_data {int(dut.fifo_out_data.value)}, model {model[0]}")
            if o_valid and ready and model:
                model.pop(0)
                moved += 1
            if flush:
                model.clear()
            elif valid and i_ready:
                model.append(nxt & mask)
            if valid and i_ready:
                nxt += 1
        if stream_moves is None:
            stream_moves = moved - moves_at_start
    await FallingEdge(dut.clk)
    dut.fifo_in_valid.value = 0
    # Streaming phase: after the first word, one word a cycle for DEPTH >= 2.
    rate = stream_moves / phases[0][0]
    dut._log.info("streaming throughput %.3f words/cycle (DEPTH %d), %d words checked",
                  rate, depth, moved)
    if depth >= 2:
        chk.check(stream_moves >= phases[0][0] - 2, f"throughput {rate:.3f} < 1 word/cycle")
    else:
        # documented: a full FIFO of depth 1 passes one word every two cycles
        chk.check(abs(stream_moves - phases[0][0] / 2) <= 2, f"DEPTH 1 throughput {rate:.3f}")
    chk.check(moved > 1500, f"only {moved} words moved")
    chk.final(min_checks=10000)


@cocotb.test()
async def fifo_sync(dut):
    await with_watchdog(body(dut), dut.clk, WATCHDOG_CYCLES, "fifo_sync")
