"""Front-end interference unit environment (dv/tb/acg_fe_tb.sv): the conditioner test base
extended with the notch, monitor and jamming registers, a stream runner that models the
cascade (CFG.fe_notches, CFG.fe_mon_points) and checks the interference registers after the
stream, a monitor of the interference event output and of the spectrum-dump port, and tone
measurements on the model's cascade output.

Testbench signals used besides those of the conditioner tests: intf_evt (acg_fe.intf_evt_o)
and the spectrum-dump port spec_valid, spec_ready, spec_last, spec_data (acg_fe.spec_valid_o,
spec_ready_i and the fields of spec_o). A test that needs one of them fails when the
testbench does not have it.
"""

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from acg_env.fe_env import FeTestBase, default_static, shift_for  # noqa: F401
from acg_model import fe as fem
from acg_model import fe_intf as fi


def handle(dut, *names):
    for n in names:
        h = getattr(dut, n, None)
        if h is not None:
            return h
    return None


class IntfEvtMonitor(pyuvm.uvm_monitor):
    """Cycles (sample-clock edge count since the monitor started) with intf_evt high."""

    def build_phase(self):
        self.dut = cocotb.top
        self.pulses = []
        self.h = handle(self.dut, "intf_evt", "intf_evt_o")

    async def run_phase(self):
        if self.h is None:
            return
        d = self.dut
        cyc = 0
        while True:
            await RisingEdge(d.clk_smp)
            await ReadOnly()
            cyc += 1
            if int(d.rst_smp_n.value) and int(self.h.value):
                self.pulses.append(cyc)


class SpecMonitor(pyuvm.uvm_monitor):
    """Beats of the spectrum-dump port (core clock), grouped into records by 'last'."""

    def build_phase(self):
        self.dut = cocotb.top
        self.records = []
        self.cur = []
        self.valid = handle(self.dut, "spec_valid", "spec_valid_o")
        self.data = handle(self.dut, "spec_data", "spec_o")
        self.last = handle(self.dut, "spec_last")
        self.ready = handle(self.dut, "spec_ready", "spec_ready_i")

    def present(self):
        return None not in (self.valid, self.data, self.last, self.ready)

    async def run_phase(self):
        if not self.present():
            return
        d = self.dut
        self.ready.value = 1
        while True:
            await RisingEdge(d.clk_core)
            await ReadOnly()
            if not int(d.rst_core_n.value):
                continue
            if int(self.valid.value) and int(self.ready.value):
                self.cur.append(int(self.data.value))
                if int(self.last.value):
                    self.records.append(self.cur)
                    self.cur = []


class FeIntfTestBase(FeTestBase):
    """Conditioner test base with the interference registers and models."""

    def build_env(self):
        super().build_env()
        self.nn = self.cfg["fe_notches"]
        self.npts = self.cfg["fe_mon_points"]
        self.lg = self.npts.bit_length() - 1
        self.imon = IntfEvtMonitor("imon", self)
        self.smon = SpecMonitor("smon", self)

    async def init_inputs(self):
        await super().init_inputs()
        if self.smon.ready is not None:
            self.smon.ready.value = 1

    def require_evt(self):
        if self.imon.h is None:
            raise AssertionError("testbench has no intf_evt (acg_fe.intf_evt_o): the test "
                                 "cannot run")

    # ---------------------------------------------------------------- registers
    async def write_dynamic(self, dyn):
        await super().write_dynamic(dyn)
        d = dyn.intf or fi.IntfDynamic()
        await self.wr(fi.NOTCH_CFG, d.cfg_reg())
        await self.wr(fi.ENG_RATIO, d.eng_ratio)
        await self.wr(fi.REL_RATIO, d.rel_ratio)
        await self.wr(fi.HYST_CNT, d.hyst_reg())
        for j in range(self.nn):
            h = d.notch(j)
            await self.wr(fi.NOTCH_CTRL + fi.NOTCH_STRIDE * j, h.ctrl_reg())
            await self.wr(fi.NOTCH_FREQ + fi.NOTCH_STRIDE * j, h.freq & fi.M32)

    async def program(self, st, dyn):
        await super().program(st, dyn)
        s = st.intf or fi.IntfStatic()
        await self.wr(fi.MON_CTRL, s.mon_ctrl_reg())
        await self.wr(fi.MON_INT, s.mon_int)
        await self.wr(fi.DET_RATIO, s.det_ratio)
        await self.wr(fi.JAM_CTRL, s.jam_ctrl_reg())

    def model(self, st, dyn, en_edge, stop_edge=None, updates=()):
        edges, i, q = self.accepted(en_edge, stop_edge)
        res = fem.FeModel(self.P, self.smp_bits, st, dyn, updates, notches=self.nn,
                          mon_points=self.npts).run(i, q, edges)
        res.edges = edges
        return res

    # ---------------------------------------------------------------- one stream
    async def run_intf(self, st, dyn, sig, during=None, what="", settle=None,
                       before_stop=None, counters=True, at_start=None):
        """One stream: program, clear counters and causes, enable, run 'at_start' (no sample
        presented yet), send, run 'during' (gets the enable edge, returns [(apply edge,
        FeDynamic)]), drain, wait 'settle' sample cycles (the monitor finishes its last
        group), model the accepted samples, run 'before_stop' (gets the model result),
        disable, then check the words, counters and the interference registers. Returns the
        model result."""
        await self.program(st, dyn)
        await self.wr(fem.CMD, fem.CMD_CLR_CNT)
        await self.wr(fi.INTF_CAUSE, 0x1F)
        en_edge = await self.enable(st)
        t_en = self.fe_reg.last_ready_edge_ps
        if at_start is not None:
            await at_start()
        # sent after the enable: accepted sample m is sample m of 'sig'
        sent0 = len(self.rf.mon.cycles[0])
        self.send(sig)
        applies = await during(en_edge) if during is not None else []
        await self.drain_driver(40)
        if settle is None:
            settle = 3000 if (st.intf and st.intf.mon_en) else 40
        await self.sample_cycles(settle)
        edges, _, _ = self.accepted(en_edge)
        updates = [(int(np.searchsorted(edges, a)), d) for a, d in applies]
        res = self.model(st, dyn, en_edge, int(edges[-1]) + 1, updates)
        res.updates = updates
        first = int(np.searchsorted(self.rf.mon.arrays(0)[0], en_edge))
        if first != sent0 or len(edges) != len(sig.i_code):
            self.error(f"{what}: {len(edges)} samples accepted from sample {first - sent0} of "
                       f"the {len(sig.i_code)} sent")
        if updates:
            await self.check_reg(fem.APPLY_IDX, updates[-1][0], f"{what} APPLY_IDX")
        await self.check_intf_regs(res, what, running=True)
        if before_stop is not None:
            await before_stop(res)
        await self.disable(st)
        got = self.words_since(t_en)
        self.check_words(res.words, got, what)
        if counters:
            await self.check_counters({"CNT_BLANK": res.cnt_blank, "CNT_SAT_I": res.cnt_sat_i,
                                       "CNT_SAT_Q": res.cnt_sat_q, "CNT_DROP": 0,
                                       "CNT_WORD": len(res.words)})
            await self.check_reg(fi.CNT_NSAT, res.cnt_nsat, f"{what} CNT_NSAT")
        await self.check_intf_regs(res, what + " (stopped)", running=False)
        self.logger.info(f"{what}: {len(got)} words, {len(res.edges)} samples, "
                         f"{len(res.intf.groups)} monitor groups, causes "
                         f"0x{self.causes(res):02x}, notch saturations {res.cnt_nsat}")
        return res

    def causes(self, res):
        c = 0
        for _, bit in res.intf.events:
            c |= bit
        for _, _, over in res.jam or []:
            if over:
                c |= fi.CAUSE_JAM
        return c

    def expected_regs(self, res, running):
        """Interference register values after the stream (model)."""
        g = res.intf.groups
        exp = {fi.MON_CNT: len(g), fi.MON_RES_CNT: g[-1].number if g else 0}
        exp.update(fi.det_regs(g[-1].det if g else None))
        if res.jam:
            exp[fi.JAM_E] = res.jam[-1][0]
            exp[fi.JAM_REF] = res.jam[-1][1]
        else:
            exp[fi.JAM_E] = 0
            exp[fi.JAM_REF] = 0
        for j in range(self.nn):
            stat, th = fi.notch_regs(res.intf, j, self.lg)
            exp[fi.NOTCH_STAT + fi.NOTCH_STRIDE * j] = stat
            exp[fi.NOTCH_THETA + fi.NOTCH_STRIDE * j] = th
        exp[fi.INTF_CAUSE] = self.causes(res)
        if running:
            jam_now = int(bool(res.jam) and res.jam[-1][2])
            exp[fi.INTF_STAT] = (fi.engaged_mask(res.intf) | (jam_now << 8) | (self.nn << 16)
                                 | (self.lg << 20))
        return exp

    async def check_intf_regs(self, res, what, running):
        names = {fi.MON_CNT: "MON_CNT", fi.MON_RES_CNT: "MON_RES_CNT", fi.DET_STAT: "DET_STAT",
                 fi.DET_FLOOR: "DET_FLOOR", fi.JAM_E: "JAM_E", fi.JAM_REF: "JAM_REF",
                 fi.INTF_CAUSE: "INTF_CAUSE", fi.INTF_STAT: "INTF_STAT"}
        for off, val in sorted(self.expected_regs(res, running).items()):
            name = names.get(off)
            if name is None:
                if fi.DET0 <= off < fi.DET0 + 16:
                    name = f"DET{(off - fi.DET0) // 4}"
                else:
                    j = (off - fi.NOTCH_CTRL) // fi.NOTCH_STRIDE
                    name = ("NOTCH_STAT" if (off & 0xF) == 8 else "NOTCH_THETA") + f"_{j}"
            await self.check_reg(off, val, f"{what} {name}")

    async def read_spectrum(self):
        """P[0 .. N-1] of the result RAM through MON_IDX and MON_BIN (third-cycle reads)."""
        out = []
        for k in range(self.npts):
            await self.wr(fi.MON_IDX, k)
            out.append(await self.rd(fi.MON_BIN))
            if self.fe_reg.last_wait != 2:
                self.error(f"MON_BIN read answered after {self.fe_reg.last_wait} cycles, "
                           "specified: third cycle")
        return out


# ------------------------------------------------------------------------------------------
# Measurements on the model's cascade output (bit-exact with the block's words)
# ------------------------------------------------------------------------------------------
def tone_gain(res, sig_x, phase_fn, lo, hi, offset=0):
    """|<ref, z>| / |<ref, x>| over accepted samples [lo, hi): the cascade output's
    component along the tone over the input's (the unit input x of the accepted samples)."""
    n = np.arange(lo, hi)
    ref = np.exp(1j * phase_fn(n + offset))
    z = (res.intf.zi[lo:hi] + 1j * res.intf.zq[lo:hi]) / 256.0
    x = sig_x[lo:hi]
    return abs(np.vdot(ref, z)) / max(abs(np.vdot(ref, x)), 1e-12)


def levels(res_or_codes_i, codes_q, fmt2):
    xi, _ = fem.unpack(res_or_codes_i, fmt2)
    xq, _ = fem.unpack(codes_q, fmt2)
    return xi + 1j * xq
