"""acg_div and acg_div_iter: bit-exact against an independent Python model, at the highest
rate each allows, fixed latency.

Model (from the cell's documented function): q = trunc_toward_zero(num * 2^FRAC / den) on
exact integers, saturated to the signed Q_W range; sat = the result was clamped or den = 0;
den = 0 gives the saturated value of num's sign with div_by_zero = 1. Inputs: corners (zero,
extreme numerators, den = 0, 1 and the largest, |num| * 2^FRAC / den at and around the
saturation bound) and uniform random operands, one every cycle (full throughput), then with
random gaps (acg_div_iter, CC_II = II: one every II cycles, then with random gaps of at least
II - 1 cycles). Every output is matched in order with its input by tag, and the latency from
input to output is checked to be the documented Q_W + 2 cycles for every operation.
"""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import acg_seed
from cc.cc_util import Checker, with_watchdog

SEED = 61
WATCHDOG_CYCLES = 60000


def div_model(num, den, q_w, frac):
    lo, hi = -(1 << (q_w - 1)), (1 << (q_w - 1)) - 1
    if den == 0:
        return (hi if num >= 0 else lo), 1, 1
    mag = (abs(num) << frac) // den
    q = -mag if num < 0 else mag
    if q > hi:
        return hi, 1, 0
    if q < lo:
        return lo, 1, 0
    return q, 0, 0


def to_signed(v, w):
    return v - (1 << w) if v >> (w - 1) else v


def corner_inputs(num_w, den_w, q_w, frac):
    nmax, nmin, dmax = (1 << (num_w - 1)) - 1, -(1 << (num_w - 1)), (1 << den_w) - 1
    out = []
    for num in (0, 1, -1, nmax, nmin, nmin + 1, 12345 % (nmax + 1), -(12345 % (nmax + 1))):
        for den in (0, 1, 2, 3, dmax, dmax - 1, (dmax >> 1) + 1):
            out.append((num, den))
    # quotients at the saturation bound: |num| * 2^FRAC / den = 2^(Q_W-1) - 1 +- 1
    for target in ((1 << (q_w - 1)) - 2, (1 << (q_w - 1)) - 1, 1 << (q_w - 1),
                   (1 << (q_w - 1)) + 1):
        for den in (1, 3, 7, dmax):
            num = (target * den) >> frac
            for n in (num - 1, num, num + 1):
                if nmin <= n <= nmax:
                    out.append((n, den))
                if nmin <= -n <= nmax:
                    out.append((-n, den))
    return out


async def body(dut):
    num_w, den_w = len(dut.num), len(dut.den)
    q_w, frac = len(dut.quo), int(os.environ["CC_FRAC"])
    latency_doc = q_w + 2
    ii = int(os.environ.get("CC_II", "0"))
    spacing = max(ii, 1)
    rng = np.random.default_rng(acg_seed.seed(SEED))
    chk = Checker(dut._log)
    dut.in_valid.value = 0
    dut.num.value = 0
    dut.den.value = 0
    dut.in_tag.value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, 2444, unit="ps").start()
    for _ in range(5):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    ops = corner_inputs(num_w, den_w, q_w, frac)
    for _ in range(3000):
        num = int(rng.integers(-(1 << (num_w - 1)), 1 << (num_w - 1)))
        # mix of den widths so that quotients cover the whole range
        dbits = int(rng.integers(1, den_w + 1))
        den = int(rng.integers(0, 1 << dbits))
        ops.append((num, den))
    pending = {}
    results = 0
    lat = set()
    cycle = 0
    sent = 0
    gaps_from = len(ops) * 2 // 3       # the last third with random gaps
    idle_tail = 0
    last_sent = -spacing
    while results < len(ops) and idle_tail < latency_doc + 20:
        await FallingEdge(dut.clk)
        cycle += 1
        drive = (sent < len(ops) and cycle - last_sent >= spacing
                 and (sent < gaps_from or rng.random() < 0.6))
        if drive:
            num, den = ops[sent]
            tag = sent & 0xFFFF
            dut.in_valid.value = 1
            dut.num.value = num
            dut.den.value = den
            dut.in_tag.value = tag
            pending[tag] = (num, den, cycle)
            sent += 1
            last_sent = cycle
        else:
            dut.in_valid.value = 0
        await ReadOnly()
        if int(dut.out_valid.value):
            tag = int(dut.out_tag.value)
            if tag not in pending:
                chk.check(False, f"output with unknown tag {tag}")
                continue
            num, den, c_in = pending.pop(tag)
            exp_q, exp_sat, exp_dbz = div_model(num, den, q_w, frac)
            got_q = to_signed(int(dut.quo.value), q_w)
            got = (got_q, int(dut.sat.value), int(dut.div_by_zero.value))
            chk.check(got == (exp_q, exp_sat, exp_dbz),
                      f"{num} * 2^{frac} / {den}: got {got}, expected {(exp_q, exp_sat, exp_dbz)}")
            lat.add(cycle - c_in)
            results += 1
        idle_tail = idle_tail + 1 if sent == len(ops) else 0
    chk.check(results == len(ops), f"{results} results for {len(ops)} operations")
    chk.check(lat == {latency_doc}, f"latency {sorted(lat)} cycles, documented {latency_doc}")
    dut._log.info("NUM_W %d DEN_W %d Q_W %d FRAC %d II %d: %d divisions bit-exact, latency %s "
                  "cycles, one input every %d cycles", num_w, den_w, q_w, frac, ii, results,
                  sorted(lat), spacing)
    chk.final(min_checks=len(ops))


@cocotb.test()
async def div(dut):
    await with_watchdog(body(dut), dut.clk, WATCHDOG_CYCLES, "div")
