"""AXI4 write-only memory model for the block's AXI4 manager port, layered on cocotbext-axi.

AxiMemWrite is cocotbext-axi's AxiRamWrite (AW, W and B sinks/sources, byte memory) with:
- error injection: add_error_region(lo, hi, resp) makes every burst whose address range
  overlaps [lo, hi) answer SLVERR or DECERR; an errored burst writes nothing to memory;
- random backpressure: set_backpressure(aw=p, w=p, b=p) lowers AWREADY and WREADY, and holds
  back BVALID, each in a random p fraction of cycles (fixed seed);
- several responses pending at once, released after a random delay (b_delay) and returned
  out of order across IDs but in order within one ID, as AXI4 allows;
- per-ID response hold: hold_b(ids) keeps the responses of those IDs back (the other IDs go
  on) until release_b() or unblock(), so that a ring's bursts stay outstanding by
  construction;
- a log of every burst (BurstLog: ID, address, beats, data, response) for scoreboards.
The model checks what a subordinate may rely on: INCR or FIXED bursts no wider than the
bus, no 4 KiB crossing, WLAST on the last beat. A violation is recorded in self.errors.
"""

import logging
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiRamWrite, AxiResp, AxiWriteBus
from cocotbext.axi.constants import AxiBurstType

import acg_seed

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3


@dataclass
class BurstLog:
    """One write burst as the memory saw it."""
    awid: int
    addr: int
    beats: int
    size: int
    data: list = field(default_factory=list)   # int per beat
    strb: list = field(default_factory=list)   # int per beat
    resp: int = RESP_OKAY


def random_pause(rng, prob):
    """Endless generator for cocotbext-axi pause inputs: True in a prob fraction of cycles."""
    while True:
        yield bool(rng.random() < prob)


class AxiMemWrite(AxiRamWrite):
    """Write-only AXI4 memory with error regions, backpressure and delayed responses."""

    def __init__(self, dut, prefix, clock, reset, size=2**40, seed=1, b_delay=(0, 0),
                 reset_active_level=False):
        bus = AxiWriteBus.from_prefix(dut, prefix)
        self.rng = np.random.default_rng(acg_seed.seed(seed))
        self.err_regions = []
        self.bursts = []
        self.errors = []
        self.b_delay = b_delay
        self._b_pending = {}        # awid -> list of [release_cycle, b object]
        self._b_held = set()        # IDs whose responses are held back (hold_b)
        self._cycle = 0
        self._b_cr = None
        self._cycle_cr = None
        super().__init__(bus, clock, reset, reset_active_level=reset_active_level, size=size)
        # AW is accepted well ahead of W so that an always-ready memory never stalls AW.
        self.aw_channel.queue_occupancy_limit = 16
        self.log.setLevel(logging.WARNING)

    # ---- configuration -------------------------------------------------------------------
    def add_error_region(self, lo, hi, resp=RESP_SLVERR):
        """Answer resp for every burst touching [lo, hi)."""
        self.err_regions.append((lo, hi, resp))

    def clear_error_regions(self):
        self.err_regions = []

    def set_backpressure(self, aw=0.0, w=0.0, b=0.0):
        """Random backpressure probabilities per channel (0 = always ready / never held)."""
        for chan, prob in ((self.aw_channel, aw), (self.w_channel, w), (self.b_channel, b)):
            if prob > 0:
                chan.set_pause_generator(random_pause(self.rng, prob))
            else:
                chan.clear_pause_generator()
                chan.pause = False

    def block(self, aw=True, w=True, b=False):
        """Hold the given channels (AWREADY / WREADY low, BVALID held back) until unblock()."""
        for chan, on in ((self.aw_channel, aw), (self.w_channel, w), (self.b_channel, b)):
            if on:
                chan.clear_pause_generator()
                chan.pause = True

    def unblock(self):
        self.set_backpressure(0.0, 0.0, 0.0)
        self._b_held = set()

    def hold_b(self, ids):
        """Hold back the B responses of the given AXI IDs (the bursts stay outstanding; W is
        still taken and written) until release_b() or unblock(); other IDs are not affected."""
        self._b_held = set(self._b_held) | set(ids)

    def release_b(self):
        """Return the responses held by hold_b(), each once its delay has passed."""
        self._b_held = set()

    def held(self, awid):
        """Responses of one ID formed and not yet handed to the B channel."""
        return len(self._b_pending.get(awid, []))

    def resp_for(self, lo, hi):
        for r_lo, r_hi, resp in self.err_regions:
            if lo < r_hi and r_lo < hi:
                return resp
        return RESP_OKAY

    def _check(self, cond, msg):
        if not cond:
            self.errors.append(msg)
            self.log.error(msg)

    # ---- processes -----------------------------------------------------------------------
    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            for cr in (self._b_cr, self._cycle_cr):
                if cr is not None:
                    cr.kill()
            self._b_cr = None
            self._cycle_cr = None
            self._b_pending = {}
        elif self._b_cr is None:
            self._cycle_cr = cocotb.start_soon(self._count_cycles())
            self._b_cr = cocotb.start_soon(self._process_b())

    async def _count_cycles(self):
        while True:
            await RisingEdge(self.clock)
            self._cycle += 1

    async def _process_write(self):
        while True:
            aw = await self.aw_channel.recv()
            awid = int(aw.awid)
            addr = int(aw.awaddr)
            beats = int(aw.awlen) + 1
            size = int(aw.awsize)
            burst = int(aw.awburst)
            num_bytes = 2 ** size
            self._check(num_bytes <= self.byte_lanes, f"AWSIZE {size} wider than the bus")
            self._check(burst in (AxiBurstType.INCR, AxiBurstType.FIXED),
                        f"AWBURST {burst} not supported by the memory")
            aligned = (addr // num_bytes) * num_bytes
            total = num_bytes * beats
            if burst == AxiBurstType.INCR:
                self._check(0x1000 - (aligned & 0xFFF) >= total,
                            f"burst at 0x{addr:x} of {beats} beats crosses 4 KiB")
            resp = self.resp_for(aligned, aligned + (total if burst == AxiBurstType.INCR
                                                     else num_bytes))
            log = BurstLog(awid, addr, beats, size, resp=resp)
            cur = aligned
            for n in range(beats):
                w = await self.w_channel.recv()
                data = int(w.wdata)
                strb = int(w.wstrb)
                last = int(w.wlast)
                log.data.append(data)
                log.strb.append(strb)
                self._check(last == (n == beats - 1),
                            f"WLAST={last} on beat {n} of {beats} (AW 0x{addr:x})")
                if resp == RESP_OKAY:
                    self._write_beat(cur, num_bytes, data, strb)
                if burst == AxiBurstType.INCR:
                    cur += num_bytes
            self.bursts.append(log)
            b = self.b_channel._transaction_obj()
            b.bid = awid
            b.bresp = AxiResp(resp)
            lo, hi = self.b_delay
            delay = int(self.rng.integers(lo, hi + 1)) if hi > lo else lo
            self._b_pending.setdefault(awid, []).append([self._cycle + delay, b])

    def _write_beat(self, cur, num_bytes, data, strb):
        """Write the strobed bytes of one beat; a narrow beat uses only its own lanes."""
        word = (cur // self.byte_lanes) * self.byte_lanes
        raw = data.to_bytes(self.byte_lanes, "little")
        lane_lo = cur - word
        lane_hi = lane_lo + num_bytes
        if lane_lo == 0 and lane_hi == self.byte_lanes and strb == self.strb_mask:
            self.write(word % self.size, raw)
            return
        for lane in range(lane_lo, lane_hi):
            if (strb >> lane) & 1:
                self.write((word + lane) % self.size, raw[lane:lane + 1])

    async def _process_b(self):
        """Release due responses: one ID chosen at random among those whose oldest response
        is due, so responses of different IDs come back out of order."""
        while True:
            await RisingEdge(self.clock)
            if self.b_channel.full():
                continue
            due = [i for i, q in self._b_pending.items()
                   if q and q[0][0] <= self._cycle and i not in self._b_held]
            if not due:
                continue
            awid = due[int(self.rng.integers(len(due)))]
            _, b = self._b_pending[awid].pop(0)
            self.b_channel.send_nowait(b)

    def outstanding(self):
        """Responses formed but not yet handed to the B channel."""
        return sum(len(q) for q in self._b_pending.values())
