"""Gate-level tests of acg_top (smallest configuration), cocotb on Icarus Verilog.

The synthesized netlist has the struct ports of acg_top as plain vectors; the field tables
below give their layout (acg_pkg: acg_axil_req_t, acg_axil_rsp_t, acg_axi_req_t,
acg_axi_rsp_t, first field most significant), and the tests fail if a table's width differs
from the netlist's port.

gl_reset: from the simulator's initial state (every flop and net X, inputs undriven) the
three resets are asserted, the clocks started, the other inputs driven idle; the resets are
released on their own clock, and for GL_KNOWN_CYCLES bus cycles after the last release every
control output (the valid and ready signals of the AXI4-Lite subordinate and the AXI4 write
manager, wlast, QACCEPTn, QDENY, QACTIVE and every interrupt line) must be 0 or 1 in every
bus cycle. Then the documented reset values of registers in the three clock domains are read
through AXI4-Lite (ID, VERSION, CONFIG_ID from its field table, SCRATCH, CG_EN, QCH_STATUS,
DMA_STATUS, the front-end port's DECIM and GAIN, SBUF_CONFIG), SCRATCH is written and read
back with two patterns, and every response must be OKAY with known data.
"""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from acg_env.env_base import PERIOD_BUS_PS, PERIOD_CORE_PS, PERIOD_SAMPLE_PS
from acg_env.regs_env import (A_CG_EN, A_CONFIG_ID, A_DMA_STATUS, A_ID, A_QCH_STATUS,
                              A_SCRATCH, A_VERSION, CFG_PARAMS, CONFIG_ID_DOC, FE_BASE,
                              FE_DECIM, FE_GAIN, SB_BASE, SB_CONFIG, SB_CONFIG_DOC, config_id)

CFG = os.environ.get("ACG_CFG", "small")
GL_KNOWN_CYCLES = int(os.environ.get("GL_KNOWN_CYCLES", "200"))
RESET_CYCLES = 8
OKAY = 0

# acg_pkg widths
AXIL_ADDR_W, AXIL_DATA_W, AXIL_STRB_W = 20, 32, 4
AXI_ID_W, AXI_ADDR_W, AXI_DATA_W, AXI_STRB_W, AXI_LEN_W = 2, 40, 128, 16, 8

# (field, width), most significant first, as declared in acg_pkg
AXIL_REQ = [("awaddr", AXIL_ADDR_W), ("awprot", 3), ("awvalid", 1), ("wdata", AXIL_DATA_W),
            ("wstrb", AXIL_STRB_W), ("wvalid", 1), ("bready", 1), ("araddr", AXIL_ADDR_W),
            ("arprot", 3), ("arvalid", 1), ("rready", 1)]
AXIL_RSP = [("awready", 1), ("wready", 1), ("bresp", 2), ("bvalid", 1), ("arready", 1),
            ("rdata", AXIL_DATA_W), ("rresp", 2), ("rvalid", 1)]
AXI_REQ = [("awid", AXI_ID_W), ("awaddr", AXI_ADDR_W), ("awlen", AXI_LEN_W), ("awsize", 3),
           ("awburst", 2), ("awlock", 1), ("awcache", 4), ("awprot", 3), ("awqos", 4),
           ("awvalid", 1), ("wdata", AXI_DATA_W), ("wstrb", AXI_STRB_W), ("wlast", 1),
           ("wvalid", 1), ("bready", 1)]
AXI_RSP = [("awready", 1), ("wready", 1), ("bid", AXI_ID_W), ("bresp", 2), ("bvalid", 1)]

# Control outputs that must be known after reset: (port, field or None for every bit)
CONTROL = [("axil_rsp_o", "awready"), ("axil_rsp_o", "wready"), ("axil_rsp_o", "bvalid"),
           ("axil_rsp_o", "arready"), ("axil_rsp_o", "rvalid"), ("axi_req_o", "awvalid"),
           ("axi_req_o", "wvalid"), ("axi_req_o", "wlast"), ("axi_req_o", "bready"),
           ("qacceptn_o", None), ("qdeny_o", None), ("qactive_o", None), ("irq_o", None)]
LAYOUT = {"axil_req_i": AXIL_REQ, "axil_rsp_o": AXIL_RSP, "axi_req_o": AXI_REQ,
          "axi_rsp_i": AXI_RSP}
RESETS = [("rst_smp_ni", "clk_smp_i"), ("rst_core_ni", "clk_core_i"), ("rst_bus_ni", "clk_bus_i")]


def offsets(fields):
    """{field: (lsb, width)} of a packed struct, first field most significant."""
    out = {}
    lsb = sum(w for _, w in fields)
    for name, w in fields:
        lsb -= w
        out[name] = (lsb, w)
    return out


def check_widths(dut):
    for port, fields in LAYOUT.items():
        want = sum(w for _, w in fields)
        got = len(getattr(dut, port))
        if got != want:
            raise AssertionError(f"netlist port {port}: {got} bits, acg_pkg layout {want}")


class Packed:
    """A packed struct input port driven field by field."""

    def __init__(self, handle, fields):
        self.h = handle
        self.off = offsets(fields)
        self.val = 0

    def set(self, **kw):
        for name, v in kw.items():
            lsb, w = self.off[name]
            self.val = (self.val & ~(((1 << w) - 1) << lsb)) | ((v & ((1 << w) - 1)) << lsb)
        self.h.value = self.val


def field_str(handle, fields, name):
    """Binary string (MSB first) of one field of a packed output port; may hold x or z."""
    s = str(handle.value)
    n = len(s)
    lsb, w = offsets(fields)[name]
    return s[n - lsb - w:n - lsb]


def field_int(handle, fields, name):
    s = field_str(handle, fields, name)
    if any(c not in "01" for c in s):
        raise AssertionError(f"{handle._name}.{name} = {s}: not known")
    return int(s, 2)


def unknown_controls(dut):
    bad = []
    for port, name in CONTROL:
        h = getattr(dut, port)
        s = str(h.value) if name is None else field_str(h, LAYOUT[port], name)
        if any(c not in "01" for c in s):
            bad.append(f"{port}{'.' + name if name else ''}={s}")
    return bad


async def start(dut):
    """Inputs idle, resets asserted from the initial X state, clocks started; returns the
    AXI4-Lite request and AXI4 response drivers."""
    check_widths(dut)
    for rst, _ in RESETS:
        getattr(dut, rst).value = 0
    dut.test_mode_i.value = 0
    dut.rf_valid_i.value = 0
    dut.rf_i_i.value = 0
    dut.rf_q_i.value = 0
    dut.time_capture_i.value = 0
    dut.qreqn_i.value = 1
    req = Packed(dut.axil_req_i, AXIL_REQ)
    req.set()
    rsp = Packed(dut.axi_rsp_i, AXI_RSP)
    rsp.set(awready=1, wready=1)
    await Timer(1, unit="ns")
    for clk, period in (("clk_smp_i", PERIOD_SAMPLE_PS), ("clk_core_i", PERIOD_CORE_PS),
                        ("clk_bus_i", PERIOD_BUS_PS)):
        Clock(getattr(dut, clk), period, unit="ps").start()
    return req, rsp


async def release_resets(dut):
    for rst, clk in RESETS:
        for _ in range(RESET_CYCLES):
            await RisingEdge(getattr(dut, clk))
        await FallingEdge(getattr(dut, clk))
        getattr(dut, rst).value = 1


class AxilMaster:
    """AXI4-Lite manager on the packed request port, one transaction at a time (bus clock).
    Inputs change only after a falling edge; the outputs settled after that change (ReadOnly)
    are the values that the next rising edge samples, so a valid and ready both high there
    is a handshake at that rising edge."""

    def __init__(self, dut, req, timeout=2000):
        self.dut = dut
        self.req = req
        self.timeout = timeout

    def _rsp(self, name):
        return field_int(self.dut.axil_rsp_o, AXIL_RSP, name)

    async def _handshake(self, what, fields):
        """Wait until every field of 'fields' (ready or valid names) has been seen high at a
        rising edge; the request's valids stay high until their own handshake. Returns the
        response fields sampled at the handshake of the last one."""
        clk = self.dut.clk_bus_i
        pending = dict(fields)  # output field -> request field to clear after its handshake
        seen = {}
        for _ in range(self.timeout):
            await ReadOnly()
            done = [f for f in pending if self._rsp(f)]
            for f in done:
                seen[f] = {n: self._rsp(n) for n in ("bresp", "rdata", "rresp")
                           if f in ("bvalid", "rvalid")}
            await FallingEdge(clk)
            if done:
                self.req.set(**{pending.pop(f): 0 for f in done})
            if not pending:
                return seen
        raise AssertionError(f"AXI4-Lite {what}: no handshake of {', '.join(pending)} within "
                             f"{self.timeout} bus cycles")

    async def write(self, addr, data):
        await FallingEdge(self.dut.clk_bus_i)
        self.req.set(awaddr=addr, awvalid=1, wdata=data, wstrb=0xF, wvalid=1)
        await self._handshake(f"write 0x{addr:05x}", {"awready": "awvalid", "wready": "wvalid"})
        self.req.set(bready=1)
        seen = await self._handshake(f"write 0x{addr:05x}", {"bvalid": "bready"})
        return seen["bvalid"]["bresp"]

    async def read(self, addr):
        await FallingEdge(self.dut.clk_bus_i)
        self.req.set(araddr=addr, arvalid=1)
        await self._handshake(f"read 0x{addr:05x}", {"arready": "arvalid"})
        self.req.set(rready=1)
        seen = await self._handshake(f"read 0x{addr:05x}", {"rvalid": "rready"})
        return seen["rvalid"]["rdata"], seen["rvalid"]["rresp"]


@cocotb.test()
async def gl_reset(dut):
    """Control outputs known in every bus cycle after the resets' release."""
    await start(dut)
    await release_resets(dut)
    bad_cycles = 0
    first = None
    for cyc in range(GL_KNOWN_CYCLES):
        await RisingEdge(dut.clk_bus_i)
        await ReadOnly()
        bad = unknown_controls(dut)
        if bad:
            bad_cycles += 1
            first = first or (cyc, bad)
    if bad_cycles:
        raise AssertionError(f"control outputs not known in {bad_cycles} of {GL_KNOWN_CYCLES} "
                             f"bus cycles after reset; first at cycle {first[0]}: "
                             f"{', '.join(first[1])}")
    dut._log.info(f"GL_RESET {CFG}: every control output known in each of the "
                  f"{GL_KNOWN_CYCLES} bus cycles after the resets' release")


@cocotb.test()
async def gl_regs(dut):
    """Documented reset values in the three domains, and SCRATCH written and read back."""
    req, _ = await start(dut)
    await release_resets(dut)
    for _ in range(20):
        await RisingEdge(dut.clk_smp_i)
    bus = AxilMaster(dut, req)
    p = CFG_PARAMS[CFG]
    cid = config_id(p)
    if cid != CONFIG_ID_DOC[CFG]:
        raise AssertionError(f"CONFIG_ID field table 0x{cid:08x}, map 0x{CONFIG_ID_DOC[CFG]:08x}")
    expect = [(A_ID, 0x4143_4701, "ID"), (A_VERSION, 0x0001_0000, "VERSION"),
              (A_CONFIG_ID, cid, "CONFIG_ID"), (A_SCRATCH, 0, "SCRATCH"),
              (A_CG_EN, 0x7F, "CG_EN"), (A_QCH_STATUS, 0x418, "QCH_STATUS"),
              (A_DMA_STATUS, 1, "DMA_STATUS"), (FE_BASE + FE_DECIM, 4, "front-end DECIM"),
              (FE_BASE + FE_GAIN, 1, "front-end GAIN"),
              (SB_BASE + SB_CONFIG, SB_CONFIG_DOC[CFG], "SBUF_CONFIG")]
    errors = []
    for addr, want, name in expect:
        got, resp = await bus.read(addr)
        if resp != OKAY or got != want:
            errors.append(f"{name} (0x{addr:05x}): 0x{got:08x} resp {resp}, expected "
                          f"0x{want:08x} OKAY")
    for pattern in (0xA5C3_0F96, 0x5A3C_F069):
        resp = await bus.write(A_SCRATCH, pattern)
        got, rresp = await bus.read(A_SCRATCH)
        if resp != OKAY or rresp != OKAY or got != pattern:
            errors.append(f"SCRATCH: wrote 0x{pattern:08x} (resp {resp}), read 0x{got:08x} "
                          f"(resp {rresp})")
    if errors:
        raise AssertionError("; ".join(errors))
    dut._log.info(f"GL_REGS {CFG}: {len(expect)} reset values in the three domains and two "
                  f"SCRATCH patterns through AXI4-Lite, all OKAY")
