"""RF sample-port driver: drives rf_valid / rf_i / rf_q of up to four ports on the sample
clock from NumPy arrays of 4-bit port codes, with optional gaps in valid.

RfBus names the handles: either one packed vector per field for all ports (valid[p],
i[4p+3:4p], q[4p+3:4p]) or a list of per-port handles. The driver changes its outputs just
after the rising edge of the sample clock, so the design samples them at the next edge. While
valid is low the I and Q lines carry random codes (the design must ignore them).

RfBurst is the sequence item: one port's samples and an optional valid pattern (one entry a
cycle; a sample is sent in each cycle whose entry is true, the pattern repeats if short).
"""

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import RisingEdge

import acg_seed

SMP_CODE_W = 4


class RfBus:
    """Handles of the RF ports: clk, and valid/i/q as packed vectors or per-port lists."""

    def __init__(self, clk, valid, i, q, num_ports=1):
        self.clk = clk
        self.valid = valid
        self.i = i
        self.q = q
        self.num_ports = num_ports
        self.per_port = isinstance(valid, (list, tuple))

    def drive(self, valid, i, q):
        """valid, i, q: per-port lists of ints."""
        if self.per_port:
            for p in range(self.num_ports):
                self.valid[p].value = valid[p]
                self.i[p].value = i[p]
                self.q[p].value = q[p]
            return
        v = 0
        iv = 0
        qv = 0
        for p in range(self.num_ports):
            v |= (valid[p] & 1) << p
            iv |= (i[p] & 0xF) << (SMP_CODE_W * p)
            qv |= (q[p] & 0xF) << (SMP_CODE_W * p)
        self.valid.value = v
        self.i.value = iv
        self.q.value = qv

    def sample(self):
        """Current per-port (valid, i, q) lists as seen on the handles."""
        if self.per_port:
            return ([int(self.valid[p].value) for p in range(self.num_ports)],
                    [int(self.i[p].value) for p in range(self.num_ports)],
                    [int(self.q[p].value) for p in range(self.num_ports)])
        v = int(self.valid.value)
        iv = int(self.i.value)
        qv = int(self.q.value)
        return ([(v >> p) & 1 for p in range(self.num_ports)],
                [(iv >> (SMP_CODE_W * p)) & 0xF for p in range(self.num_ports)],
                [(qv >> (SMP_CODE_W * p)) & 0xF for p in range(self.num_ports)])


class RfBurst(pyuvm.uvm_sequence_item):
    """Samples for one port: i_code/q_code arrays and an optional valid pattern."""

    def __init__(self, name="rf_burst", port=0, i_code=None, q_code=None, valid=None):
        super().__init__(name)
        self.port = port
        self.i_code = np.asarray(i_code, dtype=np.uint8)
        self.q_code = np.asarray(q_code, dtype=np.uint8)
        self.valid = None if valid is None else np.asarray(valid, dtype=bool)

    def __len__(self):
        return len(self.i_code)


def gap_pattern(n_cycles, gap_prob, seed):
    """Valid pattern with random single-cycle gaps (probability gap_prob a cycle)."""
    rng = np.random.default_rng(acg_seed.seed(seed))
    return rng.random(n_cycles) >= gap_prob


class RfDriver(pyuvm.uvm_driver):
    """Drives the queued bursts of every port in parallel, one sample a cycle per port."""

    bus = None  # RfBus, set by the agent before the build phase
    seed = 1

    def build_phase(self):
        self.idle_rng = np.random.default_rng(acg_seed.seed(self.seed))
        self.queues = [[] for _ in range(self.bus.num_ports)]
        self.pos = [0] * self.bus.num_ports  # next sample of the head burst
        self.cyc = [0] * self.bus.num_ports  # cycle within the head burst's pattern
        self.sent = [0] * self.bus.num_ports
        self.enabled = True

    def idle(self):
        return all(not q for q in self.queues)

    def push(self, burst):
        """Queue a burst directly (sequences use the sequence-item port)."""
        self.queues[burst.port].append(burst)

    def flush(self):
        """Drop everything queued (reset under traffic)."""
        self.queues = [[] for _ in range(self.bus.num_ports)]
        self.pos = [0] * self.bus.num_ports
        self.cyc = [0] * self.bus.num_ports

    async def _items(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            self.push(item)
            self.seq_item_port.item_done()

    def _next(self, p):
        """(valid, i, q) for port p in this cycle."""
        rnd = int(self.idle_rng.integers(0, 256))
        idle = (0, rnd & 0xF, rnd >> 4)
        if not self.enabled or not self.queues[p]:
            return idle
        b = self.queues[p][0]
        ok = True if b.valid is None else bool(b.valid[self.cyc[p] % len(b.valid)])
        self.cyc[p] += 1
        if not ok:
            return idle
        k = self.pos[p]
        out = (1, int(b.i_code[k]), int(b.q_code[k]))
        self.pos[p] += 1
        self.sent[p] += 1
        if self.pos[p] >= len(b):
            self.queues[p].pop(0)
            self.pos[p] = 0
            self.cyc[p] = 0
        return out

    async def run_phase(self):
        cocotb.start_soon(self._items())
        n = self.bus.num_ports
        self.bus.drive([0] * n, [0] * n, [0] * n)
        while True:
            await RisingEdge(self.bus.clk)
            vals = [self._next(p) for p in range(n)]
            self.bus.drive([v[0] for v in vals], [v[1] for v in vals], [v[2] for v in vals])
