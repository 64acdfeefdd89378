"""acg_sync_pulse: every source event arrives exactly once, as a one-cycle destination pulse,
within the documented 2 to 3 destination edges, under several clock ratios.

Source pulses are one source cycle long and spaced at random but never closer than the
documented rule (4 destination cycles plus 4 source cycles, with margin for jitter). The
destination monitor records each pulse; the test matches them in order with the source events
and checks the count, that no pulse lasts two cycles, and the latency.
"""

import math

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

import acg_seed
from cc.cc_util import Checker, VarClock, with_watchdog

SEED = 31
WATCHDOG_CYCLES = 200000        # source clock cycles


class DstMonitor:
    def __init__(self, dut):
        self.dut = dut
        self.edge_times = []
        self.pulses = []          # edge index of each pulse
        self.double = 0
        self.run = True

    async def monitor(self):
        prev = 0
        while self.run:
            await RisingEdge(self.dut.dst_clk)
            self.edge_times.append(get_sim_time("ps"))
            await ReadOnly()
            p = int(self.dut.dst_pulse.value) if int(self.dut.dst_rst_n.value) else 0
            if p:
                self.pulses.append(len(self.edge_times) - 1)
                if prev:
                    self.double += 1
            prev = p


async def body(dut):
    rng = np.random.default_rng(acg_seed.seed(SEED))
    chk = Checker(dut._log)
    sclk = VarClock(dut.src_clk, 2500, seed=SEED + 1).start()
    dclk = VarClock(dut.dst_clk, 2444, seed=SEED + 2).start()
    dut.src_pulse.value = 0
    dut.src_rst_n.value = 0
    dut.dst_rst_n.value = 0
    await Timer(40000, unit="ps")
    dut.src_rst_n.value = 1
    dut.dst_rst_n.value = 1
    mon = DstMonitor(dut)
    cocotb.start_soon(mon.monitor())
    for _ in range(6):
        await RisingEdge(dut.dst_clk)

    events = []               # sim time of the source edge that registers each pulse
    phases = [(2500, 2444, 0.0, 120), (12220, 2444, 0.0, 60), (2444, 12220, 0.0, 60),
              (2500, 7300, 0.25, 80), (7300, 2500, 0.25, 80), (2500, 2500, 0.0, 100)]
    for sp, dp, jit, n in phases:
        sclk.period_ps, dclk.period_ps = sp, dp
        sclk.jitter = dclk.jitter = jit
        worst = (4 * dp + 4 * sp) * (1 + jit) + sp
        min_gap = int(math.ceil(worst / (sp * (1 - jit))))
        for _ in range(n):
            gap = min_gap if rng.random() < 0.5 else min_gap + int(rng.integers(0, 20))
            for _ in range(gap):
                await RisingEdge(dut.src_clk)
            await FallingEdge(dut.src_clk)
            dut.src_pulse.value = 1
            await RisingEdge(dut.src_clk)
            events.append(get_sim_time("ps"))
            await FallingEdge(dut.src_clk)
            dut.src_pulse.value = 0
        dut._log.info("phase src %d ps dst %d ps jitter %.2f: %d events, gap >= %d src cycles",
                      sp, dp, jit, n, min_gap)
    for _ in range(40):
        await RisingEdge(dut.dst_clk)
    mon.run = False
    await RisingEdge(dut.dst_clk)

    chk.check(len(mon.pulses) == len(events),
              f"{len(mon.pulses)} destination pulses for {len(events)} events")
    chk.check(mon.double == 0, f"{mon.double} pulses longer than one destination cycle")
    lats = []
    for t_src, k in zip(events, mon.pulses):
        lat = sum(1 for t in mon.edge_times[:k + 1] if t > t_src)
        lats.append(lat)
        chk.check(2 <= lat <= 3, f"event at {t_src} ps: latency {lat} destination edges")
    dut._log.info("%d events, latency %d..%d destination edges", len(events), min(lats),
                  max(lats))
    chk.final(min_checks=400)


@cocotb.test()
async def sync_pulse(dut):
    await with_watchdog(body(dut), dut.src_clk, WATCHDOG_CYCLES, "sync_pulse")
