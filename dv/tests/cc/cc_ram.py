"""acg_ram_sp and acg_ram_1r1w against a Python array, with and without ACG_ASAP7.

Single port: every address is written once, then random reads, writes and idle cycles. A read
returns the word at its address from the edge after the read, and the read data is held
through later write and idle cycles until the next read (no write-through). One-write
one-read: a write and a read in the same cycle at different addresses (never the same, which
the cell forbids), random enables; the read returns the stored word (not the word being
written elsewhere in that cycle) and is held until the next read. With ACG_ASAP7 the arrays
above 4,096 bits are built from the macro models, whose outputs are undefined after a write or
an idle cycle, so the test also checks that the wrappers hold the read data themselves.
"""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import acg_seed
from cc.cc_util import Checker, with_watchdog

SEED = 81
WATCHDOG_CYCLES = 60000


async def body(dut):
    sp_words, tp_words = int(os.environ["CC_SP_WORDS"]), int(os.environ["CC_TP_WORDS"])
    sp_w, tp_w = len(dut.sp_wdata), len(dut.tp_wr_data)
    rng = np.random.default_rng(acg_seed.seed(SEED))
    chk = Checker(dut._log)
    for s in (dut.sp_req, dut.sp_we, dut.sp_addr, dut.sp_wdata, dut.tp_wr_en, dut.tp_wr_addr,
              dut.tp_wr_data, dut.tp_rd_en, dut.tp_rd_addr):
        s.value = 0
    Clock(dut.clk, 2444, unit="ps").start()
    for _ in range(4):
        await RisingEdge(dut.clk)

    def rnd(w):
        v = 0
        for k in range(0, w, 32):
            v |= int(rng.integers(0, 2 ** 32)) << k
        return v & ((1 << w) - 1)

    sp_mem, tp_mem = {}, {}
    sp_hold = None      # expected rdata (None: unknown)
    tp_hold = None
    sp_next = tp_next = None
    fill = max(sp_words, tp_words)
    cycles = fill + 6000
    sp_reads = tp_reads = 0
    for cyc in range(cycles):
        await FallingEdge(dut.clk)
        # expected outputs of the edge that just passed
        sp_hold = sp_next if sp_next is not None else sp_hold
        tp_hold = tp_next if tp_next is not None else tp_hold
        sp_next = tp_next = None
        # single-port stimulus
        if cyc < sp_words:
            req, we, addr = 1, 1, cyc
        else:
            req = int(rng.random() < 0.8)
            we = int(rng.random() < 0.4)
            addr = int(rng.integers(0, sp_words))
        data = rnd(sp_w)
        dut.sp_req.value = req
        dut.sp_we.value = we
        dut.sp_addr.value = addr
        dut.sp_wdata.value = data
        if req and we:
            sp_mem[addr] = data
        elif req:
            sp_next = sp_mem.get(addr, "x")
        # one-write one-read stimulus
        if cyc < tp_words:
            wen, waddr, ren, raddr = 1, cyc, 0, 0
        else:
            wen = int(rng.random() < 0.6)
            ren = int(rng.random() < 0.7)
            waddr = int(rng.integers(0, tp_words))
            raddr = int(rng.integers(0, tp_words))
            if wen and ren and raddr == waddr:
                raddr = (raddr + 1) % tp_words
        wdata = rnd(tp_w)
        dut.tp_wr_en.value = wen
        dut.tp_wr_addr.value = waddr
        dut.tp_wr_data.value = wdata
        dut.tp_rd_en.value = ren
        dut.tp_rd_addr.value = raddr
        if ren:
            tp_next = tp_mem.get(raddr, "x")
        if wen:
            tp_mem[waddr] = wdata
        await ReadOnly()
        if sp_hold not in (None, "x"):
            got = int(dut.sp_rdata.value)
            chk.check(got == sp_hold, f"sp cycle {cyc}: rdata 0x{got:x}, expected 0x{sp_hold:x}")
            sp_reads += 1
        if tp_hold not in (None, "x"):
            got = int(dut.tp_rd_data.value)
            chk.check(got == tp_hold, f"1r1w cycle {cyc}: rdata 0x{got:x}, expected "
                      f"0x{tp_hold:x}")
            tp_reads += 1
    dut._log.info("ACG_ASAP7 %s: sp %d x %d, 1r1w %d x %d: %d and %d read-data checks",
                  os.environ.get("CC_ASAP7", "0"), sp_words, sp_w, tp_words, tp_w, sp_reads,
                  tp_reads)
    chk.final(min_checks=8000)


@cocotb.test()
async def ram(dut):
    await with_watchdog(body(dut), dut.clk, WATCHDOG_CYCLES, "ram")
