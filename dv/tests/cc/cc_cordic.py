"""acg_cordic_vec: bit-exact against an independent Python model of the documented integer
algorithm (chapter "Common cells", section 10), full throughput, fixed latency.

Model: X = x * 2^GUARD, Y = y * 2^GUARD; pre-rotation into the right half-plane by +-90
degrees (Z = +-2^(PH_W-2)); ITER micro-rotations with arithmetic (flooring) shifts and the
arctangent table A_i = floor(atan(2^-i) / (2 pi) * 2^PH_W + 0.5); phase = Z modulo 2^PH_W
as a signed fraction of a turn, magnitude = X >>> GUARD. Inputs: corners (zero, the four axes
at full scale and at 1, the most negative values, the diagonals) and random vectors, full
scale and short, one every cycle (full throughput) and then with gaps. Every output is
matched in order with its input by tag; the latency must be the documented ITER + 1 cycles.
The documented accuracy (worst phase error 3.5 LSB for |(x, y)| >= 2^(IN_W-4) with
IN_W = ITER = PH_W = 16) is checked against math.atan2 for that parameter set.
"""

import math
import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import acg_seed
from cc.cc_util import Checker, with_watchdog

SEED = 71
WATCHDOG_CYCLES = 60000


def atan_table(iters, ph_w):
    return [math.floor(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** ph_w + 0.5)
            for i in range(iters)]


def cordic_model(x, y, iters, ph_w, guard, table):
    X, Y = x << guard, y << guard
    q = 1 << (ph_w - 2)
    if x >= 0:
        Z = 0
    elif y >= 0:
        X, Y, Z = Y, -X, q
    else:
        X, Y, Z = -Y, X, -q
    for i in range(iters):
        if Y >= 0:
            X, Y, Z = X + (Y >> i), Y - (X >> i), Z + table[i]
        else:
            X, Y, Z = X - (Y >> i), Y + (X >> i), Z - table[i]
    Z &= (1 << ph_w) - 1
    if Z >> (ph_w - 1):
        Z -= 1 << ph_w
    return X >> guard, Z


def to_signed(v, w):
    return v - (1 << w) if v >> (w - 1) else v


def corner_inputs(in_w):
    mx, mn = (1 << (in_w - 1)) - 1, -(1 << (in_w - 1))
    pts = [(0, 0), (mx, 0), (mn, 0), (0, mx), (0, mn), (1, 0), (-1, 0), (0, 1), (0, -1),
           (mx, mx), (mn, mn), (mx, mn), (mn, mx), (mn, 1), (mn, -1), (1, mn), (-1, mn),
           (mx, 1), (mx, -1), (-1, -1), (-1, 1), (1, -1), (1, 1)]
    return pts


async def body(dut):
    in_w = len(dut.x)
    ph_w = len(dut.phase)
    iters, guard = int(os.environ["CC_ITER"]), int(os.environ["CC_GUARD"])
    table = atan_table(iters, ph_w)
    latency_doc = iters + 1
    rng = np.random.default_rng(acg_seed.seed(SEED))
    chk = Checker(dut._log)
    if ph_w == 16:
        chk.check(table[:3] == [8192, 4836, 2555], f"table {table[:3]} against the chapter")
    dut.in_valid.value = 0
    dut.x.value = 0
    dut.y.value = 0
    dut.in_tag.value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, 2444, unit="ps").start()
    for _ in range(5):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    lo, hi = -(1 << (in_w - 1)), 1 << (in_w - 1)
    ops = corner_inputs(in_w)
    for _ in range(2000):
        ops.append((int(rng.integers(lo, hi)), int(rng.integers(lo, hi))))
    for _ in range(1000):
        bits = int(rng.integers(1, in_w))
        ops.append((int(rng.integers(-(1 << bits), 1 << bits)),
                    int(rng.integers(-(1 << bits), 1 << bits))))
    pending = {}
    results = 0
    lat = set()
    cycle = 0
    sent = 0
    gaps_from = len(ops) * 2 // 3
    idle_tail = 0
    worst = 0.0
    while results < len(ops) and idle_tail < latency_doc + 20:
        await FallingEdge(dut.clk)
        cycle += 1
        if sent < len(ops) and (sent < gaps_from or rng.random() < 0.6):
            x, y = ops[sent]
            dut.in_valid.value = 1
            dut.x.value = x
            dut.y.value = y
            dut.in_tag.value = sent & 0xFFFF
            pending[sent & 0xFFFF] = (x, y, cycle)
            sent += 1
        else:
            dut.in_valid.value = 0
        await ReadOnly()
        if int(dut.out_valid.value):
            tag = int(dut.out_tag.value)
            if tag not in pending:
                chk.check(False, f"output with unknown tag {tag}")
                continue
            x, y, c_in = pending.pop(tag)
            exp = cordic_model(x, y, iters, ph_w, guard, table)
            got = (int(dut.mag.value), to_signed(int(dut.phase.value), ph_w))
            chk.check(got == exp, f"({x}, {y}): (mag, phase) {got}, expected {exp}")
            lat.add(cycle - c_in)
            results += 1
            if math.hypot(x, y) >= 2 ** (in_w - 4):
                err = got[1] - math.atan2(y, x) / (2 * math.pi) * 2 ** ph_w
                err = (err + 2 ** (ph_w - 1)) % 2 ** ph_w - 2 ** (ph_w - 1)
                worst = max(worst, abs(err))
        idle_tail = idle_tail + 1 if sent == len(ops) else 0
    chk.check(results == len(ops), f"{results} results for {len(ops)} vectors")
    chk.check(lat == {latency_doc}, f"latency {sorted(lat)} cycles, documented {latency_doc}")
    if (in_w, iters, ph_w, guard) == (16, 16, 16, 2):
        chk.check(worst <= 3.5, f"worst phase error {worst:.2f} LSB, documented 3.5")
    dut._log.info("IN_W %d ITER %d PH_W %d GUARD %d: %d vectors bit-exact, latency %s cycles, "
                  "one input a cycle, worst phase error %.2f LSB (|v| >= 2^(IN_W-4))",
                  in_w, iters, ph_w, guard, results, sorted(lat), worst)
    chk.final(min_checks=len(ops))


@cocotb.test()
async def cordic(dut):
    await with_watchdog(body(dut), dut.clk, WATCHDOG_CYCLES, "cordic")
