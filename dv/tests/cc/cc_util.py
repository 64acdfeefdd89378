"""Helpers shared by the common-cell tests: a clock with a changeable, optionally jittered
period, a cycle watchdog, and a reset pulse. Each test module is one cocotb test."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, First, Timer

import acg_seed


class VarClock:
    """Drives sig as a clock; period_ps and jitter (fraction of a half period, uniform) may be
    changed while it runs. Each half period is at least 1 ps."""

    def __init__(self, sig, period_ps, jitter=0.0, seed=1):
        self.sig = sig
        self.period_ps = period_ps
        self.jitter = jitter
        self.rng = np.random.default_rng(acg_seed.seed(seed))
        self.edges = 0
        self._task = None

    def _half(self):
        half = self.period_ps / 2.0
        if self.jitter:
            half *= 1.0 + self.jitter * (2.0 * self.rng.random() - 1.0)
        return max(1, int(round(half)))

    async def _run(self):
        while True:
            await Timer(self._half(), unit="ps")
            self.sig.value = 1
            self.edges += 1
            await Timer(self._half(), unit="ps")
            self.sig.value = 0

    def start(self):
        self.sig.value = 0
        self._task = cocotb.start_soon(self._run())
        return self


async def with_watchdog(coro, clk, cycles, name):
    """Run coro; fail if it has not returned within 'cycles' rising edges of clk."""
    task = cocotb.start_soon(coro)
    await First(task.complete, ClockCycles(clk, cycles))
    if not task.done():
        task.cancel()
        raise AssertionError(f"{name}: watchdog expired after {cycles} cycles of {clk._name}")
    return task.result()


class Checker:
    """Collects mismatches; fail() raises with the count and the first few."""

    def __init__(self, log):
        self.log = log
        self.errors = []
        self.checks = 0

    def check(self, cond, msg):
        self.checks += 1
        if not cond:
            if len(self.errors) < 10:
                self.log.error(msg)
            self.errors.append(msg)

    def final(self, min_checks=1):
        assert self.checks >= min_checks, f"only {self.checks} checks ran"
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"
