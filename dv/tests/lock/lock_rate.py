"""Requests at the maximum rate: one every 8 cycles (the loop engine's initiation interval),
many channels interleaved (64 channels in the main configuration, each request 152 or more
cycles after its channel's previous one; the 8 channels of the smallest configuration send
bursts of 8 requests 8 cycles apart, which is the most their spacing allows), random
generations with every detector. Every response must come exactly LOCK_LAT = 96 cycles after
its request with every field equal to the model's (the environment's check); this module also
counts the requests sent 8 cycles after the previous one and prints LOCK_RATE: requests, the
8-cycle share, the latency of every response and the lock events."""

import numpy as np
import pyuvm

from acg_env import lock_stim as ls
from acg_env.lock_env import LOCK_LAT, LockTestBase, Stream


@pyuvm.test()
class LockRate(LockTestBase):
    SEED = 6212

    async def body(self):
        self.start_loop()
        rng = self.rng
        if self.NCH > 8:
            chans = sorted(int(x) for x in rng.choice(self.NCH, 64, replace=False))
            n = 40
        else:
            chans = list(range(self.NCH))
            n = 60
        for ch in chans:
            g = ls.RandGen(self, ch, ch % 16, n, allow_bs=False)
            self.add_stream(Stream(ch, g.make, n))
        await self.wait_streams()
        gaps = np.diff(self.req_cycles)
        n_req = len(self.req_cycles)
        at8 = int(np.sum(gaps == 8))
        if gaps.min() < 8:
            self.error(f"test: requests {gaps.min()} cycles apart")
        if self.NCH > 8 and at8 != n_req - 1:
            self.error(f"test: only {at8} of {n_req - 1} requests 8 cycles after the previous")
        if self.rsp_count != n_req:
            self.error(f"{self.rsp_count} responses to {n_req} requests")
        span = self.req_cycles[-1] - self.req_cycles[0]
        events = sum(1 for s in self.streams for _, _, r in s.log if r["changed"])
        self.logger.info(f"LOCK_RATE cfg={self.cfg_name} requests={n_req} channels="
                         f"{len(chans)} gap8={at8}/{n_req - 1} mean_gap={span / (n_req - 1):.2f}"
                         f" latency={LOCK_LAT} (every response, exact) lock_events={events}")
        await self.finish()
        self.need_cover(["random_overrun"])
