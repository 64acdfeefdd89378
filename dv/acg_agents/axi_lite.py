"""AXI4-Lite register agent for the block's subordinate port, layered on cocotbext-axi.

AxiLiteAgent wraps cocotbext-axi's AxiLiteMaster (signals s_axil_* of the testbench) with:
- 32-bit helpers: write32(addr, data) -> resp, read32(addr) -> (data, resp);
- write_ordered(addr, data, order, gap): the AW and W of one write presented in a chosen
  order ("aw_first", "w_first" or "together") with gap cycles between them, by holding one
  channel's source paused until the other has handshaked;
- random backpressure on B and R (BREADY, RREADY low in a fraction of cycles, fixed seed),
  and random gaps on AW, W and AR (valid held back).
A response is an int: 0 OKAY, 2 SLVERR, 3 DECERR.
"""

import logging

import numpy as np
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

import acg_seed
from acg_agents.axi_mem import random_pause


class AxiLiteAgent:
    """32-bit register accesses over AXI4-Lite with channel-order control."""

    def __init__(self, dut, prefix, clock, reset, seed=1):
        self.dut = dut
        self.prefix = prefix
        self.clock = clock
        self.rng = np.random.default_rng(acg_seed.seed(seed))
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, prefix), clock, reset,
                                    reset_active_level=False)
        self.wr = self.master.write_if
        self.rd = self.master.read_if
        for log in (self.wr.log, self.rd.log):
            log.setLevel(logging.WARNING)

    def sig(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def set_backpressure(self, b=0.0, r=0.0, aw=0.0, w=0.0, ar=0.0):
        """Random pause probabilities: b and r lower BREADY/RREADY, aw/w/ar delay VALID."""
        pairs = ((self.wr.b_channel, b), (self.rd.r_channel, r), (self.wr.aw_channel, aw),
                 (self.wr.w_channel, w), (self.rd.ar_channel, ar))
        for chan, prob in pairs:
            if prob > 0:
                chan.set_pause_generator(random_pause(self.rng, prob))
            else:
                chan.clear_pause_generator()
                chan.pause = False

    async def write32(self, addr, data):
        rsp = await self.master.write(addr, int(data & 0xFFFFFFFF).to_bytes(4, "little"))
        return int(rsp.resp)

    async def read32(self, addr):
        rsp = await self.master.read(addr, 4)
        return int.from_bytes(rsp.data, "little"), int(rsp.resp)

    async def _wait_handshake(self, name, limit=1000):
        """Wait for the <name>valid/<name>ready handshake (rising edge after it)."""
        valid = self.sig(f"{name}valid")
        ready = self.sig(f"{name}ready")
        for _ in range(limit):
            await RisingEdge(self.clock)
            if int(valid.value) and int(ready.value):
                return True
        return False

    async def write_ordered(self, addr, data, order="aw_first", gap=3):
        """One write with AW and W presented in the given order. Returns (resp, ok) where ok
        says whether the first channel's handshake was seen before the second was offered.
        With "aw_first" the subordinate must accept AW while W is not yet valid."""
        aw_ch = self.wr.aw_channel
        w_ch = self.wr.w_channel
        first, second, first_name = {
            "aw_first": (aw_ch, w_ch, "aw"),
            "w_first": (w_ch, aw_ch, "w"),
            "together": (None, None, None),
        }[order]
        if first is None:
            return await self.write32(addr, data), True
        second.pause = True
        ev = self.master.init_write(addr, int(data & 0xFFFFFFFF).to_bytes(4, "little"))
        ok = await self._wait_handshake(first_name)
        for _ in range(gap):
            await RisingEdge(self.clock)
        second.pause = False
        await ev.wait()
        return int(ev.data.resp), ok
