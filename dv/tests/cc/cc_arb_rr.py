"""acg_arb_rr: one-hot grant, grant within the requests, index, exact round-robin order and the
documented fairness bound.

An independent model keeps the pointer (the index after the last grant taken; 0 after reset,
as the chapter "Common cells" states) and predicts the grant as the first requester at or
after the pointer, cyclically. Requesters either hold their request until served (fairness:
at most N - 1 grants taken by others while one waits) or toggle at random (requests may change
at any time). ack is random, and sometimes high with no request (ignored).
"""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import acg_seed
from cc.cc_util import Checker, with_watchdog

SEED = 41
WATCHDOG_CYCLES = 40000


def rr_pick(req, ptr, n):
    for k in range(n):
        i = (ptr + k) % n
        if (req >> i) & 1:
            return i
    return None


async def body(dut):
    n = int(os.environ["CC_N"])
    rng = np.random.default_rng(acg_seed.seed(SEED))
    chk = Checker(dut._log)
    dut.req.value = 0
    dut.ack.value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, 2444, unit="ps").start()
    for _ in range(5):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    ptr = 0
    waits = [0] * n
    max_wait = 0
    taken = [0] * n
    req = 0
    for cyc in range(12000):
        await FallingEdge(dut.clk)
        hold_mode = (cyc // 3000) % 2 == 0
        if hold_mode:
            for i in range(n):
                if not (req >> i) & 1 and rng.random() < 0.3:
                    req |= 1 << i
        else:
            req = int(rng.integers(0, 1 << n))
        ack = int(rng.random() < 0.6)
        dut.req.value = req
        dut.ack.value = ack
        await ReadOnly()
        gnt = int(dut.gnt.value)
        idx = int(dut.gnt_idx.value)
        chk.check(gnt & (gnt - 1) == 0, f"grant {gnt:b} not one-hot")
        chk.check((gnt == 0) == (req == 0), f"grant {gnt:b} for requests {req:b}")
        chk.check(gnt & ~req == 0, f"grant {gnt:b} outside requests {req:b}")
        if gnt:
            chk.check(gnt == 1 << idx, f"gnt_idx {idx} for grant {gnt:b}")
        if req:
            exp = rr_pick(req, ptr, n)
            chk.check(gnt == 1 << exp, f"grant {gnt:b}, round-robin from {ptr} expects {exp}")
        if ack and gnt:
            ptr = (idx + 1) % n
            taken[idx] += 1
            for i in range(n):
                if i != idx and (req >> i) & 1 and hold_mode:
                    waits[i] += 1
                    max_wait = max(max_wait, waits[i])
            waits[idx] = 0
            if hold_mode:
                req &= ~gnt
        if not hold_mode:
            waits = [0] * n
    chk.check(max_wait <= n - 1, f"a held request waited {max_wait} taken grants, bound {n - 1}")
    dut._log.info("N=%d: grants taken per requester %s, longest wait %d", n, taken, max_wait)
    chk.check(min(taken) > 100, f"grants taken per requester {taken}")
    chk.final(min_checks=40000)


@cocotb.test()
async def arb_rr(dut):
    await with_watchdog(body(dut), dut.clk, WATCHDOG_CYCLES, "arb_rr")
