"""acg_reg_bridge: register accesses between asynchronous domains against a behavioural
register file in the destination domain; destination held in reset answers err (no hang);
resets of either side in the middle of a transfer leave neither side hung; a destination
reset right after the destination performed an access does not make it perform it again.

The destination register file (RegFileResponder: 32 registers at 0x00100, other addresses
err = 1, random response delay) is the far side. A Python copy of the register file predicts
every read, the err bit and the effect of each write (byte strobes honoured). Each source
access must be answered within ACCESS_LIMIT source cycles and must reach the destination
exactly once. Clock ratios: bus to core, bus to sample, near equal with jitter, slow source.
"""

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge, Timer

import acg_seed
from acg_env.bus_regport import RegAccessTimeout, RegFileResponder, RegPortMaster, merge_bytes
from cc.cc_util import Checker, VarClock, with_watchdog

SEED = 51
WATCHDOG_CYCLES = 300000        # source clock cycles
ACCESS_LIMIT = 400              # source cycles for one access, any phase
REG_BASE = 0x00100
REG_WORDS = 32


def random_access(rng):
    write = bool(rng.random() < 0.5)
    if rng.random() < 0.1:
        addr = int(rng.choice([0x00000, 0x000FC, REG_BASE + 4 * REG_WORDS, 0xFFFFC]))
    else:
        addr = REG_BASE + 4 * int(rng.integers(0, REG_WORDS))
    addr |= int(rng.integers(0, 4))       # address bits [1:0] are ignored by the far side
    wdata = int(rng.integers(0, 2 ** 32))
    wstrb = 0xF if rng.random() < 0.7 else int(rng.integers(0, 16))
    return write, addr, wdata, wstrb


class Model:
    def __init__(self):
        self.regs = [0] * REG_WORDS

    def index(self, addr):
        off = (addr & ~3) - REG_BASE
        return off // 4 if 0 <= off < 4 * REG_WORDS else None

    def access(self, write, addr, wdata, wstrb):
        idx = self.index(addr)
        if idx is None:
            return 0, 1
        if write:
            self.regs[idx] = merge_bytes(self.regs[idx], wdata, wstrb)
            return None, 0
        return self.regs[idx], 0


async def body(dut):
    rng = np.random.default_rng(acg_seed.seed(SEED))
    chk = Checker(dut._log)
    dut.src_rst_n.value = 0
    dut.dst_rst_n.value = 0
    master = RegPortMaster(dut, "src_", dut.src_clk, timeout=ACCESS_LIMIT)
    far = RegFileResponder(dut, "dst_", dut.dst_clk, dut.dst_rst_n, REG_BASE, REG_WORDS,
                           np.random.default_rng(acg_seed.seed(SEED + 3)), max_wait=3)
    sclk = VarClock(dut.src_clk, 2500, seed=SEED + 1).start()
    dclk = VarClock(dut.dst_clk, 2444, seed=SEED + 2).start()
    await Timer(60000, unit="ps")
    dut.src_rst_n.value = 1
    dut.dst_rst_n.value = 1
    for _ in range(20):
        await RisingEdge(dut.src_clk)
    model = Model()

    async def checked(write, addr, wdata, wstrb, tag):
        n_far = len(far.log)
        try:
            rdata, err, cycles = await master.access(addr, write, wdata, wstrb)
        except RegAccessTimeout as exc:
            chk.check(False, f"{tag}: {exc}")
            return None
        exp_rdata, exp_err = model.access(write, addr, wdata, wstrb)
        chk.check(err == exp_err, f"{tag}: err {err} for 0x{addr:05x}, expected {exp_err}")
        if not write:
            chk.check(rdata == exp_rdata, f"{tag}: read 0x{addr:05x} = 0x{rdata:08x}, "
                      f"expected 0x{exp_rdata:08x}")
        chk.check(len(far.log) == n_far + 1,
                  f"{tag}: {len(far.log) - n_far} destination accesses for one source access")
        if len(far.log) == n_far + 1:
            chk.check(far.log[-1] == (int(write), addr, wdata & 0xFFFFFFFF, wstrb)
                      or (not write and far.log[-1][:2] == (0, addr)),
                      f"{tag}: destination saw {far.log[-1]}")
        return cycles

    # Traffic under clock ratios: (src period, dst period, jitter, accesses)
    phases = [(2500, 2444, 0.0, 300), (2500, 12220, 0.0, 150), (2500, 2600, 0.3, 300),
              (4000, 2444, 0.2, 300), (7000, 4000, 0.0, 150)]
    for sp, dp, jit, n in phases:
        sclk.period_ps, dclk.period_ps = sp, dp
        sclk.jitter = dclk.jitter = jit
        lat = []
        for _ in range(n):
            cycles = await checked(*random_access(rng), tag=f"{sp}/{dp}")
            if cycles is not None:
                lat.append(cycles)
            if rng.random() < 0.3:
                for _ in range(int(rng.integers(1, 10))):
                    await RisingEdge(dut.src_clk)
        dut._log.info("src %d ps dst %d ps jitter %.2f: %d accesses, %d..%d source cycles",
                      sp, dp, jit, n, min(lat), max(lat))
    sclk.jitter = dclk.jitter = 0.0
    sclk.period_ps, dclk.period_ps = 2500, 2444

    # Destination held in reset: every access answers err = 1, rdata = 0, changes nothing.
    dut.dst_rst_n.value = 0
    for _ in range(20):
        await RisingEdge(dut.src_clk)
    n_far = len(far.log)
    for k in range(40):
        write, addr, wdata, wstrb = random_access(rng)
        try:
            rdata, err, cycles = await master.access(addr, write, wdata, wstrb)
        except RegAccessTimeout as exc:
            chk.check(False, f"destination in reset: {exc}")
            continue
        chk.check(err == 1 and rdata == 0,
                  f"destination in reset: answer err {err} rdata 0x{rdata:08x}")
        chk.check(cycles <= 2, f"destination in reset: answered after {cycles} cycles")
    chk.check(len(far.log) == n_far, "destination saw accesses while held in reset")
    dut._log.info("destination in reset: 40 accesses answered err = 1")
    dut.dst_rst_n.value = 1
    model = Model()                      # the destination register file was reset
    for _ in range(40):
        await RisingEdge(dut.src_clk)
    for _ in range(60):
        await checked(*random_access(rng), tag="after destination reset")

    # Destination reset in the middle of transfers: no hang; an access cut by it is answered
    # (err = 1, or its completed response); the register file restarts from reset.
    for k in range(12):
        write, addr, wdata, wstrb = random_access(rng)
        task = cocotb.start_soon(master.access(addr, write, wdata, wstrb))
        await Timer(int(rng.integers(500, 30000)), unit="ps")
        dut.dst_rst_n.value = 0
        await Timer(int(rng.integers(20000, 60000)), unit="ps")
        dut.dst_rst_n.value = 1
        try:
            rdata, err, _ = await task
        except RegAccessTimeout as exc:
            chk.check(False, f"destination reset in transfer {k}: {exc}")
        model = Model()
        for _ in range(40):
            await RisingEdge(dut.src_clk)
        for _ in range(10):
            await checked(*random_access(rng), tag=f"after destination reset in transfer {k}")
    dut._log.info("destination reset in transfer: 12 cases, no hang, traffic resumed")

    # Short destination reset just after the destination performed an access, while the
    # source still holds the request level: after the reset the destination must wait for
    # that level to fall and must not perform the access a second time.
    for k in range(8):
        write, addr, wdata, wstrb = random_access(rng)
        n_far = len(far.log)
        task = cocotb.start_soon(master.access(addr, write, wdata, wstrb))
        while len(far.log) == n_far:
            await RisingEdge(dut.dst_clk)
        for _ in range(k % 3):
            await RisingEdge(dut.dst_clk)
        # Held over one destination edge, so that the register file sees it and clears.
        dut.dst_rst_n.value = 0
        await RisingEdge(dut.dst_clk)
        await Timer(100 + 300 * k, unit="ps")
        dut.dst_rst_n.value = 1
        try:
            await task
        except RegAccessTimeout as exc:
            chk.check(False, f"destination reset after access {k}: {exc}")
        for _ in range(40):
            await RisingEdge(dut.src_clk)
        chk.check(len(far.log) == n_far + 1,
                  f"destination reset after access {k}: {len(far.log) - n_far} destination "
                  "accesses for one source access")
        model = Model()
        for _ in range(5):
            await checked(*random_access(rng), tag=f"after destination reset after access {k}")
    dut._log.info("destination reset after an access: 8 cases, no access repeated")

    # Source reset in the middle of transfers: the cut access may still be performed (its
    # response is dropped); the next accesses work. A cut write leaves its register either
    # unchanged or written: read it back and accept either.
    for k in range(12):
        write, addr, wdata, wstrb = random_access(rng)
        idx = model.index(addr)
        old = model.regs[idx] if idx is not None else None
        task = cocotb.start_soon(master.access(addr, write, wdata, wstrb))
        await Timer(int(rng.integers(500, 20000)), unit="ps")
        dut.src_rst_n.value = 0
        task.cancel()
        master.lock = cocotb.triggers.Lock()
        master.idle()
        await Timer(int(rng.integers(5000, 20000)), unit="ps")
        dut.src_rst_n.value = 1
        for _ in range(10):
            await RisingEdge(dut.src_clk)
        if write and idx is not None:
            try:
                rdata, err, _ = await master.access(addr & ~3, False)
            except RegAccessTimeout as exc:
                chk.check(False, f"source reset in transfer {k}: {exc}")
                continue
            new = merge_bytes(old, wdata, wstrb)
            chk.check(err == 0 and rdata in (old, new),
                      f"source reset in write {k}: register 0x{rdata:08x}, "
                      f"expected 0x{old:08x} or 0x{new:08x}")
            model.regs[idx] = rdata
        for _ in range(10):
            await checked(*random_access(rng), tag=f"after source reset in transfer {k}")
    dut._log.info("source reset in transfer: 12 cases, no hang, traffic resumed")
    chk.check(not far.protocol_errors, f"destination port protocol: {far.protocol_errors[:3]}")
    chk.final(min_checks=3000)


@cocotb.test()
async def reg_bridge(dut):
    await with_watchdog(body(dut), dut.src_clk, WATCHDOG_CYCLES, "reg_bridge")
